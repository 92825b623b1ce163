"""ESMC timers across a jump of the time of day, with the PPS period given to the unit."""

import cocotb

from esmc_tb import Harness
from sqmodel import esmc
from sqmodel.esmc import QL_DNU, QL_SEC, QL_SSU_A, QL_SSU_B

# PPS_PERIOD_NS of this build, in 16 ns cycles
PERIOD = 2000
TICK_TO_FIRST_WORD = 5


def kind(frame):
    """(event flag, SSM code) of a PDU."""
    return bool(frame[20] & 0x08), frame[esmc.OFF_SSM] & 0x0F


def since(h, cycle):
    return [(start - cycle, kind(body)) for start, body in h.frames if start >= cycle]


async def start(dut, seed, **config):
    h = Harness(dut, seed, pps_cycles=PERIOD)
    await h.start()
    # the model counts every tick, so the PDUs are checked here instead
    h.track_model = False
    h.set_config(tx_enable=True, rx_enable=True, **config)
    h.set_link(True)
    await h.run(2)
    return h


async def next_tick(h):
    tick = h.next_tick
    await h.run_until(lambda: h.cycle >= tick, 2 * PERIOD, "a tick")
    assert h.tick_cycles[-1] == tick
    return tick


@cocotb.test()
async def early_tick_information_pdu(dut):
    """A coarse set 247 cycles after a tick, as at the top level: no second information PDU."""
    h = await start(dut, 41, interval=1)
    for _ in range(2):
        await next_tick(h)
    tick = await next_tick(h)
    await h.run(120)
    h.set_recovery(True)
    await h.step()
    change = h.cycle
    await h.run_until(lambda: h.cycle >= tick + 246, 400, "the jump")
    h.tick_now()
    await h.step()
    jump = h.cycle
    assert h.tick_cycles[-1] == jump
    following = h.next_tick
    await h.run_until(lambda: h.cycle >= following + 60, 2 * PERIOD, "the next tick")
    sent = since(h, tick)
    want = [(TICK_TO_FIRST_WORD, (False, QL_SEC)), (change - tick + 3, (True, QL_DNU)),
            (following - tick + TICK_TO_FIRST_WORD, (False, QL_DNU))]
    assert sent == want, (jump - tick, following - tick, sent)

    # a tick at least half a period after the last counted one is a period
    await h.run_until(lambda: h.cycle >= following + PERIOD // 2, PERIOD, "half a period")
    h.tick_now()
    await h.step()
    late = h.cycle
    await h.run(60)
    assert since(h, late) == [(TICK_TO_FIRST_WORD, (False, QL_DNU))], since(h, late)
    h.check()


@cocotb.test()
async def early_tick_rate_limit(dut):
    """An early tick does not open a new period of ten PDUs."""
    h = await start(dut, 42, interval=20)
    await next_tick(h)
    tick = await next_tick(h)
    await h.run(20)
    qls = [QL_SSU_A, QL_SEC]
    for n in range(9):
        h.set_block(qls[n % 2])
        await h.run(40)
    assert len(since(h, tick)) == 9
    h.set_block(QL_SSU_B)
    await h.run(40)
    h.tick_now()
    await h.step()
    await h.run(100)
    # still held after the early tick
    assert len(since(h, tick)) == 9, since(h, tick)
    following = await next_tick(h)
    await h.run(60)
    assert since(h, following) == [(TICK_TO_FIRST_WORD, (True, QL_SSU_B))], since(h, following)
    h.check()

"""ESMC transmit side: PDU bytes, timers, rate limit, link drops, reset and the snapshot."""

import tempfile
from pathlib import Path

import cocotb

from esmc_tb import MAC, Harness, random_ext, random_ql
from sqmodel import esmc
from sqmodel.esmc import (QL_DNU, QL_PRC, QL_SEC, QL_SSU_A, QL_SSU_B, ExtTlv, build_pdu,
                          transmit_tlv)
from sqmodel.tshark import esmc_problems, tshark_decode, write_pcap

PDU_WORDS = 30
# the builder takes no request in the tick cycle and the two after it, and its
# first word is on the bus two cycles after it takes one
TICK_TO_FIRST_WORD = 5


async def start(dut, seed, pps=2000, ready_chance=1.0, link=True, **config):
    h = Harness(dut, seed, pps_cycles=pps, ready_chance=ready_chance)
    await h.start()
    h.set_config(tx_enable=True, rx_enable=True, **config)
    if link:
        h.set_link(True)
    await h.run(2)
    return h


async def quiet(h, limit=20000):
    await h.run_until(h.tx_quiet, limit, "a quiet transmit side")


ESSM_KNOWN = (0x20, 0x21, 0x22, 0x23, 0xFF)


def known_to_tshark(frame):
    """A listed SSM code, and an extended TLV whose code tshark pairs with it, no reserved flag.

    tshark takes 0x22 (eEEC) only with QL-SEC and the PRTC codes only with QL-PRC.
    """
    ssm = frame[esmc.OFF_SSM]
    if ssm not in esmc.RANK:
        return False
    if frame[esmc.OFF_EXT_TLV] != esmc.TLV_EXT:
        return True
    essm = frame[31]
    paired = essm == 0xFF or (essm == 0x22 and ssm == QL_SEC) or \
        (essm in (0x20, 0x21, 0x23) and ssm == QL_PRC)
    return paired and frame[40] & 0xFC == 0


def plausible_ext(rng):
    return ExtTlv(rng.choice(ESSM_KNOWN), rng.randrange(1 << 64), rng.randrange(4),
                  rng.randrange(256), rng.randrange(256))


def unicast(rng):
    return bytes([rng.randrange(256) & 0xFE]) + rng.randbytes(5)


def tshark_check(frames):
    """tshark's ESMC reading of every PDU whose codes and flags it knows."""
    frames = [f for f in frames if known_to_tshark(f)]
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "esmc_tx.pcap"
        write_pcap(path, frames)
        packets = tshark_decode(path, merge_keys=True)
    assert len(packets) == len(frames), (len(packets), len(frames))
    problems = []
    for n, (layers, frame) in enumerate(zip(packets, frames)):
        for text in esmc_problems(layers, frame):
            problems.append(f"PDU {n} {frame.hex()}: {text}")
    assert not problems, "\n".join(problems[:10])


@cocotb.test()
async def pdu_bytes_against_model(dut):
    """Random QL, recovery, extended TLV and addresses with backpressure, every PDU byte checked."""
    h = await start(dut, 21, pps=400, ready_chance=0.7)
    special = [ExtTlv(0x22, 0x1122334455667788, 0x03, 255, 7), ExtTlv(0xFF, 0, 0, 254, 255)]
    for n in range(220):
        await quiet(h)
        choice = n % 4
        if choice == 0:
            h.set_config(ext_enable=not h.cfg.ext_enable,
                         mac=unicast(h.rng), clock_identity=h.rng.randrange(1 << 64))
        forward = special[n % 2] if n % 10 == 5 else h.rng.choice(
            [None, None, random_ext(h.rng), plausible_ext(h.rng), plausible_ext(h.rng)])
        if choice == 1:
            h.set_recovery(not h.is_recovery)
        ql = random_ql(h.rng, 0.2)
        while ql == h.model.tx_ql:
            ql = random_ql(h.rng, 0.2)
        h.set_block(ql, forward)
        await h.run(2)
    await quiet(h)
    await h.run(10)
    h.check()
    frames = [body for _, body, _ in h.matched]
    assert len(frames) > 140, len(frames)
    assert len([f for f in frames if known_to_tshark(f)]) > 100
    kinds = {(record.event, record.ql == QL_DNU, record.ext is not None)
             for _, _, record in h.matched}
    assert len(kinds) >= 6, kinds
    tshark_check(frames)


@cocotb.test()
async def first_pdu_timers_and_events(dut):
    """First PDU at link up and at TX enable, information PDUs every interval, events at once."""
    h = await start(dut, 22, pps=300, link=False, interval=3)
    await h.run(20)
    assert not h.frames
    h.set_link(True)
    await h.step()
    up = h.cycle
    await h.run(4)
    # first word two cycles after link up, an information PDU
    assert h.frames == [] and h.tx_current[0] == up + 2
    await h.run(40)
    first = h.matched[0][2]
    assert not first.event and first.ql == QL_SEC

    # information PDUs every third tick, the first word five cycles after the tick
    for _ in range(2):
        sent = len(h.frames)
        for _ in range(3):
            tick = h.next_tick
            await h.run_until(lambda: h.cycle >= tick + 5, 400, "a tick")
        assert len(h.frames) == sent or h.tx_current is not None
        await h.run(40)
        assert len(h.frames) == sent + 1
        assert h.frames[-1][0] == tick + TICK_TO_FIRST_WORD, (h.frames[-1][0], tick)

    # an event restarts the information timer
    await h.run_until(lambda: h.cycle >= h.next_tick + 150 - h.pps_cycles, 400, "mid period")
    h.set_block(QL_SSU_A)
    await h.step()
    change = h.cycle
    await h.run(40)
    assert h.frames[-1][0] == change + 3 and h.matched[-1][2].event
    sent = len(h.frames)
    ticks = [h.next_tick + k * h.pps_cycles for k in range(3)]
    await h.run_until(lambda: h.cycle >= ticks[1] + 40, 1000, "two ticks")
    assert len(h.frames) == sent
    await h.run_until(lambda: h.cycle >= ticks[2] + 40, 400, "the third tick")
    assert len(h.frames) == sent + 1 and h.frames[-1][0] == ticks[2] + TICK_TO_FIRST_WORD

    # an interval of 0 is taken as 1
    h.set_config(interval=0)
    await h.run(2)
    sent = len(h.frames)
    await h.run(3 * h.pps_cycles)
    assert len(h.frames) == sent + 3

    # TX enable off stops everything, and on again sends at once
    h.set_config(tx_enable=False)
    await h.run(2 * h.pps_cycles)
    sent = len(h.frames)
    h.set_block(QL_PRC)
    await h.run(h.pps_cycles)
    assert len(h.frames) == sent
    await quiet(h)
    h.set_config(tx_enable=True)
    await h.step()
    enable = h.cycle
    await h.run(40)
    assert h.frames[-1][0] == enable + 2 and not h.matched[-1][2].event
    assert h.matched[-1][2].ql == QL_PRC
    h.check()
    counters = h.model.counters
    assert counters["tx_event"] >= 1 and counters["tx_info"] >= 8, counters


@cocotb.test()
async def rate_limit(dut):
    """Nine PDUs a period, the tenth for QL-DNU, a held request leaves at the next tick."""
    h = await start(dut, 23, pps=3000, interval=20)
    # start a period
    await h.run_until(lambda: h.cycle >= h.next_tick + 10 - h.pps_cycles and
                      h.tick_cycles, 4000, "a tick")
    await quiet(h)
    period = h.tick_cycles[-1]
    qls = [QL_SSU_A, QL_SEC]
    for n in range(9):
        h.set_block(qls[n % 2])
        await h.run(40)
    in_period = [f for f in h.frames if f[0] > period]
    assert len(in_period) == 9
    # the tenth change is held
    h.set_block(QL_SSU_B)
    await h.run(100)
    assert len([f for f in h.frames if f[0] > period]) == 9
    # and a further change leaves with the QL current at the tick
    h.set_block(QL_PRC)
    tick = h.next_tick
    await h.run_until(lambda: h.cycle >= tick + 40, 4000, "the tick")
    assert h.frames[-1][0] == tick + TICK_TO_FIRST_WORD, (h.frames[-1][0], tick)
    record = h.matched[-1][2]
    assert record.event and record.ql == QL_PRC

    # nine in this period, then the port becomes the recovery port
    period = tick
    for n in range(8):
        h.set_block(qls[n % 2])
        await h.run(40)
    assert len([f for f in h.frames if f[0] >= period]) == 9
    h.set_recovery(True)
    await h.step()
    change = h.cycle
    await h.run(40)
    # QL-DNU at once, as the tenth
    assert h.frames[-1][0] == change + 3
    assert h.matched[-1][2].ql == QL_DNU and h.matched[-1][2].event
    assert len([f for f in h.frames if f[0] >= period]) == 10
    # nothing more in this period, even a second QL-DNU change
    h.set_recovery(False)
    await h.run(60)
    h.set_recovery(True)
    await h.run(60)
    h.set_recovery(False)
    await h.run(60)
    assert len([f for f in h.frames if f[0] >= period]) == 10
    # back to the QL of the last PDU before the tick: nothing is due
    h.set_recovery(True)
    tick = h.next_tick
    await h.run_until(lambda: h.cycle >= tick + 60, 4000, "the tick")
    assert len([f for f in h.frames if f[0] > tick]) == 0
    h.check()


@cocotb.test()
async def link_drops(dut):
    """Link drops in a PDU, with a request waiting and with a held request."""
    h = await start(dut, 24, pps=2000, interval=5, ready_chance=0.8)
    await quiet(h)
    # a drop in the middle of a PDU: the PDU completes, a change while down is not sent
    for word in (1, 12, 29):
        h.set_block(QL_SSU_A if h.block_ql != QL_SSU_A else QL_SSU_B)
        await h.run_until(lambda: h.tx_current is not None and
                          len(h.tx_current[1]) >= 2 * word, 200, "the PDU")
        sent = len(h.frames)
        h.set_link(False)
        await h.run(60)
        assert len(h.frames) == sent + 1 and h.frames[-1][1] == h.matched[-1][2].pdu
        h.set_block(QL_PRC if h.block_ql != QL_PRC else QL_SEC)
        await h.run(3 * h.pps_cycles)
        assert len(h.frames) == sent + 1
        h.set_link(True)
        await h.step()
        up = h.cycle
        await h.run(60)
        assert h.frames[-1][0] >= up + 2 and not h.matched[-1][2].event
        assert h.matched[-1][2].ql == h.block_ql
        h.check()

    # a request held by the rate limit is cancelled by a drop, the count is kept
    ticks = len(h.tick_cycles)
    await h.run_until(lambda: len(h.tick_cycles) > ticks, 4000, "a tick")
    await quiet(h)
    period = h.tick_cycles[-1]
    while len([f for f in h.frames if f[0] > period]) < 9:
        h.set_block(QL_SSU_A if h.block_ql != QL_SSU_A else QL_SEC)
        await h.run(2)
        await quiet(h)
    h.set_block(QL_SSU_B)
    await h.run(20)
    h.set_link(False)
    await h.run(40)
    h.set_link(True)
    await h.run(40)
    # the first PDU after link up waits for the tick, as the period is used up
    assert len([f for f in h.frames if f[0] > period]) == 9
    tick = h.next_tick
    await h.run_until(lambda: h.cycle >= tick + 100, 4000, "the tick")
    assert h.frames[-1][0] == tick + TICK_TO_FIRST_WORD and not h.matched[-1][2].event, \
        (period, tick, [f[0] for f in h.frames[-3:]])
    assert h.matched[-1][2].ql == QL_SSU_B
    h.check()


@cocotb.test()
async def link_drop_after_acceptance(dut):
    """A PDU accepted in the cycle the link comes up leaves whole and is counted."""
    h = await start(dut, 25, link=False)
    h.track_model = False
    await h.run(10)
    h.set_link(True)
    await h.step()
    up = h.cycle
    h.set_link(False)
    await h.run(50)
    assert [f[0] for f in h.frames] == [up + 2]
    assert h.frames[0][1] == build_pdu(MAC, QL_SEC)
    assert int(dut.cnt_tx_info.value) == 1 and int(dut.cnt_tx_event.value) == 0
    # the next link up sends its own first PDU at once
    h.set_link(True)
    await h.step()
    up = h.cycle
    await h.run(50)
    assert [f[0] for f in h.frames][1:] == [up + 2]
    assert int(dut.cnt_tx_info.value) == 2

    # down for one cycle before the first word: the new link up still gets its own PDU
    h.set_link(False)
    await h.run(50)
    h.set_link(True)
    await h.step()
    up = h.cycle
    h.set_link(False)
    await h.step()
    h.set_link(True)
    await h.run(80)
    assert [f[0] for f in h.frames][2:] == [up + 2, up + 2 + PDU_WORDS + 1], \
        [f[0] for f in h.frames]
    assert int(dut.cnt_tx_info.value) == 4
    h.check()


@cocotb.test()
async def reset_mid_pdu(dut):
    """A reset cuts a PDU, and the first PDU is requested in the first cycle after reset."""
    h = await start(dut, 26, pps=1000, ready_chance=0.8)
    for word in (2, 15, 29):
        await quiet(h)
        h.set_block(QL_SSU_A if h.block_ql != QL_SSU_A else QL_PRC)
        await h.run_until(lambda: h.tx_current is not None and
                          len(h.tx_current[1]) >= 2 * word, 200, "the PDU")
        sent = len(h.frames)
        h.reset(2)
        await h.run(2)
        assert int(dut.rst.value) == 1
        await h.step()
        release = h.cycle
        assert int(dut.rst.value) == 0 and int(dut.m_tx_valid.value) == 0
        await h.run(120)
        # the cut PDU is gone, the first PDU after reset starts two cycles after release
        assert len(h.frames) == sent + 1
        assert h.frames[-1][0] >= release + 2
        assert h.matched[-1][2] is not None and not h.matched[-1][2].event
        assert int(dut.cnt_tx_info.value) == 1
        h.check()
    h.ready_chance = 1.0
    await quiet(h)
    h.reset(1)
    await h.run(2)
    release = h.cycle
    await h.run(40)
    assert h.frames[-1][0] == release + 2
    h.check()


@cocotb.test()
async def snapshot_at_acceptance(dut):
    """Configuration changed one cycle before, at and after acceptance: wholly old or wholly new."""
    h = await start(dut, 27, ext_enable=True, interval=255)
    h.track_model = False
    h.ticks = False
    await h.run(60)
    results = {}
    for n in range(90):
        # a tick opens a new period, so the rate limit never holds these
        h.tick_now()
        await h.run(10)
        offset = n % 3 - 1
        old = (h.cfg.mac, h.cfg.clock_identity, h.cfg.ext_enable, h.forward)
        new_mac, new_identity = unicast(h.rng), h.rng.randrange(1 << 64)
        new_ext = h.rng.random() < 0.8
        new_forward = random_ext(h.rng) if h.rng.random() < 0.5 else None
        ql = QL_SSU_A if h.block_ql != QL_SSU_A else QL_SEC
        # The QL and the forwarded TLV are driven in cycle t and registered
        # together, so the request is accepted in t + 1. The configuration
        # fields change in t + 1 + offset.
        h.set_block(ql, new_forward)
        old = old[:3] + (new_forward,)
        if offset == -1:
            h.set_config(mac=new_mac, clock_identity=new_identity, ext_enable=new_ext)
        await h.step()
        accept = h.cycle + 1
        if offset >= 0:
            await h.run(offset)
            h.set_config(mac=new_mac, clock_identity=new_identity, ext_enable=new_ext)
            await h.step()
            assert h.cycle == accept + offset
        await h.run(50)
        body = h.frames[-1][1]
        assert h.frames[-1][0] == accept + 2

        def pdu(values):
            mac, identity, ext_enable, forward = values
            return build_pdu(mac, ql, True, transmit_tlv(ext_enable, ql, identity, forward))
        newer = (new_mac, new_identity, new_ext, new_forward)
        want = "new" if offset <= 0 else "old"
        got = "new" if body == pdu(newer) else "old" if body == pdu(old) else "mixed"
        results.setdefault(offset, []).append(got)
        assert got == want, f"change at acceptance {offset:+d}: {got}\n{body.hex()}"
    assert set(results) == {-1, 0, 1}
    h.check()


@cocotb.test()
async def commit_at_tick(dut):
    """A commit at a tick with a request waiting: the PDU is wholly new.

    As at the top level, the configuration changes in the cycle after the tick
    and the block QL one cycle later. The request waits for a stalled MAC, for
    the rate limit, or for nothing.
    """
    h = await start(dut, 30, pps=800, interval=1)
    qls = [QL_SSU_A, QL_SEC]
    landed = []
    for n in range(12):
        kind = ("stalled", "rate limit", "idle")[n % 3]
        await quiet(h)
        if kind == "rate limit":
            ticks = len(h.tick_cycles)
            await h.run_until(lambda: len(h.tick_cycles) > ticks, 2 * h.pps_cycles, "a tick")
            await quiet(h)
            period = h.tick_cycles[-1]
            for k in range(9):
                h.set_block(qls[k % 2])
                await h.run(2)
                await quiet(h)
            assert len([f for f in h.frames if f[0] > period]) == 9
            h.set_block(QL_SSU_B)
            await h.run(20)
            assert len([f for f in h.frames if f[0] > period]) == 9
        tick = h.next_tick
        await h.run_until(lambda: h.cycle >= tick - 3, 2 * h.pps_cycles, "the tick")
        if kind == "stalled":
            h.ready_chance = 0.0
        await h.run_until(lambda: h.cycle >= tick, 8, "the tick")
        assert h.tick_cycles[-1] == tick

        old_ql = h.model.tx_ql
        new_ql = QL_PRC if old_ql != QL_PRC else QL_SSU_B
        new = dict(mac=unicast(h.rng), clock_identity=h.rng.randrange(1 << 64),
                   ext_enable=not h.cfg.ext_enable)
        sent = len(h.frames)
        h.set_config(**new)
        await h.step()
        h.set_block(new_ql)
        await h.step()
        if kind == "stalled":
            await h.run(200)
            h.ready_chance = 1.0
        await h.run(60)

        start_cycle, body, _ = h.matched[sent]
        want = build_pdu(new["mac"], new_ql, True,
                         transmit_tlv(new["ext_enable"], new_ql, new["clock_identity"]))
        assert body == want, f"{kind}, PDU of cycle {start_cycle}:\n  unit  {body.hex()}\n" \
            f"  new   {want.hex()}"
        landed.append((kind, start_cycle - tick))
        # one PDU for the tick and the change together
        assert len(h.frames) == sent + 1, [f[0] - tick for f in h.frames[sent:]]
    assert {k for k, _ in landed} == {"stalled", "rate limit", "idle"}
    assert all(delay >= 200 for k, delay in landed if k == "stalled"), landed
    assert all(delay == TICK_TO_FIRST_WORD for k, delay in landed if k != "stalled"), landed
    h.check()


@cocotb.test()
async def random_lockstep(dut):
    """QL, recovery, forwarding, intervals, link and enable changes with backpressure."""
    h = await start(dut, 28, pps=1500, ready_chance=0.75)
    actions = 0
    while actions < 1200:
        mid_pdu = h.tx_current is not None and h.model.pending() is None
        # now and then the link drops in the middle of a PDU
        if not (h.tx_quiet() or (mid_pdu and h.rng.random() < 0.004)):
            await h.step()
            continue
        actions += 1
        choice = h.rng.choices(["ql", "recovery", "forward", "interval", "link", "enable",
                                "wait"], weights=[40, 25, 8, 4, 5, 2, 4])[0]
        if mid_pdu:
            choice = "link"
        elif h.model.period_count == 9 and h.model.last_ql not in (None, QL_DNU) and \
                h.rng.random() < 0.5:
            # the period is used up: becoming the recovery port takes the tenth slot
            choice = "dnu"
        if choice == "ql":
            h.set_block(random_ql(h.rng, 0.1), h.forward)
        elif choice == "recovery":
            h.set_recovery(not h.is_recovery)
        elif choice == "dnu":
            h.set_recovery(True)
        elif choice == "forward":
            h.set_config(ext_enable=h.rng.random() < 0.7)
            h.set_block(h.block_ql, random_ext(h.rng) if h.rng.random() < 0.6 else None)
        elif choice == "interval":
            h.set_config(interval=h.rng.choice([0, 1, 2]))
        elif choice == "link":
            h.set_link(not h.link_up)
        elif choice == "enable":
            h.set_config(tx_enable=not h.cfg.tx_enable)
        else:
            await h.run(h.rng.randrange(100, 600))
        await h.run(h.rng.randrange(1, 10))
        if not h.link_up or not h.cfg.tx_enable:
            await h.run(h.rng.randrange(1, 300))
            await quiet(h)
            h.set_link(True)
            h.set_config(tx_enable=True)
    await quiet(h)
    await h.run(20)
    h.check()
    records = [record for _, _, record in h.matched]
    assert len(records) > 200, len(records)
    periods = {}
    for record in records:
        periods.setdefault(record.period_index, []).append(record)
    full = [p for p in periods.values() if len(p) == 10]
    assert full, "no period used its tenth PDU"
    assert all(p[-1].event and p[-1].ql == QL_DNU for p in full)
    assert max(len(p) for p in periods.values()) == 10
    counters = h.model.counters
    assert counters["tx_event"] > 120 and counters["tx_info"] > 20, counters

"""Received QL state: timeout, link, eligibility and wait-to-restore, events, counters."""

import cocotb

from esmc_tb import PARTNER, Harness, random_ext, random_ql, words
from sqmodel import esmc
from sqmodel.esmc import QL_DNU, QL_PRC, QL_SEC, QL_SSU_A, QL_SSU_B, build_pdu

PPS = 600


async def start(dut, seed, pps=PPS, **config):
    h = Harness(dut, seed, pps_cycles=pps)
    await h.start()
    h.set_config(rx_enable=True, **config)
    h.set_link(True)
    await h.run(4)
    return h


async def receive(h, ql, ext=None, event=False, wait=True):
    """Send one PDU whose decision keeps clear of the PPS ticks; return its decision cycle."""
    frame = build_pdu(PARTNER, ql, event=event, ext=ext)
    while h.near_tick(h.cycle + len(words(frame)) + 3, before=4, after=4):
        await h.step()
    decided = len(h.decided)
    h.rx_send(frame)
    await h.run_until(lambda: len(h.decided) > decided, 80, "the decision")
    cycle = h.decided[-1][0]
    if wait:
        await h.run(6)
    return cycle


async def until_tick(h):
    """Run to the cycle of the next PPS tick; return it."""
    target = h.next_tick
    await h.run_until(lambda: h.cycle >= target, h.pps_cycles + 2, "the PPS tick")
    assert h.tick_cycles[-1] == target
    return target


@cocotb.test()
async def failed_at_reset_then_valid(dut):
    """FAILED after reset, valid with the first PDU, its code kept when it fails."""
    h = await start(dut, 11)
    assert int(dut.sts_rx_valid.value) == 0 and int(dut.sts_rx_ql.value) == 0
    assert int(dut.sts_eligible.value) == 1
    cycle = await receive(h, QL_SSU_B, wait=False)
    # the state shows the PDU in the cycle after rx_accept
    assert int(dut.sts_rx_valid.value) == 0
    await h.step()
    assert h.cycle == cycle + 1
    assert int(dut.sts_rx_valid.value) == 1 and int(dut.sts_rx_ql.value) == QL_SSU_B
    await h.run(8)
    h.set_link(False)
    await h.step()
    await h.step()
    # link down fails the QL in the cycle after, and the code stays
    assert int(dut.sts_rx_valid.value) == 0 and int(dut.sts_rx_ql.value) == QL_SSU_B
    await h.run(6)
    h.check()


@cocotb.test()
async def receive_timeout(dut):
    """The QL fails at the TIMEOUT-th tick after the last PDU, 0 taken as 1."""
    h = await start(dut, 12)
    for timeout in (5, 1, 0, 3):
        h.set_config(timeout=timeout)
        await h.run(6)
        await receive(h, QL_PRC)
        ticks = []
        while int(dut.sts_rx_valid.value) and len(ticks) <= 8:
            ticks.append(await until_tick(h))
            await h.step()
        assert len(ticks) == max(1, timeout), (timeout, ticks)
        # fails in the cycle after the tick, the event one cycle later
        assert h.cycle == ticks[-1] + 1
        await h.step()
        assert int(dut.evt_timeout.value) == 1
        assert int(dut.evt_data.value) == esmc.event_data(QL_PRC, 0, QL_PRC, 1, 1, 1)
        await h.run(6)
        h.check()
    assert int(dut.cnt_timeout.value) == 4


@cocotb.test()
async def link_and_sync_fail_at_once(dut):
    """Link down, loss of sync and RX_ENABLE clear each fail the QL in the next cycle."""
    h = await start(dut, 13)
    for cause in ("link", "sync", "enable", "link", "sync"):
        await receive(h, QL_SSU_A)
        assert int(dut.sts_rx_valid.value) == 1
        if cause == "link":
            h.set_link(False)
        elif cause == "sync":
            h.set_link(True, False)
        else:
            h.set_config(rx_enable=False)
        await h.step()
        assert int(dut.sts_rx_valid.value) == 1
        await h.step()
        assert int(dut.sts_rx_valid.value) == 0, cause
        await h.run(6)
        # a PDU while the QL is held failed is still counted, and changes nothing
        accepts = len(h.accepts)
        await receive(h, QL_PRC)
        assert len(h.accepts) == accepts + int(cause != "enable")
        assert int(dut.sts_rx_valid.value) == 0 and int(dut.sts_rx_ql.value) == QL_SSU_A
        h.set_link(True)
        h.set_config(rx_enable=True)
        await h.run(6)
        h.check()
    assert int(dut.cnt_rx.value) == h.model.counters["rx"] == 9


@cocotb.test()
async def eligibility_and_wait_to_restore(dut):
    """Qualified eligibility: acceptable codes, the minimum, QL-DNU never, the wait."""
    h = await start(dut, 14, qualify=True)
    assert int(dut.sts_eligible.value) == 0
    # every code against several minimums, wait 0
    for minimum in (QL_SEC, QL_SSU_A, QL_PRC, QL_DNU, 0x0, 0xE):
        h.set_config(min_ql=minimum)
        await h.run(6)
        for ql in range(16):
            cycle = await receive(h, ql, wait=False)
            await h.run_until(lambda: h.cycle >= cycle + 2, 4, "two cycles")
            want = esmc.acceptable(ql, True, minimum)
            assert int(dut.sts_eligible.value) == int(want), (minimum, ql)
            await h.run(4)
            if ql == QL_DNU:
                assert not want
        h.check()

    # the wait counts ticks while acceptable: eligible in the cycle after the third
    h.set_config(min_ql=QL_SEC, wait_to_restore=3)
    await receive(h, QL_DNU)
    assert int(dut.sts_eligible.value) == 0
    await receive(h, QL_SSU_A)
    ticks = []
    while not int(dut.sts_eligible.value):
        ticks.append(await until_tick(h))
        await h.step()
        assert len(ticks) <= 3
    assert len(ticks) == 3 and h.cycle == ticks[-1] + 1
    # a fall below the minimum drops it in the cycle after the state changes
    cycle = await receive(h, QL_DNU, wait=False)
    await h.run_until(lambda: h.cycle >= cycle + 1, 4, "the state")
    assert int(dut.sts_rx_ql.value) == QL_DNU and int(dut.sts_eligible.value) == 1
    await h.step()
    assert int(dut.sts_eligible.value) == 0
    await h.run(6)
    # qualification off makes every port eligible at once
    h.set_config(qualify=False)
    await h.run(2)
    assert int(dut.sts_eligible.value) == 1
    await h.run(6)
    h.check()


@cocotb.test()
async def fault_events(dut):
    """Timeout, fall and loss of eligibility of the recovery port, with one data word."""
    h = await start(dut, 15, qualify=True, timeout=2)
    h.set_recovery(True)
    await h.run(4)
    await receive(h, QL_PRC)
    await receive(h, QL_SSU_A)
    assert h.events == []
    # a fall of the recovery port: QL_FALL and INELIGIBLE in one cycle, one word
    await receive(h, QL_DNU)
    assert [code for _, code, _ in h.events] == [esmc.EVT_ESMC_QL_FALL, esmc.EVT_ESMC_INELIGIBLE]
    assert h.events[0][0] == h.events[1][0]
    assert h.events[0][2] == esmc.event_data(QL_DNU, 1, QL_SSU_A, 1, 0, 1)
    # back, then a timeout of the recovery port
    await receive(h, QL_SEC)
    events = len(h.events)
    while int(dut.sts_rx_valid.value):
        await until_tick(h)
        await h.run(3)
    assert [code for _, code, _ in h.events[events:]] == \
        [esmc.EVT_ESMC_TIMEOUT, esmc.EVT_ESMC_INELIGIBLE]
    # a port that is not the recovery port: QL_FALL only, and link down is no event
    h.set_recovery(False)
    await receive(h, QL_PRC)
    events = len(h.events)
    await receive(h, 0x9)
    assert [code for _, code, _ in h.events[events:]] == [esmc.EVT_ESMC_QL_FALL]
    await receive(h, QL_PRC)
    h.set_link(False)
    await h.run(6)
    assert len(h.events) == events + 1
    h.set_link(True)
    # qualification off: changes pulse ql_change and write no event
    h.set_config(qualify=False)
    h.set_recovery(True)
    await h.run(6)
    changes = h.ql_changes
    for ql in (QL_PRC, QL_DNU, QL_SEC, 0x3):
        await receive(h, ql)
    assert len(h.events) == events + 1 and h.ql_changes == changes + 4
    h.check()


@cocotb.test()
async def counter_clear_with_accept(dut):
    """A clear in the cycle of rx_accept leaves the counter at 1."""
    h = await start(dut, 16)
    for _ in range(3):
        await receive(h, QL_PRC)
    frame = build_pdu(PARTNER, QL_SSU_A)
    while h.near_tick(h.cycle + 40, before=45, after=4):
        await h.step()
    h.rx_send(frame)
    await h.run(len(words(frame)) + 1)
    # the next drive is the cycle of the decision
    assert h.cycle + 1 in h.decisions
    h.clear_counters()
    await h.step()
    assert int(dut.rx_accept.value) == 1
    await h.step()
    assert int(dut.cnt_rx.value) == 1
    await h.run(6)
    h.check()


@cocotb.test()
async def random_lockstep(dut):
    """Random PDUs, ticks, link changes, configuration and recovery against the model."""
    h = await start(dut, 17, pps=500)
    actions = 0
    while actions < 700:
        if h.cycle - h.model_changed < 6 or h.near_tick(h.cycle, before=6, after=4):
            await h.step()
            continue
        actions += 1
        choice = h.rng.choices(["pdu", "link", "sync", "config", "recovery", "wait"],
                               weights=[50, 5, 3, 10, 5, 8])[0]
        if choice == "pdu":
            ext = random_ext(h.rng) if h.rng.random() < 0.4 else None
            ql = h.rng.choice([QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU, random_ql(h.rng, 1.0)])
            await receive(h, ql, ext=ext, event=h.rng.random() < 0.5, wait=False)
        elif choice == "link":
            h.set_link(not h.link_up)
        elif choice == "sync":
            h.set_link(h.link_up, not h.rx_sync if h.link_up else False)
        elif choice == "config":
            field = h.rng.choice(["qualify", "min_ql", "wait_to_restore", "timeout", "rx_enable"])
            if field == "qualify":
                h.set_config(qualify=not h.cfg.qualify)
            elif field == "min_ql":
                h.set_config(min_ql=h.rng.choice([QL_SEC, QL_SSU_B, QL_SSU_A, QL_PRC, QL_DNU, 0]))
            elif field == "wait_to_restore":
                h.set_config(wait_to_restore=h.rng.choice([0, 0, 1, 2, 3]))
            elif field == "timeout":
                h.set_config(timeout=h.rng.choice([0, 1, 2, 3, 5]))
            elif h.rx_quiet():
                h.set_config(rx_enable=not h.cfg.rx_enable)
        elif choice == "recovery":
            h.set_recovery(not h.is_recovery)
        else:
            await h.run(h.rng.randrange(50, 400))
        await h.step()
        if not h.link_up and h.rng.random() < 0.3:
            h.set_link(True)
        if not h.cfg.rx_enable and h.rx_quiet() and h.rng.random() < 0.3:
            h.set_config(rx_enable=True)
    await h.run(20)
    h.check()
    codes = {code for _, code, _ in h.events}
    assert codes == {esmc.EVT_ESMC_TIMEOUT, esmc.EVT_ESMC_QL_FALL, esmc.EVT_ESMC_INELIGIBLE}, codes
    assert h.model.counters["timeout"] > 3 and h.model.counters["rx"] > 200, h.model.counters
    assert h.ql_changes > 100


def status(dut):
    """(sts_rx_ql, sts_rx_valid, sts_eligible, sts_tx_ql, ql_change, evt_timeout, evt_ql_fall,
    evt_ineligible) of the cycle."""
    return (int(dut.sts_rx_ql.value), int(dut.sts_rx_valid.value), int(dut.sts_eligible.value),
            int(dut.sts_tx_ql.value), int(dut.ql_change.value), int(dut.evt_timeout.value),
            int(dut.evt_ql_fall.value), int(dut.evt_ineligible.value))


async def clear_of_ticks(h, cycles):
    while h.near_tick(h.cycle + cycles, before=cycles + 4, after=4):
        await h.step()


@cocotb.test()
async def rx_enable_clear_timing(dut):
    """RX_ENABLE cleared with a valid, acceptable QL, with and without qualification, on the recovery port
    and on another port. Every cycle from the clear follows the pipeline table: the QL fails one cycle after
    the clear and keeps its code, and the eligibility, ql_change and the events of the model come one cycle
    after that. Only a qualified recovery port raises an event, ESMC_INELIGIBLE alone, and the transmit QL
    does not move."""
    h = await start(dut, 18)
    block = QL_SSU_A
    h.set_block(block)
    for qualify, recovery in ((True, True), (True, False), (False, True), (False, False)):
        # qualification first, so that a fall of eligibility it causes is not a recovery port's
        h.set_config(rx_enable=True, qualify=qualify)
        await h.run(6)
        h.set_recovery(recovery)
        await h.run(6)
        await receive(h, QL_PRC)
        await clear_of_ticks(h, 12)
        m = h.model
        events = len(m.events)
        assert (m.rx_valid, m.eligible) == (True, True)
        h.set_config(rx_enable=False)
        seen = []
        data = []
        for _ in range(6):
            await h.step()
            seen.append(status(dut))
            data.append(int(dut.evt_data.value))
        raised = m.events[events:]
        codes = {e.code for e in raised}
        tx_ql = QL_DNU if recovery else block
        old = (QL_PRC, 1, 1, tx_ql, 0, 0, 0, 0)
        failed = (QL_PRC, 0, 1, tx_ql, 0, 0, 0, 0)
        settled = (QL_PRC, 0, int(m.eligible), tx_ql, 0, 0, 0, 0)
        changed = (QL_PRC, 0, int(m.eligible), tx_ql, 1, int(esmc.EVT_ESMC_TIMEOUT in codes),
                   int(esmc.EVT_ESMC_QL_FALL in codes), int(esmc.EVT_ESMC_INELIGIBLE in codes))
        want = [old, failed, changed] + [settled] * 3
        case = f"qualify {int(qualify)}, recovery {int(recovery)}"
        assert seen == want, f"{case}: by cycle from the clear got {seen}, want {want}"
        assert [e.code for e in raised] == ([esmc.EVT_ESMC_INELIGIBLE] if qualify and recovery else []), \
            f"{case}: model events {raised}"
        if raised:
            assert data[2] == raised[0].data == esmc.event_data(QL_PRC, 0, QL_PRC, 1, 0, 1), \
                f"{case}: data word {data[2]:#x}, model {raised[0].data:#x}"
        await h.run(6)
        h.check()


@cocotb.test()
async def recovery_judged_before_the_fall(dut):
    """A qualified recovery port loses its eligibility with the cause in cycle 0: link_up low, the
    rx_accept of a QL-DNU PDU, the PPS tick of a timeout, or a MIN_QL above its QL. The QL changes in
    cycle 1 for the first three, and the eligibility falls with ql_change and the events in the cycle
    after the QL or the minimum. ESMC_INELIGIBLE is raised exactly when is_recovery is high in the cycle
    before the eligibility falls, whatever it is in the other cycles, and the model agrees on every
    event."""
    h = await start(dut, 19, qualify=True)
    # is_recovery before the cause, then {cycle: new value}
    schedules = [(True, {}), (True, {-1: False}), (True, {0: False}), (True, {1: False}),
                 (True, {2: False}), (True, {3: False}), (False, {0: True}), (False, {1: True}),
                 (False, {2: True}), (True, {0: False, 1: True}), (True, {1: False, 2: True})]
    # (received QL before, QL after, valid after, cycle the eligibility falls, first events)
    causes = {"link": (QL_PRC, QL_PRC, 0, 2, []),
              "pdu": (QL_PRC, QL_DNU, 1, 2, [esmc.EVT_ESMC_QL_FALL]),
              "timeout": (QL_PRC, QL_PRC, 0, 2, [esmc.EVT_ESMC_TIMEOUT]),
              "minimum": (QL_SSU_A, QL_SSU_A, 1, 1, [])}
    for cause, (old_ql, new_ql, new_valid, fall, first) in causes.items():
        h.set_config(timeout=1 if cause == "timeout" else 5)
        data = esmc.event_data(new_ql, new_valid, old_ql, 1, 0, 1)
        for before, changes in schedules:
            case = f"{cause}, is_recovery {int(before)} then {changes}"
            h.set_link(True)
            h.set_config(min_ql=QL_SEC)
            h.set_recovery(before)
            await h.run(6)
            # no PPS tick but the one of the timeout cause
            h.ticks = False
            await receive(h, old_ql)
            assert int(dut.sts_eligible.value) == 1 and int(dut.sts_rx_valid.value) == 1, case
            events = len(h.events)
            seen = []

            # step to cycle -2, so that each change is requested one step ahead
            if cause == "pdu":
                h.rx_send(build_pdu(PARTNER, QL_DNU))
                await h.run_until(lambda: h.cycle + 2 in h.decisions, 60, "the last word")
            for cycle in range(-1, 7):
                if cycle in changes:
                    h.set_recovery(changes[cycle])
                if cycle == 0:
                    if cause == "link":
                        h.set_link(False)
                    elif cause == "timeout":
                        h.tick_now()
                    elif cause == "minimum":
                        h.set_config(min_ql=QL_PRC)
                await h.step()
                if cycle == 0:
                    start_cycle = h.cycle
                    if cause == "pdu":
                        assert int(dut.rx_accept.value) == 1, case
                if cycle >= 0:
                    seen.append(status(dut)[:3] + (int(dut.ql_change.value),))

            want = [(old_ql, 1, 1, 0)] * (fall - 1) + [(new_ql, new_valid, 1, 0), (new_ql, new_valid, 0, 1)]
            want += [(new_ql, new_valid, 0, 0)] * (7 - len(want))
            assert seen == want, f"{case}: (rx_ql, rx_valid, eligible, ql_change) by cycle {seen}"
            recovery = before
            for cycle in sorted(changes):
                if cycle <= fall - 1:
                    recovery = changes[cycle]
            codes = first + ([esmc.EVT_ESMC_INELIGIBLE] if recovery else [])
            raised = [(n - start_cycle, code, word) for n, code, word in h.events[events:]]
            assert raised == [(fall, code, data) for code in codes], \
                f"{case}: events (cycle, code, data) {raised}, want codes {codes} in cycle {fall}"
            h.ticks = True
            await h.run(6)
            h.check()

"""Port selection with ESMC eligibility: Ebest, PASSIVE for an ineligible port, a run on every change, failover."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.bmca import best, eligible_state_decision, own_dataset  # noqa: E402
from test_portsel import (ANNOUNCE_INTERVAL, ANNOUNCE_TIMEOUT, LISTENING, MASTER, OWN_ID, PASSIVE, PRE_MASTER,
                          SLAVE, STATE_NAMES, UNCALIBRATED, Bench, Master, master_ds, simple_master,
                          unique_best)

# announce interval of the test build, where the periodic run is far apart
LONG_INTERVAL = 16384
# a run in progress, then the run that sees the change, and a few cycles
RUN_LIMIT = 2 * 14 + 8
# a run in progress, then the move to PASSIVE
LEAVE_LIMIT = 16


def expected_states(decisions):
    states = []
    for decision in decisions:
        if decision == "S1":
            states.append(UNCALIBRATED)
        elif decision in ("P1", "P2", "PE"):
            states.append(PASSIVE)
        else:
            states.append(MASTER)
    return states


def set_eligible(bench, eligible):
    bench.eligible = list(eligible)
    bench.dut.eligible.value = sum(e << p for p, e in enumerate(eligible))


async def settle(bench, masters, own, eligible):
    """Clean tables, then the masters, our dataset and the eligibility of the case."""
    ports = bench.ports
    bench.masters = [[] for _ in range(ports)]
    bench.link = [0] * ports
    bench.locked = 0
    await bench.wait(8)
    bench.set_own(own)
    set_eligible(bench, eligible)
    bench.link = [1] * ports
    bench.masters = masters


@cocotb.test()
async def eligibility_decisions(dut):
    """Random foreign masters and eligibility on every port against the model's decisions."""
    rng = random.Random(8264)
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    covered = set()
    required = {"PE", "S1", "M2"} | ({"S1 beside PE", "P2", "M3", "none eligible"} if ports > 1 else set())
    cases = 0
    while cases < 24 or not required <= covered:
        assert cases < 100, f"cases not covered after {cases}: {required - covered}"
        gm_pool = [rng.getrandbits(64) for _ in range(2)]
        own = own_dataset(OWN_ID, rng.choice([127, 128]), rng.choice([6, 248, 248, 248]), rng.choice([0x21, 0xFE]),
                          rng.choice([0x4E5D, 0xFFFF]), 128)
        masters = []
        for p in range(ports):
            count = rng.choice([0, 1, 2, 3]) if ports > 1 else rng.choice([1, 2, 3])
            clocks = rng.sample(range(1, 1 << 20), count)
            masters.append([Master(master_ds(rng, p, gm_pool, c + (p << 24))) for c in clocks])
        if not all(unique_best([m.ds for m in pm]) for pm in masters if pm):
            continue
        erbest = [best([m.ds for m in masters[p]]) for p in range(ports)]
        if ports > 1 and erbest[0] and erbest[1] and not unique_best(erbest):
            continue
        eligible = [rng.randrange(2) for _ in range(ports)]
        decisions, ebest, ebest_port = eligible_state_decision(own, erbest, eligible)
        cases += 1
        covered |= set(decisions)
        if "S1" in decisions and "PE" in decisions:
            covered.add("S1 beside PE")
        if not any(eligible):
            covered.add("none eligible")

        await settle(bench, masters, own, eligible)
        want = expected_states(decisions)
        steps = ebest.steps_removed + 1 if "S1" in decisions else 0
        await bench.wait(ANNOUNCE_INTERVAL * (ANNOUNCE_TIMEOUT + steps + 4))
        got = bench.states()
        dut._log.info(f"case {cases}: eligible {eligible}, decisions {decisions}, "
                      f"states {[STATE_NAMES[s] for s in got]}")
        assert got == want, f"case {cases}: got {[STATE_NAMES[s] for s in got]}, " \
                            f"want {[STATE_NAMES[s] for s in want]} for {decisions}, eligible {eligible}"
        if "S1" in decisions:
            assert bench.parent(ebest_port) == ebest.sender
            assert int(dut.recovery_valid.value) == 1 and int(dut.recovery_port.value) == ebest_port
            assert int(dut.ds_gm_identity.value) == ebest.gm_identity
            assert int(dut.ds_steps_removed.value) == ebest.steps_removed + 1
        else:
            assert int(dut.recovery_valid.value) == 0
            assert int(dut.ds_gm_identity.value) == OWN_ID
            assert int(dut.ds_steps_removed.value) == 0
    dut._log.info(f"{cases} cases, covered {sorted(covered)}")


@cocotb.test()
async def ineligible_never_master(dut):
    """An ineligible port whose master beats us stays PASSIVE, from reset and across a re-link: it never
    tracks that master and never sends it Sync and Announce as PRE_MASTER or MASTER."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start(eligible=0)
    bench.eligible = [0] * ports
    master = simple_master(0, 0x9100, priority1=100)
    bench.masters[0] = [master]
    decisions, _, _ = eligible_state_decision(bench.own, [master.ds] + [None] * (ports - 1), [0] * ports)
    assert decisions[0] == "PE", decisions
    path = [bench.state(0)]

    async def watch(cycles):
        for _ in range(cycles):
            await bench.wait(1)
            state = bench.state(0)
            assert state not in (UNCALIBRATED, SLAVE, PRE_MASTER, MASTER), \
                f"ineligible port 0 went to {STATE_NAMES[state]}, path {[STATE_NAMES[s] for s in path]}"
            if state != path[-1]:
                path.append(state)

    await watch((ANNOUNCE_TIMEOUT + 8) * ANNOUNCE_INTERVAL)
    assert bench.state(0) == PASSIVE, STATE_NAMES[bench.state(0)]
    assert int(dut.recovery_valid.value) == 0
    bench.link[0] = 0
    await watch(ANNOUNCE_INTERVAL)
    bench.link[0] = 1
    await watch((ANNOUNCE_TIMEOUT + 8) * ANNOUNCE_INTERVAL)
    assert bench.state(0) == PASSIVE
    assert LISTENING in path
    assert not bench.events_of("loss")

    # eligible: a decision at once puts it on the master
    since = bench.cycle
    set_eligible(bench, [1] * ports)
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, RUN_LIMIT, "UNCALIBRATED on eligibility")
    await bench.wait(2)
    assert bench.parent(0) == master.ds.sender
    assert [e[2] for e in bench.events_of("change", since)] == [0]

    # lost while UNCALIBRATED, and again while SLAVE
    for lock in (0, 1):
        await bench.wait(4)
        bench.locked = lock
        if lock:
            await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
        else:
            await bench.wait(8)
            assert bench.state(0) == UNCALIBRATED
        tracked = bench.state(0)
        since = bench.cycle
        set_eligible(bench, [0] * ports)
        left = await bench.wait_for(lambda: bench.state(0) != tracked, LEAVE_LIMIT, "leaving tracking")
        assert bench.state(0) == PASSIVE, STATE_NAMES[bench.state(0)]
        assert int(dut.recovery_valid.value) == 0
        dut._log.info(f"{STATE_NAMES[tracked]} to PASSIVE {left - since} cycles after the loss of eligibility")
        bench.locked = 0
        await bench.wait(4 * ANNOUNCE_INTERVAL)
        assert bench.state(0) == PASSIVE
        assert any(e[2] == 0 for e in bench.events_of("clear", since))
        assert not bench.events_of("loss"), "loss of eligibility reported as master loss"
        set_eligible(bench, [1] * ports)
        await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, RUN_LIMIT, "UNCALIBRATED again")


@cocotb.test()
async def failover_on_ineligible(dut):
    """Boundary clock: the recovery port loses eligibility and the other port's master takes over at once,
    then neither port is eligible and there is no recovery port."""
    ports = int(dut.NUM_PORTS.value)
    if ports < 2:
        return
    bench = Bench(dut, ports)
    await bench.start()
    bench.eligible = [1, 1]
    better = simple_master(0, 0xA100, priority1=100)
    other = simple_master(1, 0xB100, priority1=110)
    bench.masters = [[better], [other]]
    erbest = [better.ds, other.ds]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "port 0 UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "port 0 SLAVE")
    await bench.wait_for(lambda: bench.state(1) == MASTER, 8 * ANNOUNCE_INTERVAL, "port 1 MASTER")

    for eligible in ([0, 1], [0, 0], [1, 0], [1, 1]):
        decisions, ebest, ebest_port = eligible_state_decision(bench.own, erbest, eligible)
        want = expected_states(decisions)
        since = bench.cycle
        set_eligible(bench, eligible)
        bench.locked = 0
        await bench.wait_for(lambda: [s if s != PRE_MASTER else MASTER for s in bench.states()] == want,
                             RUN_LIMIT, f"states {[STATE_NAMES[s] for s in want]} for eligibility {eligible}")
        dut._log.info(f"eligible {eligible}: {decisions}, settled {bench.cycle - since} cycles after the change")
        await bench.wait(since + RUN_LIMIT - bench.cycle)
        if "S1" in decisions:
            assert int(dut.recovery_valid.value) == 1 and int(dut.recovery_port.value) == ebest_port
            assert bench.parent(ebest_port) == ebest.sender
            assert int(dut.ds_gm_identity.value) == ebest.gm_identity
        else:
            assert int(dut.recovery_valid.value) == 0
            assert int(dut.ds_gm_identity.value) == OWN_ID
        assert not bench.events_of("loss")
        if eligible == [0, 1]:
            assert decisions == ["PE", "S1"], decisions
            assert [e[2:] for e in bench.events_of("change", since)] == [(1, 0xB100)]
            assert {e[2] for e in bench.events_of("clear", since)} == {0, 1}
        await bench.wait(4)
        bench.locked = 1
        await bench.wait(4 * ANNOUNCE_INTERVAL)
        assert [s if s != PRE_MASTER else MASTER for s in bench.states()] == \
            [SLAVE if s == UNCALIBRATED else s for s in want]


async def periodic_decision(bench):
    """Return at the apply cycle of the run that follows the next announce interval tick."""
    dut = bench.dut
    for _ in range(LONG_INTERVAL + 64):
        await FallingEdge(dut.clk)
        if int(dut.u_run.interval_tick.value):
            break
    else:
        assert False, "no interval tick"
    for _ in range(64):
        await FallingEdge(dut.clk)
        if int(dut.u_run.apply.value):
            return bench.cycle
    assert False, "no run after the interval tick"


@cocotb.test()
async def decision_after_periodic_run(dut):
    """With the announce interval of the test build, a change of eligibility 1, 4,000, 8,000 and 16,000
    cycles after a periodic run takes effect within a few cycles, both ways, and nothing else has run
    in between."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    bench.eligible = [1] * ports
    better = simple_master(0, 0xA200, priority1=100)
    bench.masters[0] = [better]
    erbest = [better.ds]
    if ports > 1:
        # the same grandmaster one step further, so port 1 decides P2 and runs no timer
        other = simple_master(1, 0xB200, priority1=100, gm=0xA200, steps=1)
        bench.masters[1] = [other]
        erbest.append(other.ds)
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "port 0 UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    await bench.wait(8 * ANNOUNCE_INTERVAL)
    dut.cfg_announce_interval.value = LONG_INTERVAL
    for pm in bench.masters:
        for m in pm:
            m.announcing = False

    runs = []

    async def count_runs():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_run.apply.value):
                runs.append(bench.cycle)

    cocotb.start_soon(count_runs())
    latencies = []
    for offset in (1, 4000, 8000, 16000):
        for eligible in ([0] + [1] * (ports - 1), [1] * ports):
            # one Announce per master keeps the entries from aging out, well before the periodic run
            for p, pm in enumerate(bench.masters):
                for m in pm:
                    bench.ann_queue[p].append(m.record())
            decided = await periodic_decision(bench)
            runs.clear()
            await bench.wait(offset)
            # the periodic run itself may be counted a cycle later, by coroutine order
            between = [c for c in runs if c > decided + 1]
            assert not between, f"offset {offset}: runs {between} between the periodic one at {decided} and the change"
            decisions, _, _ = eligible_state_decision(bench.own, erbest, eligible)
            want = expected_states(decisions)
            changed = bench.cycle
            set_eligible(bench, eligible)
            bench.locked = 0
            await bench.wait_for(lambda: bench.states() == want, RUN_LIMIT,
                                 f"{[STATE_NAMES[s] for s in want]} {offset} cycles after a periodic run")
            latencies.append((offset, eligible, bench.cycle - changed))
            await bench.wait(4)
            if decisions[0] == "S1":
                bench.locked = 1
                await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
            elif ports > 1:
                bench.locked = 1
                await bench.wait_for(lambda: bench.state(1) == SLAVE, 16, "port 1 SLAVE")
    dut._log.info(f"offset, eligibility, cycles to the new states: {latencies}")
    assert all(cycles <= RUN_LIMIT for _, _, cycles in latencies)

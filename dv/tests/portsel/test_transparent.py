"""Port selection in transparent mode, changes of mode, and a link that drops inside a comparison run."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.bmca import (Dataset, best, eligible_state_decision, own_dataset, state_decision,  # noqa: E402
                          transparent_state_decision)
from test_eligible import settle
from test_portsel import (ANNOUNCE_INTERVAL, ANNOUNCE_TIMEOUT, FAULTY, DISABLED, LISTENING, LOSS_DISABLED, LOSS_LINK,
                          MASTER, OWN_ID, PASSIVE, PRE_MASTER, SLAVE, STATE_NAMES, UNCALIBRATED, Bench, Master,
                          master_ds, receiver_of, simple_master, unique_best)
from test_run import run_step

RUN_STEPS = 14
# a change lands at most one run before the run that sees it starts (Comparison run)
DECISION_LIMIT = 2 * RUN_STEPS + 8
TRANSPARENT_STATES = {"S1": UNCALIBRATED, "PASSIVE": PASSIVE, "LISTENING": LISTENING}
DEFAULT_OWN = own_dataset(OWN_ID, 128, 248, 0xFE, 0xFFFF, 128)


def names(states):
    return [STATE_NAMES[s] for s in states]


def set_transparent(bench, value):
    bench.dut.cfg_transparent.value = value


def tracking_ports(bench):
    return [p for p in range(bench.ports) if bench.state(p) in (UNCALIBRATED, SLAVE)]


async def watch_states(bench, cycles, seen):
    """Wait some cycles and collect every state of every port on the way."""
    for _ in range(cycles):
        await FallingEdge(bench.dut.clk)
        seen.update(bench.states())


@cocotb.test()
async def transparent_decisions(dut):
    """Random foreign masters, our own dataset and eligibility in transparent mode against the model. Our
    own dataset never wins, no port goes to PRE_MASTER or MASTER, and the datasets come from Ebest."""
    rng = random.Random(2019)
    bench = Bench(dut, 2)
    await bench.start()
    set_transparent(bench, 1)
    covered = set()
    required = {"S1", "PASSIVE", "LISTENING", "S1 on a master worse than us", "ineligible PASSIVE",
                "none eligible"}
    cases = 0
    while cases < 24 or not required <= covered:
        assert cases < 100, f"cases not covered after {cases}: {required - covered}"
        gm_pool = [rng.getrandbits(64) for _ in range(2)]
        own = own_dataset(OWN_ID, rng.choice([0, 127, 128]), rng.choice([6, 248]), rng.choice([0x21, 0xFE]),
                          rng.choice([0x4E5D, 0xFFFF]), 128)
        masters = []
        for p in range(2):
            clocks = rng.sample(range(1, 1 << 20), rng.choice([0, 1, 2, 3]))
            masters.append([Master(master_ds(rng, p, gm_pool, c + (p << 24))) for c in clocks])
        if not all(unique_best([m.ds for m in pm]) for pm in masters if pm):
            continue
        erbest = [best([m.ds for m in masters[p]]) for p in range(2)]
        if erbest[0] and erbest[1] and not unique_best(erbest):
            continue
        eligible = [int(rng.random() < 0.75) for _ in range(2)]
        decisions, ebest, ebest_port = transparent_state_decision(erbest, [bool(e) for e in eligible])
        boundary, _, _ = eligible_state_decision(own, erbest, [bool(e) for e in eligible])
        cases += 1
        covered |= set(decisions)
        if ebest_port is not None and boundary[ebest_port] in ("M1", "M2"):
            covered.add("S1 on a master worse than us")
        if any(not eligible[p] and erbest[p] is not None and decisions[p] == "PASSIVE" for p in range(2)):
            covered.add("ineligible PASSIVE")
        if not any(eligible) and any(erbest):
            covered.add("none eligible")

        await settle(bench, masters, own, eligible)
        seen = set()
        await watch_states(bench, ANNOUNCE_INTERVAL * (ANNOUNCE_TIMEOUT + 4), seen)
        want = [TRANSPARENT_STATES[d] for d in decisions]
        got = bench.states()
        dut._log.info(f"case {cases}: eligible {eligible}, decisions {decisions}, boundary {boundary}, "
                      f"states {names(got)}")
        assert got == want, f"case {cases}: got {names(got)}, want {names(want)} for {decisions}"
        assert not seen & {PRE_MASTER, MASTER}, f"case {cases}: a port passed through {names(seen)}"
        if ebest_port is not None:
            assert bench.parent(ebest_port) == ebest.sender
            assert int(dut.recovery_valid.value) == 1 and int(dut.recovery_port.value) == ebest_port
            assert int(dut.ds_gm_identity.value) == ebest.gm_identity
            assert int(dut.ds_steps_removed.value) == ebest.steps_removed + 1
        else:
            assert int(dut.recovery_valid.value) == 0
            assert int(dut.ds_gm_identity.value) == OWN_ID
            assert int(dut.ds_steps_removed.value) == 0
    dut._log.info(f"{cases} cases, covered {sorted(covered)}")


async def mode_change(bench, value, want, limit=DECISION_LIMIT):
    """Commit a mode and wait for the ports to reach the wanted states, collecting the states on the way.
    Returns the cycles taken and the states seen."""
    dut = bench.dut
    set_transparent(bench, value)
    seen = set()
    for cycle in range(1, limit + 1):
        await FallingEdge(dut.clk)
        seen.update(bench.states())
        if all(bench.state(p) in w for p, w in enumerate(want)):
            return cycle, seen
    assert False, f"mode {value}: states {names(bench.states())} {limit} cycles after the change, " \
                  f"want {[names(w) for w in want]}"


@cocotb.test()
async def master_with_higher_identity(dut):
    """The master on port 0 has our default dataset but a higher clockIdentity, so our own dataset wins in
    boundary mode and port 0 is master. In transparent mode port 0 tracks it and port 1, which hears no
    master, listens. Back in boundary mode both ports are master again."""
    bench = Bench(dut, 2)
    await bench.start()
    own = DEFAULT_OWN
    identity = OWN_ID + 1
    master = Master(Dataset(own.priority1, own.clock_class, own.clock_accuracy, own.variance, own.priority2,
                            identity, 0, (identity << 16) | 1, receiver_of(0)))
    erbest = [master.ds, None]
    boundary, _, _ = state_decision(own, erbest)
    transparent, ebest, ebest_port = transparent_state_decision(erbest)
    assert boundary == ["M2", "M2"] and transparent == ["S1", "LISTENING"] and ebest_port == 0, \
        (boundary, transparent)

    bench.masters[0] = [master]
    seen = set()
    await watch_states(bench, ANNOUNCE_INTERVAL * (ANNOUNCE_TIMEOUT + 4), seen)
    assert bench.states() == [MASTER, MASTER], names(bench.states())
    assert UNCALIBRATED not in seen and SLAVE not in seen

    since = bench.cycle
    cycles, seen = await mode_change(bench, 1, [(UNCALIBRATED,), (LISTENING,)])
    dut._log.info(f"transparent mode: port 0 tracks after {cycles} cycles, states on the way {names(seen)}")
    assert bench.parent(0) == master.ds.sender
    assert int(dut.recovery_valid.value) == 1 and int(dut.recovery_port.value) == 0
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "port 0 SLAVE")
    assert int(dut.ds_gm_identity.value) == identity and int(dut.ds_steps_removed.value) == 1
    assert [(e[2], e[3]) for e in bench.events_of("change", since)] == [(0, identity & 0xFFFF_FFFF)]
    seen = set()
    await watch_states(bench, 8 * ANNOUNCE_INTERVAL, seen)
    assert bench.states() == [SLAVE, LISTENING], names(bench.states())
    assert not seen & {PRE_MASTER, MASTER, PASSIVE}, names(seen)

    since = bench.cycle
    cycles, seen = await mode_change(bench, 0, [(PRE_MASTER, MASTER), (PRE_MASTER, MASTER)])
    dut._log.info(f"boundary mode: port 0 master after {cycles} cycles, states on the way {names(seen)}")
    bench.locked = 0
    assert int(dut.recovery_valid.value) == 0
    await bench.wait(2 * ANNOUNCE_INTERVAL)
    assert bench.states() == [MASTER, MASTER], names(bench.states())
    assert int(dut.ds_gm_identity.value) == OWN_ID and int(dut.ds_steps_removed.value) == 0
    assert not bench.events_of("loss", since)


@cocotb.test()
async def pre_master_to_listening(dut):
    """Port 0 tracks a better master and port 1 hears a worse one, so port 1 decides M3 and waits in
    PRE_MASTER. A change to transparent mode in that wait takes port 1 to PASSIVE without passing through
    MASTER, and port 0 keeps its master. Back in boundary mode port 1 qualifies as master again."""
    bench = Bench(dut, 2)
    await bench.start()
    better = simple_master(0, 0xA000, priority1=100, steps=2)
    worse = simple_master(1, 0xB000, priority1=150)
    erbest = [better.ds, worse.ds]
    boundary, _, _ = state_decision(DEFAULT_OWN, erbest)
    transparent, _, _ = transparent_state_decision(erbest)
    assert boundary == ["S1", "M3"] and transparent == ["S1", "PASSIVE"], (boundary, transparent)

    bench.masters = [[better], [worse]]
    await bench.wait_for(lambda: bench.states() == [UNCALIBRATED, PRE_MASTER], 8 * ANNOUNCE_INTERVAL,
                         "port 0 UNCALIBRATED and port 1 PRE_MASTER")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "port 0 SLAVE")
    assert bench.state(1) == PRE_MASTER, "the M3 qualification of port 1 ended too early for the case"

    since = bench.cycle
    cycles, seen = await mode_change(bench, 1, [(SLAVE,), (PASSIVE,)])
    dut._log.info(f"transparent mode: port 1 PASSIVE after {cycles} cycles, states on the way {names(seen)}")
    assert MASTER not in seen, names(seen)
    seen = set()
    await watch_states(bench, 6 * ANNOUNCE_INTERVAL, seen)
    assert bench.states() == [SLAVE, PASSIVE] and seen == {SLAVE, PASSIVE}, names(seen)
    assert bench.parent(0) == better.ds.sender

    # M3 qualification is stepsRemoved + 1 intervals, and our stepsRemoved is the parent's plus one
    cycles, seen = await mode_change(bench, 0, [(SLAVE,), (PRE_MASTER,)])
    dut._log.info(f"boundary mode: port 1 PRE_MASTER after {cycles} cycles")
    await bench.wait_for(lambda: bench.state(1) == MASTER, (better.ds.steps_removed + 3) * ANNOUNCE_INTERVAL,
                         "port 1 MASTER")
    assert bench.state(0) == SLAVE and bench.parent(0) == better.ds.sender
    assert not bench.events_of("loss", since) and not bench.events_of("change", since)


async def track_port_0(bench, master):
    dut = bench.dut
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED and bench.parent(0) == master.ds.sender,
                         8 * ANNOUNCE_INTERVAL, "port 0 UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "port 0 SLAVE")
    await bench.wait(8)
    assert int(dut.recovery_port.value) == 0


@cocotb.test()
async def failover_on_link_drop_in_run(dut):
    """Port 0 tracks master A and port 1 hears the worse master B. The link of port 0 drops (or port 0 is
    disabled) between runs or at a step of a run, in both modes. A port without link at any time in a run
    offers no Ebest to it, so the model's decision without port 0 holds at the end of that same run: port
    1 tracks B from the cycle after the run is applied and port 0 leaves for FAULTY (DISABLED) in that
    cycle with one master loss. Between runs port 0 is FAULTY in the next cycle and port 1 tracks B after
    the next run. Only one port ever tracks."""
    bench = Bench(dut, 2)
    await bench.start()
    own = DEFAULT_OWN
    master_a = simple_master(0, 0xA000, priority1=100)
    master_b = simple_master(1, 0xB000, priority1=110)
    erbest = [master_a.ds, master_b.ds]
    failures = []
    for transparent in (0, 1):
        if transparent:
            decisions, ebest, ebest_port = transparent_state_decision(erbest, [False, True])
        else:
            decisions, ebest, ebest_port = eligible_state_decision(own, erbest, [False, True])
        assert decisions[1] == "S1" and ebest_port == 1 and ebest.sender == master_b.ds.sender, decisions
        set_transparent(bench, transparent)
        for step, disable in ((None, False), (1, False), (6, False), (13, False), (RUN_STEPS, False),
                              (6, True)):
            bench.masters = [[master_a], [master_b]]
            await track_port_0(bench, master_a)
            before = bench.state(1)
            if step is None:
                while int(dut.u_run.busy.value) or any(bench.ann_queue):
                    await FallingEdge(dut.clk)
            else:
                await run_step(bench, step)
            since = bench.cycle
            if disable:
                dut.cfg_port_enable.value = 0b10
            else:
                bench.link[0] = 0
                dut.link_up.value = 0b10
            left, cause = (DISABLED, LOSS_DISABLED) if disable else (FAULTY, LOSS_LINK)
            apply = None if step is None else RUN_STEPS - step
            trace = []
            for cycle in range(1, 3 * RUN_STEPS + 8):
                await FallingEdge(dut.clk)
                if cycle < RUN_STEPS and apply is not None and int(dut.u_run.apply.value):
                    assert cycle == apply, f"run applied in cycle {cycle}, want {apply}"
                trace.append((cycle, bench.state(0), bench.state(1), len(tracking_ports(bench))))
            bench.locked = 0
            await bench.wait(2)
            losses = [(e[2], e[3]) for e in bench.events_of("loss", since)]

            case = f"{'transparent' if transparent else 'boundary'} mode, " \
                   f"{'disable' if disable else 'link drop'} " \
                   f"{'between runs' if step is None else f'at run step {step}'}, port 1 was {STATE_NAMES[before]}"
            port_0_left = next((c for c, s0, _, _ in trace if s0 == left), None)
            port_1_tracks = next((c for c, _, s1, _ in trace if s1 == UNCALIBRATED), None)
            dut._log.info(f"{case}: port 0 {STATE_NAMES[left]} in cycle {port_0_left}, port 1 tracks B in "
                          f"cycle {port_1_tracks}, losses {losses}")
            problems = []
            if step is None:
                if port_0_left != 1:
                    problems.append(f"port 0 {STATE_NAMES[left]} in cycle {port_0_left}, want 1")
                if port_1_tracks is None or port_1_tracks > DECISION_LIMIT:
                    problems.append(f"port 1 tracks in cycle {port_1_tracks}, want {DECISION_LIMIT} or less")
            else:
                if port_0_left != apply + 1:
                    problems.append(f"port 0 {STATE_NAMES[left]} in cycle {port_0_left}, want {apply + 1}")
                if port_1_tracks != apply + 1:
                    problems.append(f"port 1 tracks in cycle {port_1_tracks}, want {apply + 1}, the cycle after "
                                    f"the run of the drop")
            if any(n > 1 for _, _, _, n in trace):
                problems.append("two ports tracked at once")
            if bench.parent(1) != master_b.ds.sender:
                problems.append(f"parent of port 1 0x{bench.parent(1):X}")
            if losses != [(0, cause)]:
                problems.append(f"master losses {losses}")
            failures += [f"{case}: {p}" for p in problems]

            # restore port 0, which then wins again
            bench.link[0] = 1
            dut.link_up.value = 0b11
            dut.cfg_port_enable.value = 0b11
    assert not failures, "\n".join(failures)


@cocotb.test()
async def link_flap_in_run(dut):
    """The link of the tracking port 0 drops for a few cycles inside a run and is back before the run ends.
    Port 0 still offers no Ebest to that run, so port 1 takes over in it and port 0 leaves for FAULTY with
    one master loss. When port 1 hears no master, port 0 keeps its state through the run. Only one port
    ever tracks."""
    bench = Bench(dut, 2)
    await bench.start()
    master_a = simple_master(0, 0xA000, priority1=100)
    master_b = simple_master(1, 0xB000, priority1=110)
    failures = []
    for with_b in (True, False):
        bench.masters = [[master_a], [master_b] if with_b else []]
        await track_port_0(bench, master_a)
        await run_step(bench, 3)
        since = bench.cycle
        bench.link[0] = 0
        dut.link_up.value = 0b10
        trace = []
        for cycle in range(1, 3 * RUN_STEPS):
            await FallingEdge(dut.clk)
            if cycle == 4:
                bench.link[0] = 1
                dut.link_up.value = 0b11
            trace.append((bench.state(0), bench.state(1), len(tracking_ports(bench))))
        apply = RUN_STEPS - 3
        losses = [(e[2], e[3]) for e in bench.events_of("loss", since)]
        case = f"flap at run step 3, port 1 {'hears B' if with_b else 'hears no master'}"
        dut._log.info(f"{case}: (port 0, port 1) {[(STATE_NAMES[a], STATE_NAMES[b]) for a, b, _ in trace]}")
        if any(n > 1 for _, _, n in trace):
            failures.append(f"{case}: two ports tracked at once")
        after = trace[apply]
        if with_b:
            if after[:2] != (FAULTY, UNCALIBRATED) or losses != [(0, LOSS_LINK)]:
                failures.append(f"{case}: after the run {names(after[:2])}, losses {losses}")
        else:
            if trace[apply][0] != SLAVE or losses:
                failures.append(f"{case}: after the run port 0 {STATE_NAMES[after[0]]}, losses {losses}")
        bench.locked = 0
        await bench.wait(4)
    assert not failures, "\n".join(failures)

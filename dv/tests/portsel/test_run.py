"""Table and default dataset changes that land while a comparison run is in progress."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.bmca import Dataset, best, own_dataset, state_decision  # noqa: E402
from test_eligible import set_eligible
from test_portsel import (ANNOUNCE_INTERVAL, ANNOUNCE_TIMEOUT, LISTENING, LOSS_DISABLED, LOSS_LINK, MASTER, OWN_ID, PASSIVE,
                          PRE_MASTER, SLAVE, STATE_NAMES, UNCALIBRATED, Bench, Master, master_ds, simple_master,
                          unique_best)

# spacing the testbench keeps between Announces of one port, above the 16 the unit needs
SPACING = 20


def erbest_of(masters):
    return [best([m.ds for m in port_masters]) for port_masters in masters]


def decidable(masters):
    """True when no best depends on the order in which entries are compared."""
    for port_masters in masters:
        if port_masters and not unique_best([m.ds for m in port_masters]):
            return False
    erbest = [e for e in erbest_of(masters) if e is not None]
    return len(erbest) < 2 or unique_best(erbest)


def expected(own, masters):
    """Observable outcome of a run on these tables: states, parents and datasets."""
    decisions, ebest, ebest_port = state_decision(own, erbest_of(masters))
    states = []
    parents = []
    for p, decision in enumerate(decisions):
        if decision == "S1":
            states.append((UNCALIBRATED,))
            parents.append(ebest.sender)
        elif decision in ("P1", "P2"):
            states.append((PASSIVE,))
            parents.append(0)
        else:
            states.append((PRE_MASTER, MASTER))
            parents.append(0)
    if "S1" in decisions:
        datasets = (ebest.gm_identity, ebest.priority1, ebest.steps_removed + 1)
    else:
        datasets = (own.gm_identity, own.priority1, 0)
    return decisions, states, parents, datasets


def in_force(want, own):
    """The outcome `want` with our own dataset as it is now, wherever that dataset is in force.

    A run decides on the default dataset it copied at its start, but the
    datasets sent in Announce follow the configuration of the cycle.
    """
    decisions, states, parents, datasets = want
    if "S1" not in decisions:
        datasets = (own.gm_identity, own.priority1, 0)
    return decisions, states, parents, datasets


def observed(bench):
    dut = bench.dut
    return (bench.states(), [bench.parent(p) for p in range(bench.ports)],
            (int(dut.ds_gm_identity.value), int(dut.ds_priority1.value), int(dut.ds_steps_removed.value)))


def matches(seen, want):
    states, parents, datasets = seen
    _, want_states, want_parents, want_datasets = want
    return (all(s in w for s, w in zip(states, want_states)) and parents == want_parents
            and datasets == want_datasets)


def describe(seen):
    states, parents, datasets = seen
    return f"states {[STATE_NAMES[s] for s in states]}, parents {[hex(p) for p in parents]}, " \
           f"datasets {[hex(d) for d in datasets]}"


class RunWatch:
    """Counts the cycles in which a held Announce or a new default dataset waits on a run."""

    def __init__(self, dut, ports):
        self.dut = dut
        self.ports = ports
        self.waiting = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.u_run.busy.value):
                continue
            held = any(int(dut.g_table[p].u_table.ann_pending_reg.value) for p in range(self.ports))
            if held or int(dut.u_run.d0_changed.value):
                self.waiting += 1


async def announce(bench, port, master):
    """Send one Announce of a master, apart from the last one on its port."""
    while bench.ann_queue[port] or bench.cycle - bench.last_announce[port] < SPACING:
        await FallingEdge(bench.dut.clk)
    bench.ann_queue[port].append(master.record())
    while bench.ann_queue[port]:
        await FallingEdge(bench.dut.clk)


async def run_step(bench, step):
    """Wait for a falling edge inside a run at the given step."""
    for _ in range(4 * ANNOUNCE_INTERVAL):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.u_run.run_step_reg.value) == step:
            return
    assert False, f"no run reached step {step}"


def new_master(rng, port, gm_pool, used):
    clock = rng.randrange(1, 1 << 20)
    while clock in used:
        clock = rng.randrange(1, 1 << 20)
    used.add(clock)
    return Master(master_ds(rng, port, gm_pool, clock + (port << 24)))


@cocotb.test()
async def changes_during_run(dut):
    """Announces and default dataset changes land mid-run; both runs must match the model."""
    rng = random.Random(1588)
    ports = int(dut.NUM_PORTS.value)
    run_steps = 14 if ports > 1 else 11
    limit = 2 * run_steps + 8
    bench = Bench(dut, ports)
    await bench.start()
    watch = RunWatch(dut, ports)
    cases = 0
    moved = 0
    kinds_seen = set()
    while cases < 16:
        gm_pool = [rng.getrandbits(64) for _ in range(2)]
        own = own_dataset(OWN_ID, rng.choice([127, 128]), rng.choice([6, 248, 248]), rng.choice([0x21, 0xFE]),
                          rng.choice([0x4E5D, 0xFFFF]), 128)
        used = set()
        masters = []
        for p in range(ports):
            count = rng.choice([0, 1, 2, 3]) if ports > 1 else rng.choice([1, 2, 3])
            masters.append([new_master(rng, p, gm_pool, used) for _ in range(count)])
        if not decidable(masters):
            continue

        # the changes of this case, all landing in the same run
        changes = []
        kinds = ["default", "newcomer"] + (["update"] if any(masters) else [])
        for p in (range(ports) if ports > 1 and rng.random() < 0.4 else [rng.randrange(ports)]):
            kind = rng.choice(kinds)
            if kind == "update" and not masters[p]:
                kind = "newcomer"
            changes.append((kind, p))
        if sum(kind == "default" for kind, _ in changes) > 1:
            changes = changes[:1]

        after_own = own
        after = [list(port_masters) for port_masters in masters]
        plan = []
        newcomers = []
        for kind, p in changes:
            if kind == "default":
                while after_own == own:
                    after_own = own_dataset(OWN_ID, rng.choice([100, 127, 128, 200]), rng.choice([6, 248]),
                                            own.clock_accuracy, own.variance, own.priority2)
            elif kind == "newcomer":
                master = new_master(rng, p, gm_pool, used)
                after[p].append(master)
                plan.append((p, master))
                newcomers.append((p, master))
            else:
                old = rng.choice(masters[p])
                ds = master_ds(rng, p, gm_pool, old.ds.sender >> 16)
                master = Master(Dataset(**dict(ds.__dict__, sender=old.ds.sender)))
                after[p][after[p].index(old)] = master
                plan.append((p, master))
        if not decidable(after):
            continue
        cases += 1
        kinds_seen |= {kind for kind, _ in changes}

        # clean tables, the masters of the case, and time to settle
        bench.masters = [[] for _ in range(ports)]
        bench.link = [0] * ports
        await bench.wait(8)
        bench.set_own(own)
        bench.link = [1] * ports
        bench.masters = masters
        before = expected(own, masters)
        steps = max([m.ds.steps_removed for pm in masters for m in pm], default=0)
        await bench.wait(ANNOUNCE_INTERVAL * (ANNOUNCE_TIMEOUT + steps + 4))
        seen = observed(bench)
        assert matches(seen, before), f"case {cases}: settled on {describe(seen)}, want {before}"

        # announcing stops, so the test alone places Announces from here on
        for pm in masters:
            for m in pm:
                m.announcing = False
        for p in range(ports):
            for m in masters[p]:
                await announce(bench, p, m)
        # a newcomer's first Announce leaves its entry unqualified
        for p, master in newcomers:
            await announce(bench, p, master)
        await bench.wait(limit)
        assert matches(observed(bench), before)

        step = rng.randrange(1, run_steps - 2)
        waiting = watch.waiting
        await run_step(bench, step)
        for p, master in plan:
            bench.ann_queue[p].append(master.record())
        if after_own is not own:
            bench.set_own(after_own)
        landed_at = bench.cycle

        # the run in progress decides on the tables it started with
        for _ in range(run_steps):
            if int(dut.u_run.apply.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.u_run.apply.value), "the run did not reach its apply cycle"
        await FallingEdge(dut.clk)
        seen = observed(bench)
        decided = in_force(before, after_own)
        assert matches(seen, decided), \
            f"case {cases}: the run in progress gave {describe(seen)}, want {decided}"
        assert watch.waiting > waiting, f"case {cases}: nothing waited on the run"

        # the next run sees the change
        want = expected(after_own, after)
        while not matches(observed(bench), want):
            assert bench.cycle - landed_at <= limit, \
                f"case {cases} {changes}: {describe(observed(bench))} after {limit} cycles, want {want}"
            await FallingEdge(dut.clk)
        if want[1:] != before[1:]:
            moved += 1
        dut._log.info(f"case {cases}: {changes} at step {step}, decisions {before[0]} to {want[0]}, "
                      f"settled {bench.cycle - landed_at} cycles after landing")
    dut._log.info(f"{cases} cases, {moved} changed the outcome, kinds {sorted(kinds_seen)}")
    assert moved >= cases // 3, f"only {moved} of {cases} changes moved the outcome"
    assert kinds_seen == {"default", "newcomer", "update"}, kinds_seen


@cocotb.test()
async def no_run_without_cause(dut):
    """Slave-only ports with no master: after the listening timeout, one run per announce interval."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    dut.cfg_slave_only.value = (1 << ports) - 1
    await bench.wait((ANNOUNCE_TIMEOUT + 4) * ANNOUNCE_INTERVAL)
    assert bench.states() == [LISTENING] * ports, describe(observed(bench))

    intervals = 4
    starts, busy_last = 0, 0
    for _ in range(intervals * ANNOUNCE_INTERVAL):
        await FallingEdge(dut.clk)
        busy = int(dut.u_run.busy.value)
        starts += busy and not busy_last
        busy_last = busy
    assert starts <= intervals + 1, f"{starts} runs in {intervals} announce intervals with nothing changing"
    assert bench.states() == [LISTENING] * ports, describe(observed(bench))


def changes(trace):
    """The cycles of a trace in which anything changed."""
    return [entry for n, entry in enumerate(trace) if n == 0 or entry[1:] != trace[n - 1][1:]]


async def slave_on(bench, master):
    bench.masters[0] = [master]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    await bench.wait(8)


async def drop_slave_link(bench, step, falls, disable=False):
    """The link of the SLAVE port 0 drops in cycle 0, between runs (step None) or at a step of a run, and
    with falls its eligibility falls in cycle 2, as the ESMC unit of a qualified port drops it. Returns a
    description of the case and what went against the rules between runs: FAULTY in the next cycle between
    runs, and inside a run SLAVE and the recovery port through the cycle after the one in which the run is
    applied, the last of the run, then FAULTY from the second cycle after it and never PASSIVE, because
    FAULTY comes first among those rules. The link drop of a SLAVE port is one master loss with the
    link-down cause. With disable the port is disabled instead of losing its link, and DISABLED and the
    disabled cause take the place of FAULTY and the link-down cause."""
    dut = bench.dut
    ports = bench.ports
    run_steps = 14 if ports > 1 else 11
    all_ports = (1 << ports) - 1
    since = bench.cycle
    if step is None:
        while int(dut.u_run.busy.value) or any(bench.ann_queue):
            await FallingEdge(dut.clk)
    else:
        await run_step(bench, step)
    busy = int(dut.u_run.busy.value)
    assert busy == int(step is not None), f"step {step}: busy {busy} in the cycle of the drop"
    left, cause = ("DISABLED", LOSS_DISABLED) if disable else ("FAULTY", LOSS_LINK)
    if disable:
        dut.cfg_port_enable.value = all_ports & ~1
    else:
        bench.link[0] = 0
        dut.link_up.value = all_ports & ~1
    trace = []
    apply = None
    for cycle in range(1, 3 * run_steps):
        await FallingEdge(dut.clk)
        if cycle == 2 and falls:
            set_eligible(bench, [0] + [1] * (ports - 1))
        recovery = int(dut.recovery_valid.value) and int(dut.recovery_port.value) == 0
        trace.append((cycle, STATE_NAMES[bench.state(0)], int(recovery)))
        if apply is None and step is not None and int(dut.u_run.apply.value):
            apply = cycle
    bench.locked = 0
    await bench.wait(4)
    losses = [(e[2], e[3]) for e in bench.events_of("loss", since)]
    set_eligible(bench, [1] * ports)
    bench.link[0] = 1
    dut.link_up.value = all_ports
    dut.cfg_port_enable.value = all_ports

    case = f"{'disable' if disable else 'drop'} {'between runs' if step is None else f'at run step {step}'}, " \
           f"eligibility {'falls in cycle 2' if falls else 'kept'}"
    dut._log.info(f"{case}: run applied in cycle {apply}, (cycle, state, recovery port) {changes(trace)}, "
                  f"master losses {losses}")
    problems = []
    if step is None:
        want = [(c, left, 0) for c, _, _ in trace]
        if trace != want:
            problems.append(f"(cycle, state, recovery port) got {changes(trace)}, want {changes(want)}")
    else:
        # the drop is in run cycle `step`, and the decision lands in the last cycle of the run
        assert apply == run_steps - step, f"{case}: run applied in cycle {apply}, want {run_steps - step}"
        assert apply > 2, f"{case}: run applied in cycle {apply}, before the eligibility falls"
        for cycle, state, recovery in trace:
            if cycle <= apply + 1:
                good = (state, recovery) == ("SLAVE", 1)
            else:
                good = (state, recovery) == (left, 0)
            if not good:
                problems.append(f"cycle {cycle}, run applied in cycle {apply}: {state}, recovery port {recovery}")
                break
    if losses != [(0, cause)]:
        problems.append(f"master loss events {losses}")
    return case, [f"{case}: {p}" for p in problems], trace


@cocotb.test()
async def recovery_link_drop(dut):
    """The link of the SLAVE port drops between runs, with its eligibility falling two cycles later, and
    inside a run with its eligibility kept. Between runs the port is FAULTY in the next cycle, so it is no
    longer the recovery port in the cycle its eligibility falls. Inside a run it stays the recovery port
    until the run has been applied."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x7100, priority1=100)
    failures = []
    for step, falls in ((None, True), (1, False)):
        await slave_on(bench, master)
        _, problems, _ = await drop_slave_link(bench, step, falls)
        failures += problems
    assert not failures, "\n".join(failures)

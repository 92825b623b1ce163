"""Boundary clock set-up, the checks of a port's service as master and the time error monitor."""

import random
import sys
from pathlib import Path

from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from env import Env, PS_MASTER, PS_SLAVE, PS_UNCALIBRATED, STAGES, STAGE_LOCKED, now_fs  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.link import LinkConfig, CYCLE_FS, FS_PER_NS, LANE_FS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402
from test_top import (BLOCK_CLOCK_ID, BUILD, SYNC_CYCLES, check_pcap, cold_lock,  # noqa: E402
                      drain_events, lock_link, program_port, write_results)
from neighbour import Neighbour  # noqa: E402

MASTER_FLAGS = ptp.FLAG_PTP_TIMESCALE | ptp.FLAG_UTC_OFFSET_VALID
# The change between two edges carries the noise of both, so the allowance is
# three sigma of a difference of two independent samples.
NOISE_ALLOWANCE = 3 * 2 ** 0.5


def second_link():
    return LinkConfig(tx_local=round(18.25 * FRAC), rx_local=round(29.5 * FRAC),
                      tx_peer=round(14.5 * FRAC), rx_peer=round(15.75 * FRAC),
                      fiber_sm_subns=round(301.9 * FRAC), asymmetry=-round(0.003 * (1 << 30)),
                      noise_sigma_fs=20_000)


def make_env(dut, seed, masters=(True, True)):
    """Two ports, each with a neighbour. A neighbour that is not a master only takes service."""
    env = Env(dut, role=["slave", "slave"], num_ports=2, seed=seed,
              link=[lock_link(), second_link()])
    for port in range(2):
        far = Neighbour(port, env.links[port], random.Random(seed * 7 + port), env.master_epoch_fs,
                        transport="l2", link_timer=env.parameters["LINK_TIMER_CYCLES"],
                        clock_identity=0x001122FFFE334455 + (port << 8),
                        sync_interval=env.parameters["SYNC_INTERVAL_RESET"],
                        announce_interval=env.parameters["ANNOUNCE_INTERVAL_RESET"])
        far.running = masters[port]
        far.an.enabled = env.an
        far.an.restart()
        env.far[port] = far
    return env


async def bring_up(env, name):
    """Program both ports, connect both links and lock on port 0."""
    for port in range(2):
        await program_port(env, port, link=env.links[port])
    await env.commit()
    bound = sum([await env.regs.read(reg) for reg in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    divider = env.connect(0)
    env.connect(1)
    results = await cold_lock(env, bound, divider, name=name)
    return results, bound, divider


def parent_dataset(master):
    """What a port serves while we recover from `master`: its dataset one step further."""
    data = dict(master.dataset())
    data["steps_removed"] += 1
    return data


# time of day against the edge count

async def anchor(env):
    """Tie edge numbers to the time of day with a TOD_NS read, checked at the next PPS edge.

    Returns the index of the anchoring read in env.tod_reads.
    """
    cycle, tod, _ = await env.read_tod()
    first = len(env.tod_reads) - 1
    env.clock.anchor_tod(cycle, tod.sec * NS_PER_SEC + tod.ns)
    if tod.frac or tod.ns % 16:
        env.fail(f"time of day {tod} off the 16 ns edge grid while locked")
    start = len(env.pps_times)
    while len(env.pps_times) == start:
        await env.wait_cycles(256)
    pps_cycle = await edge_cycle(env, env.pps_times[-1])
    residual = env.clock.tod_at_cycle(pps_cycle) % env.parameters["PPS_PERIOD_NS"]
    if residual:
        env.fail(f"PPS edge {residual} ns past a multiple of the period from the TOD_NS anchor")
    return first


async def edge_cycle(env, t_fs):
    while not env.clock.edges or env.clock.edges[-1] < t_fs:
        await env.wait_cycles(16)
    return env.clock.cycle_of(t_fs)


def tod_steps(env, first_read):
    """Snapshots since first_read that are off the anchored count: (cycle, ns off)."""
    off = []
    for cycle, ts, valid in env.tod_reads[first_read:]:
        delta = ts.sec * NS_PER_SEC + ts.ns - env.clock.tod_at_cycle(cycle)
        if delta or ts.frac:
            off.append((cycle, delta + ts.frac / FRAC))
    return off


def time_errors(env, first_cycle, last_cycle):
    """Master time minus the block's counted time of day at every clk_ref edge, in fs."""
    clock = env.clock
    base = clock.base()
    edges = clock.edges
    epoch = env.master_epoch_fs
    cycle0, tod0 = clock.anchor
    errors = []
    for cycle in range(first_cycle, min(last_cycle, base + len(edges))):
        tod_fs = (tod0 + 16 * (cycle - cycle0)) * FS_PER_NS
        errors.append(epoch + edges[cycle - base] - tod_fs)
    return errors


def error_changes(env, first_cycle, last_cycle, first_read):
    """Largest edge-to-edge and PPS-to-PPS change of the time error over a window.

    A snapshot off the anchored count is a step of the time of day and counts as a
    change of that size at the edge where it appeared.
    """
    errors = time_errors(env, first_cycle, last_cycle)
    edge_worst = max((abs(b - a) for a, b in zip(errors, errors[1:])), default=0)
    edge_at = None
    if errors:
        changes = [abs(b - a) for a, b in zip(errors, errors[1:])]
        if changes:
            edge_at = first_cycle + 1 + changes.index(edge_worst)
    period = env.parameters["PPS_PERIOD_NS"]
    pps = []
    off_grid = []
    for t in env.pps_times:
        try:
            cycle = env.clock.cycle_of(t)
        except KeyError:
            continue
        if first_cycle <= cycle < first_cycle + len(errors):
            if env.clock.tod_at_cycle(cycle) % period:
                off_grid.append(cycle)
            pps.append((cycle, errors[cycle - first_cycle]))
    pps_changes = [(b[0], b[1] - a[1]) for a, b in zip(pps, pps[1:])]
    pps_worst = max(pps_changes, key=lambda c: abs(c[1]), default=(None, 0))
    steps = [(c, d) for c, d in tod_steps(env, first_read) if first_cycle <= c < last_cycle]
    step_worst = max((abs(d) * FS_PER_NS for _, d in steps), default=0)
    return dict(edges=len(errors), edge_worst_ps=edge_worst / 1000, edge_worst_cycle=edge_at,
                pps_edges=len(pps), pps_worst_ps=pps_worst[1] / 1000, pps_worst_cycle=pps_worst[0],
                pps_off_count=off_grid[:4], tod_steps=steps[:4], step_worst_ps=step_worst / 1000,
                pps_errors_ps=[round(e / 1000, 1) for _, e in pps])


def check_error_changes(env, figures, what):
    lsb_fs = 16 * FS_PER_NS >> env.parameters["DMTD_LOG2N"]
    noise_fs = max(link.noise_sigma_fs for link in env.links)
    bound_ps = (lsb_fs + NOISE_ALLOWANCE * noise_fs) / 1000
    figures["bound_ps"] = bound_ps
    if figures["tod_steps"]:
        env.fail(f"{what}: time of day off the edge count (cycle, ns): {figures['tod_steps']}")
    if figures["pps_off_count"]:
        env.fail(f"{what}: PPS edges at cycles {figures['pps_off_count']} off a multiple of the period")
    if figures["step_worst_ps"] > bound_ps:
        env.fail(f"{what}: time error changed by {figures['step_worst_ps']:.1f} ps at a step of "
                 f"the time of day, bound {bound_ps:.1f} ps")
    if figures["edge_worst_ps"] > bound_ps:
        env.fail(f"{what}: time error changed by {figures['edge_worst_ps']:.1f} ps from one "
                 f"clk_ref edge to the next at cycle {figures['edge_worst_cycle']}, bound "
                 f"{bound_ps:.1f} ps")
    if abs(figures["pps_worst_ps"]) > bound_ps:
        env.fail(f"{what}: PPS time error changed by {figures['pps_worst_ps']:.1f} ps from one "
                 f"PPS edge to the next at cycle {figures['pps_worst_cycle']}, bound {bound_ps:.1f} ps")


# service of one port as master

def count(far, kind, since_fs):
    return sum(1 for t, m in far.messages if t >= since_fs and m.msg_type == kind)


async def take_service(env, far, follow_ups=4, responses=3, announces=1, limit=24):
    """Wait for fresh traffic from the block to `far`. Returns the start of the window."""
    since = now_fs()
    start = env.cycles()
    while env.cycles() - start < limit * SYNC_CYCLES:
        await env.wait_cycles(SYNC_CYCLES // 2)
        await env.read_tod()
        if count(far, ptp.FOLLOW_UP, since) >= follow_ups and \
                count(far, ptp.DELAY_RESP, since) >= responses and \
                count(far, ptp.ANNOUNCE, since) >= announces:
            return since
    env.fail(f"port {far.port} did not serve within {limit} Sync intervals: "
             f"{count(far, ptp.FOLLOW_UP, since)} Follow_Up, {count(far, ptp.DELAY_RESP, since)} "
             f"Delay_Resp, {count(far, ptp.ANNOUNCE, since)} Announce")
    return since


def check_service(env, far, port, dataset, what, since_fs=0, until_fs=None, steady=True):
    """Every message the block sent to `far` as master between since_fs and until_fs.

    t1 must equal the counted time of day at the Sync's SFD edge, so the anchor must
    hold over the window. With `steady` the port was MASTER throughout, so Syncs are
    exactly one interval apart. A dataset of None leaves the Announce body unchecked.
    """
    clock = env.clock
    params = env.parameters
    log_sync = params["LOG_SYNC_INTERVAL_RESET"]
    log_announce = params["LOG_ANNOUNCE_INTERVAL_RESET"]
    until_fs = until_fs if until_fs is not None else 1 << 80
    found = dict(syncs=0, follow_ups=0, responses=0, announces=0, t4_worst_ps=0.0)
    last_sync = {}
    syncs = []
    followed = set()
    for t, msg in far.messages:
        inside = since_fs <= t < until_fs
        if msg.msg_type == ptp.SYNC:
            last_sync[msg.sequence_id] = t
        elif msg.msg_type == ptp.FOLLOW_UP:
            followed.add((msg.sequence_id, last_sync.get(msg.sequence_id)))
        if not inside:
            continue
        if (msg.clock_identity, msg.port_number, msg.domain) != (BLOCK_CLOCK_ID, port + 1, 0):
            env.fail(f"{what}: message type {msg.msg_type} from {msg.clock_identity:#x}/"
                     f"{msg.port_number} domain {msg.domain}")
            break
        if msg.timestamp[1] >= NS_PER_SEC:
            env.fail(f"{what}: nanoseconds {msg.timestamp[1]} not below 10^9")
        if msg.msg_type == ptp.SYNC:
            syncs.append((t, msg))
            if not msg.flags & ptp.FLAG_TWO_STEP or msg.log_interval != log_sync or \
                    msg.timestamp != (0, 0):
                env.fail(f"{what}: Sync seq {msg.sequence_id} flags {msg.flags:#06x}, log "
                         f"interval {msg.log_interval}, originTimestamp {msg.timestamp}")
        elif msg.msg_type == ptp.FOLLOW_UP:
            found["follow_ups"] += 1
            sync_fs = last_sync.get(msg.sequence_id)
            if sync_fs is None:
                env.fail(f"{what}: Follow_Up seq {msg.sequence_id} without its Sync")
                continue
            expected_ns = clock.tod_at_cycle(clock.cycle_of(sync_fs - LANE_FS)) + 8
            t1_subns = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC + msg.correction
            if t1_subns != expected_ns * FRAC:
                env.fail(f"{what}: Follow_Up seq {msg.sequence_id} t1 {t1_subns / FRAC:.4f} ns, "
                         f"the Sync SFD left at {expected_ns} ns")
            if msg.log_interval != log_sync:
                env.fail(f"{what}: Follow_Up seq {msg.sequence_id} log interval {msg.log_interval}")
        elif msg.msg_type == ptp.DELAY_RESP:
            found["responses"] += 1
            request = far.requests.get(msg.sequence_id)
            if request is None or request["arrival_fs"] > t:
                env.fail(f"{what}: Delay_Resp seq {msg.sequence_id} for no Delay_Req")
                continue
            if (msg.requesting_identity, msg.requesting_port) != (far.clock_identity, 1) or \
                    msg.log_interval != log_sync:
                env.fail(f"{what}: Delay_Resp seq {msg.sequence_id} names "
                         f"{msg.requesting_identity:#x}/{msg.requesting_port}, log interval "
                         f"{msg.log_interval}")
            t4_subns = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC - msg.correction \
                + request["correction"]
            error_ps = (t4_subns * FS_PER_NS // FRAC - clock.tod_at(request["arrival_fs"])) / 1000
            found["t4_worst_ps"] = max(found["t4_worst_ps"], abs(error_ps))
            if abs(error_ps) > 1000:
                env.fail(f"{what}: Delay_Resp seq {msg.sequence_id} t4 {error_ps:.0f} ps off the "
                         f"Delay_Req arrival")
        elif msg.msg_type == ptp.ANNOUNCE:
            found["announces"] += 1
            wrong = {k: (msg.announce[k], v) for k, v in (dataset or {}).items()
                     if msg.announce[k] != v}
            if wrong or msg.flags != MASTER_FLAGS or msg.log_interval != log_announce or \
                    msg.timestamp != (0, 0):
                env.fail(f"{what}: Announce seq {msg.sequence_id} (got, expected) {wrong}, flags "
                         f"{msg.flags:#06x}, log interval {msg.log_interval}, originTimestamp "
                         f"{msg.timestamp}")
    found["syncs"] = len(syncs)
    if not syncs or not found["announces"]:
        env.fail(f"{what}: {len(syncs)} Sync and {found['announces']} Announce in the window, "
                 "so nothing was served")
    seqs = [m.sequence_id for _, m in syncs]
    for a, b in zip(seqs, seqs[1:]):
        if b != (a + 1) & 0xFFFF:
            env.fail(f"{what}: Sync sequenceId {a} followed by {b}")
            break
    if steady:
        cycles = [clock.cycle_of(t - LANE_FS) for t, _ in syncs]
        for a, b in zip(cycles, cycles[1:]):
            if b - a != params["SYNC_INTERVAL_RESET"]:
                env.fail(f"{what}: Syncs {b - a} cycles apart")
                break
    for t, msg in syncs[:-1]:
        if (msg.sequence_id, t) not in followed:
            env.fail(f"{what}: Sync seq {msg.sequence_id} without a Follow_Up")
            break
    for when, error in far.errors[:5]:
        env.fail(f"{what}: link from the block: {error}")
    far.errors.clear()
    return found


def open_pcap(far, name):
    path = BUILD / f"{name}.pcap"
    BUILD.mkdir(parents=True, exist_ok=True)
    far.pcap = eth.PcapWriter(path)
    # the decode compares the file with the frames kept from here on
    far.frames_in.clear()
    return path


def close_and_decode(env, far, path):
    far.pcap.close()
    far.pcap = None
    return check_pcap(env, far, path, far.transport)


async def state_of(env):
    status = await env.status()
    return dict(stage=status["STAGE"], recovery=status["RECOVERY_PORT"],
                recovery_valid=status["RECOVERY_VALID"],
                ports=[await env.port_state(p) for p in range(2)])


def service_windows(env, far, port, starts, what):
    """check_service from each start to the next, for the windows in which the port sent
    Sync. A window without Sync must hold no message of a master at all."""
    found = []
    for since, until in zip(starts, starts[1:] + [None]):
        inside = [msg for t, msg in far.messages
                  if t >= since and (until is None or t < until)
                  and msg.msg_type in (ptp.SYNC, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE)]
        if any(msg.msg_type == ptp.SYNC for msg in inside):
            found.append(check_service(env, far, port, None, what, since_fs=since,
                                       until_fs=until, steady=False))
        elif inside:
            env.fail(f"{what}: {len(inside)} messages of a master without a Sync after "
                     f"{since} fs")
    return found


# leaving MASTER

# A Follow_Up cannot start on the line before the six idle cycles after its Sync and the
# cycle in which MAC TX sees it. We allow the builder's two cycles and one for the request.
FOLLOW_UP_DUE_CYCLES = 6 + 1 + 3
# event log sources of the two-port build, so a record is written at most this many
# cycles after its event
EVENT_SOURCES = 52


def line_cycles(far, clock):
    """First line cycle, SFD cycle and last FCS cycle of every frame from the block, by SFD time."""
    spans = {}
    for span in far.frame_spans:
        sfd = clock.cycle_of(span["sfd_fs"] - LANE_FS)
        spans[span["sfd_fs"]] = (clock.cycle_of(span["start_fs"]), sfd, sfd + span["length"] // 2)
    return spans


def leave_from_record(env, records, port, parent_id, what):
    """Cycles (first, last) between which `port` left MASTER for a new parent, from the
    master change record (0xB0). The record is written at most EVENT_SOURCES cycles after
    the change, and its time of day is turned into a cycle by the anchor, since the time
    of day is never stepped in these runs."""
    hits = [r for r in records if r["code"] == 0xB0 and r["port"] == port
            and r["data"] == parent_id & 0xFFFFFFFF]
    if not hits:
        env.fail(f"{what}: no master change (0xB0) on port {port} for {parent_id:#x}: "
                 f"{[(hex(r['code']), r['port']) for r in records]}")
        return None
    cycle0, tod0 = env.clock.anchor
    last = cycle0 + (hits[0]["time_ns"] - tod0) // 16
    return last - EVENT_SOURCES - 1, last


def check_leaving_master(env, far, port, leave, what):
    """The Follow_Up rule where `port` left MASTER between the cycles leave = (first, last).

    The last Sync that started before the port left must have its Follow_Up on the line
    before it left. Only when the port may have left before that Follow_Up was due may
    the Follow_Up be missing, and then it must never be sent.
    """
    spans = line_cycles(far, env.clock)
    first, last = leave
    syncs = [(t, msg) for t, msg in far.messages if msg.msg_type == ptp.SYNC
             and spans[t][0] <= last]
    if not syncs:
        env.fail(f"{what}: no Sync from port {port} before it left MASTER")
        return None
    sync_fs, sync = syncs[-1]
    start, sfd, end = spans[sync_fs]
    due = end + FOLLOW_UP_DUE_CYCLES
    follow_ups = [t for t, msg in far.messages if msg.msg_type == ptp.FOLLOW_UP
                  and msg.sequence_id == sync.sequence_id and t > sync_fs]
    found = dict(sync_seq=sync.sequence_id, sync_fs=sync_fs, sync_cycles=(start, sfd, end),
                 due_cycle=due, leave_cycles=leave, follow_ups=len(follow_ups))
    if follow_ups:
        follow_start = spans[follow_ups[0]][0]
        found["follow_up_start_cycle"] = follow_start
        if follow_start > last:
            env.fail(f"{what}: Follow_Up of Sync seq {sync.sequence_id} started at cycle "
                     f"{follow_start}, after port {port} left MASTER (by cycle {last})")
        if len(follow_ups) > 1:
            env.fail(f"{what}: {len(follow_ups)} Follow_Up for Sync seq {sync.sequence_id}")
    elif first > due:
        env.fail(f"{what}: Sync seq {sync.sequence_id} without a Follow_Up, although port "
                 f"{port} was MASTER up to cycle {first}, past the Follow_Up due at {due}")
    return found


# scenarios on one lock

async def run_scenarios(env, scenarios, ready=None):
    """Run (name, scenario) pairs in order on one simulation.

    Every failure a scenario records is prefixed with its name. Before every scenario
    but the first, `ready()` must confirm the state the scenarios start from. A scenario
    that raises, or a state not confirmed, leaves the block in no known state, so the
    scenarios after it are not run and fail.
    """
    log = env.dut._log
    outcome = {}
    stopped = None
    for index, (name, scenario) in enumerate(scenarios):
        if stopped:
            env.failures.append(f"{name}: not run, because {stopped}")
            outcome[name] = "NOT RUN"
            continue
        first = len(env.failures)
        log.info(f"scenario {name} starts at cycle {env.cycles()}")
        try:
            if index and ready is not None:
                await ready()
            if len(env.failures) == first:
                await scenario()
            else:
                stopped = f"the block was not ready for {name}"
        except Exception as exc:  # the scenarios after it must still be reported
            log.exception(f"scenario {name} stopped")
            env.fail(f"{type(exc).__name__}: {exc}")
            stopped = f"{name} stopped"
        own = env.failures[first:]
        env.failures[first:] = [f"{name}: {text}" for text in own]
        outcome[name] = "FAIL" if own else "PASS"
        log.info(f"scenario {name} {outcome[name]} at cycle {env.cycles()}")
    for name, state in outcome.items():
        log.info(f"{state:8s} {name}")
    assert not env.failures, "; ".join(env.failures[:10])


async def locked_and_serving(env, limit=16):
    """Recovery on port 0 LOCKED and port 1 MASTER, waited for up to `limit` Sync intervals."""
    ready, trace = await wait_for(
        env, lambda s: recovering_on(0)(s) and s["ports"][1] == PS_MASTER, limit, step=1)
    if ready is None:
        env.fail(f"not LOCKED on port 0 with port 1 MASTER within {limit} intervals: {trace[-4:]}")


async def reach_cycle(env, cycle):
    """Return at the clk_ref edge that starts cycle `cycle`."""
    if cycle - env.cycles() > 64:
        await env.wait_cycles(cycle - env.cycles() - 32)
    while env.cycles() < cycle:
        await RisingEdge(env.dut.clk_ref)
    if env.cycles() != cycle:
        raise AssertionError(f"cycle {cycle} already past (now {env.cycles()})")


# failover between two masters

DDMTD_LSB_PS = 16_000 / 256


def mean(values):
    return sum(values) / len(values) if values else None


async def wait_for(env, done, limit, step=2):
    """Poll every `step` Sync intervals, reading the time of day, until done(state) holds."""
    start = env.cycles()
    trace = []
    while env.cycles() - start < limit * SYNC_CYCLES:
        await env.wait_cycles(step * SYNC_CYCLES)
        await env.read_tod()
        state = await state_of(env)
        trace.append((STAGES.get(state["stage"]), state["recovery"], state["ports"]))
        if done(state):
            return env.cycles() - start, trace
    return None, trace


def recovering_on(port):
    return lambda s: s["recovery_valid"] and s["recovery"] == port and \
        s["stage"] == STAGE_LOCKED and s["ports"][port] == PS_SLAVE


async def parent_of(env, port):
    return await env.regs.read("PARENT_ID_LO", port) | (await env.regs.read("PARENT_ID_HI", port) << 32)


async def check_pps_after(env, results, what):
    """Mean PPS error over the next 8 Sync intervals, against the master recovered from."""
    since = now_fs()
    await env.wait_cycles(8 * SYNC_CYCLES)
    errors = env.pps_errors_ps(since)
    results["pps_mean_after_ps"] = mean(errors)
    if not errors or abs(mean(errors)) > 150:
        env.fail(f"PPS mean error {mean(errors)} ps against B after the {what}")


def failover_env(dut, seed):
    """Master A on port 0 and master B on port 1, B losing to A on priority2 and beating
    the block's own default dataset."""
    env = make_env(dut, seed)
    first, second = env.far
    second.clock_identity = 0x001122FFFE990001
    second.announce_fields = dict(priority2=129)
    return env, first, second


async def serve_before_failover(env, results):
    """Port 1 is MASTER and serves B while port 0 recovers from A.

    Returns the state of port 1, the first time of day read and the time of the anchor.
    """
    first, second = env.far
    await env.wait_cycles(4 * SYNC_CYCLES)
    state = await env.port_state(1)
    if state != PS_MASTER:
        env.fail(f"port 1 in state {state} while port 0 recovers, expected MASTER")
    first_read = await anchor(env)
    anchored = now_fs()
    requests = len(second.delay_reqs)
    since = await take_service(env, second)
    results["service_port1_before"] = check_service(env, second, 1, parent_dataset(first),
                                                    "port 1 before failover", since_fs=since)
    if len(second.delay_reqs) > requests:
        env.fail(f"port 1 sent {len(second.delay_reqs) - requests} Delay_Req to B while MASTER")
    return state, first_read, anchored


async def failover(env, first_read, lose, polls, landed=None):
    """Lose A with `lose()` and wait for the lock on port 1, polled every two Sync intervals
    at most `polls` times. The clk_ref phase and the PPS of the 16 intervals before and after
    must not move by more than one DDMTD LSB.

    `landed()` runs once port 1 is locked, before the window after. Returns the figures.
    """
    first, second = env.far
    edges = env.clock.edges
    start = len(edges)
    window_first = env.clock.base() + start
    since = now_fs()
    await env.wait_cycles(16 * SYNC_CYCLES)
    before = env.edge_errors_ps(start, len(edges))
    pps_before = env.pps_errors_ps(since)
    await lose()
    stages = []
    for _ in range(polls):
        await env.wait_cycles(2 * SYNC_CYCLES)
        status = await env.status()
        await env.read_tod()
        stages.append(status["STAGE"])
        if status["RECOVERY_PORT"] == 1 and status["STAGE"] == STAGE_LOCKED and \
                await env.port_state(1) == PS_SLAVE:
            break
    else:
        raise AssertionError(f"no failover to port 1: stages {[STAGES.get(s) for s in stages]}")
    if landed:
        await landed()

    # phase and PPS after, then every edge from the start of the window before
    start = len(edges)
    since = now_fs()
    await env.wait_cycles(16 * SYNC_CYCLES)
    after = env.edge_errors_ps(start, len(edges))
    # a whole-cycle step of the time of day hides in the clock phase, not in the PPS
    pps_after = env.pps_errors_ps(since)
    if not pps_before or not pps_after:
        raise AssertionError(f"no PPS edge to compare: {len(pps_before)} before, {len(pps_after)} after")
    step = mean(after) - mean(before)
    pps_step = mean(pps_after) - mean(pps_before)
    await env.read_tod()
    figures = error_changes(env, window_first, env.clock.base() + len(edges), first_read)
    check_error_changes(env, figures, "failover")
    env.dut._log.info(f"clk_ref phase {mean(before):.1f} ps before, {mean(after):.1f} ps after "
                      f"failover; largest change {figures['edge_worst_ps']:.3f} ps per edge, "
                      f"{figures['pps_worst_ps']:.1f} ps per PPS edge over {figures['edges']} edges")
    if abs(step) > DDMTD_LSB_PS:
        env.fail(f"failover moved the clk_ref phase by {step:.1f} ps, over one DDMTD LSB")
    if abs(pps_step) > DDMTD_LSB_PS:
        env.fail(f"failover moved the PPS by {pps_step:.1f} ps, over one DDMTD LSB")
    parent = await parent_of(env, 1)
    if parent != second.clock_identity:
        env.fail(f"port 1 parent {parent:#x} after failover, expected B {second.clock_identity:#x}")
    return dict(before_ps=mean(before), after_ps=mean(after), step_ps=step, pps_step_ps=pps_step,
                pps_edges=[len(pps_before), len(pps_after)],
                failover_stages=[STAGES.get(s) for s in stages],
                failover_cycles=len(stages) * 2 * SYNC_CYCLES, failover_edges=figures)


async def serve_after_failover(env, results):
    """Port 0 serves A's link with B's dataset once it has no master there, and port 1
    recovers from B."""
    first, second = env.far
    served, trace = await wait_for(env, lambda s: s["ports"][0] == PS_MASTER and s["recovery"] == 1,
                                   40)
    results["port0_master_cycles"] = served
    if served is None:
        env.fail(f"port 0 not MASTER within 40 intervals after failover: {trace[-4:]}")
    else:
        requests = len(second.delay_reqs)
        since = await take_service(env, first)
        results["service_port0_after"] = check_service(env, first, 0, parent_dataset(second),
                                                       "port 0 after failover", since_fs=since)
        if count(second, ptp.SYNC, since):
            env.fail("port 1 still sends Sync while it recovers from B")
        if len(second.delay_reqs) <= requests:
            env.fail("port 1 sends no Delay_Req to B after the failover")


async def return_to_first(env, results, first_read, come_back, landed=None):
    """A comes back with `come_back()`, which returns the limit in Sync intervals. The
    recovery must return to port 0 within it and port 1 serve A's dataset again.

    `landed(back)` runs once the recovery is back or the limit has passed. Returns the
    error figures from A's return on.
    """
    first, second = env.far
    return_first = env.clock.base() + len(env.clock.edges)
    limit = await come_back()
    back, trace = await wait_for(env, recovering_on(0), limit)
    if landed:
        await landed(back)
    results.update(return_cycles=back, return_limit_intervals=limit)
    if back is None:
        env.fail(f"no lock on port 0 within {limit} intervals after A returned: {trace[-6:]}")
    else:
        results["return_intervals"] = back / SYNC_CYCLES
        master, trace = await wait_for(env, lambda s: s["ports"][1] == PS_MASTER, 16, step=1)
        if master is None:
            env.fail(f"port 1 not MASTER again after A returned: {trace[-4:]}")
        else:
            since = await take_service(env, second)
            results["service_port1_return"] = check_service(
                env, second, 1, parent_dataset(first), "port 1 after A returned", since_fs=since)
    await env.read_tod()
    figures = error_changes(env, return_first, env.clock.base() + len(env.clock.edges), first_read)
    check_error_changes(env, figures, "return to port 0")
    return figures

"""The boundary clock checkers against made-up traffic: quiet on good data, loud on each fault."""

import random
import sys
from pathlib import Path
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "top"))
sys.path.insert(0, str(HERE.parent / "top_bc"))

from sqmodel import ptp  # noqa: E402
from sqmodel.link import LinkConfig, CYCLE_FS, LANE_FS, FS_PER_NS  # noqa: E402
from sqmodel.timefmt import NS_PER_SEC, Timestamp  # noqa: E402

EPOCH_FS = (1_800_000_000 * NS_PER_SEC + 64_000 * 1000) * FS_PER_NS
PARAMETERS = dict(PPS_PERIOD_NS=64000, DMTD_LOG2N=8, SYNC_INTERVAL_RESET=4096,
                  LOG_SYNC_INTERVAL_RESET=-14, LOG_ANNOUNCE_INTERVAL_RESET=-12)


def _env(cycles=20000, phase_step_fs=0, wander_fs=0, tod_step_ns=0, step_at=9000):
    """A block on the master's time with an ideal clock, plus one fault of each kind on request."""
    import env as top_env
    clock = top_env.BlockClock(64000)
    t = 0
    edges = []
    for n in range(cycles):
        edges.append(t + (phase_step_fs if n >= step_at else 0))
        # a slow wander ends at wander_fs after 4,000 cycles
        if step_at <= n < step_at + 4000:
            t += wander_fs // 4000
        t += CYCLE_FS
    clock.edges.extend(edges)
    tod0 = (EPOCH_FS + edges[0]) // FS_PER_NS
    clock.anchor_tod(0, tod0)
    failures = []
    env = SimpleNamespace(clock=clock, parameters=PARAMETERS, master_epoch_fs=EPOCH_FS,
                          links=[LinkConfig(noise_sigma_fs=20_000)], failures=failures,
                          fail=failures.append, tod_reads=[], pps_times=[])
    for n in range(0, cycles, 1000):
        ns = tod0 + 16 * n + (tod_step_ns if n >= step_at else 0)
        env.tod_reads.append((n, Timestamp(ns // NS_PER_SEC, ns % NS_PER_SEC), 1))
    for n in range(cycles):
        if (tod0 + 16 * n) % 64000 == 0:
            env.pps_times.append(edges[n])
    return env


def _changes(**fault):
    import bcenv
    env = _env(**fault)
    figures = bcenv.error_changes(env, 0, len(env.clock.edges), 0)
    bcenv.check_error_changes(env, figures, "made up")
    return env.failures


def test_time_error_quiet_on_good_data():
    assert _changes() == []
    assert _changes(wander_fs=100_000) == []


def test_time_error_catches_steps():
    assert any("clk_ref edge" in f for f in _changes(phase_step_fs=150_000))
    assert any("off the edge count" in f for f in _changes(tod_step_ns=16))
    # a step of the time of day slewed back by the clock still leaves the snapshots off the count
    assert any("off the edge count" in f for f in _changes(tod_step_ns=-16, wander_fs=16_000_000))
    assert any("PPS edge" in f for f in _changes(wander_fs=1_000_000))


def _service(t1_shift_ns=0, steps_removed=1, skip_seq=False, t4_shift_ps=0):
    import env as top_env
    import bcenv
    from neighbour import Neighbour
    clock = top_env.BlockClock(64000)
    for n in range(30000):
        clock.edges.append(5_000_000 + n * CYCLE_FS)
    tod0 = 1000 * 64000
    clock.anchor_tod(0, tod0)
    failures = []
    env = SimpleNamespace(clock=clock, parameters=PARAMETERS, failures=failures,
                          fail=failures.append)
    far = Neighbour(1, LinkConfig(), random.Random(1), 0)
    master = Neighbour(0, LinkConfig(), random.Random(2), 0)
    dataset = bcenv.parent_dataset(master)
    block = bcenv.BLOCK_CLOCK_ID
    for i in range(5):
        n = 100 + 4096 * i
        seq = i + 1 if skip_seq and i >= 3 else i
        sfd_fs = clock.edges[n] + LANE_FS
        far.on_message(ptp.Message(ptp.SYNC, seq, block, port_number=2, flags=ptp.FLAG_TWO_STEP,
                                   log_interval=-14), sfd_fs, b"")
        t1 = tod0 + 16 * n + 8 + (t1_shift_ns if i == 2 else 0)
        far.on_message(ptp.Message(ptp.FOLLOW_UP, seq, block, port_number=2, log_interval=-14,
                                   timestamp=divmod(t1, NS_PER_SEC)), sfd_fs + 1000 * FS_PER_NS, b"")
        arrival = clock.edges[n + 300] + 1_234_567
        far.requests[i] = dict(t3=None, arrival_fs=arrival, correction=-3000)
        t4_subns = (clock.tod_at(arrival) + t4_shift_ps * 1000) * 65536 // FS_PER_NS
        whole, frac = divmod(t4_subns, 65536)
        far.on_message(ptp.Message(ptp.DELAY_RESP, i, block, port_number=2, log_interval=-14,
                                   timestamp=divmod(whole, NS_PER_SEC), correction=-3000 - frac,
                                   requesting_identity=far.clock_identity, requesting_port=1),
                       arrival + 5000 * FS_PER_NS, b"")
    body = dict(dataset, steps_removed=steps_removed)
    far.on_message(ptp.parse(ptp.Message(ptp.ANNOUNCE, 0, block, port_number=2, log_interval=-12,
                                         flags=bcenv.MASTER_FLAGS, announce=body).pack()),
                   clock.edges[20000], b"")
    bcenv.check_service(env, far, 1, dataset, "made up")
    return failures


def test_service_quiet_on_good_traffic():
    assert _service() == []


def test_service_catches_faults():
    assert any("t1" in f for f in _service(t1_shift_ns=16))
    assert any("Announce" in f for f in _service(steps_removed=0))
    assert any("sequenceId" in f for f in _service(skip_seq=True))
    assert any("t4" in f for f in _service(t4_shift_ps=1200))

"""Transparent clock: forwarding between a model master and a model slave, on one lock per run."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

from tcenv import (FRAC, PS_LISTENING, PS_SLAVE, STAGE_LOCKED, STAGES,  # noqa: E402
                   SYNC_CYCLES, TcBench, drain_events, fault_records, now_fs)
from bcenv import anchor, failover, run_scenarios  # noqa: E402
from test_top import write_results  # noqa: E402

WINDOW_INTERVALS = 64
# Announce receipt timeout, qualification on the new port and the re-lock budget
FAILOVER_INTERVALS = 64


@cocotb.test(timeout_time=250, timeout_unit="ms")
async def test_tc_l2_group(dut):
    """Layer 2 with the master on port 0, then the master moved to port 1, on one lock."""
    bench = TcBench(dut, seed=71, transport="l2", master_port=0)
    await bench.start()
    lock = await bench.lock()
    await run_scenarios(bench.env, [
        ("test_tc_lock_l2", lambda: tracking(bench, "l2", "Layer 2", extra=dict(lock=lock))),
        ("test_tc_master_moved", lambda: master_moved(bench)),
    ])


@cocotb.test(timeout_time=250, timeout_unit="ms")
async def test_tc_udp_group(dut):
    """UDP/IPv4 with the master on port 0, then every end moved to UDP/IPv6, on one lock.

    The block's own priority1 is 64, better than the master's 128, which in transparent
    mode must not keep it from locking to the master.
    """
    bench = TcBench(dut, seed=72, transport="udp", master_port=0)
    await bench.start(own_priority1=64)
    lock = await bench.lock()
    await run_scenarios(bench.env, [
        ("test_tc_lock_udp4", lambda: tracking(bench, "udp4", "UDP/IPv4", extra=dict(lock=lock))),
        ("test_tc_lock_udp6", lambda: transport_changed(bench)),
    ])


async def tracking(bench, key, what, intervals=WINDOW_INTERVALS, extra=None):
    """One window of Sync intervals while LOCKED: forwarding, residence, the model slave,
    the block's own PPS and DELAY, counters, event log and tshark. The figures, with
    `extra`, go to results.json under tc_<key>."""
    env = bench.env
    await drain_events(env)
    first = await bench.read_counters()
    window = await bench.run(intervals)
    figures = bench.check_window(window, what)
    figures["host"] = bench.check_host(window, what)
    _, figures["counter_changes"] = await bench.check_counters(first, what)
    records = await drain_events(env)
    figures["events"] = [hex(r["code"]) for r in records]
    if fault_records(records):
        codes = [hex(r["code"]) for r in fault_records(records)]
        env.fail(f"{what}: fault events while LOCKED: {codes}")
    port = bench.master_port
    link = env.links[port]
    delay = await env.regs.read64("DELAY_LO", "DELAY_HI", port)
    true_delay = link.tx_peer + link.fiber_ms_subns + link.rx_local
    figures.update(delay_ps=delay * 1000 / FRAC, true_delay_ps=true_delay * 1000 / FRAC)
    if abs(delay - true_delay) > 200 * FRAC // 1000:
        env.fail(f"{what}: DELAY of port {port} {delay / FRAC:.4f} ns, link has "
                 f"{true_delay / FRAC:.4f} ns")
    figures["packets"] = bench.decode(f"tc_{key}", what, since_fs=window[0])
    figures["cycles_per_second"] = env.cycles_per_second()
    figures.update(extra or {})
    write_results(f"tc_{key}", figures)


async def wait_locked(bench, limit, what):
    """Poll once per Sync interval until LOCKED with the master's port in SLAVE.
    Returns the intervals waited and the trace."""
    env = bench.env
    trace = []
    for waited in range(1, limit + 1):
        await env.wait_cycles(SYNC_CYCLES)
        status = await bench.poll()
        states = [await env.port_state(p) for p in range(2)]
        trace.append((STAGES.get(status["STAGE"]), status["RECOVERY_PORT"], states))
        if status["STAGE"] == STAGE_LOCKED and status["RECOVERY_PORT"] == bench.master_port \
                and states[bench.master_port] == PS_SLAVE:
            return waited, trace
    env.fail(f"{what}: not LOCKED on port {bench.master_port} within {limit} Sync intervals: "
             f"{trace[-4:]}")
    return None, trace


async def master_moved(bench):
    """The master leaves port 0 for port 1 and the slave goes the other way. The block
    must fail over to port 1 as a boundary clock does, with the time error checks of the
    boundary clock failover from 16 intervals before the move to 16 after the lock, and
    forward in both directions throughout."""
    env = bench.env
    first_read = await anchor(env)
    moved = {}

    async def move():
        moved["fs"] = now_fs()
        bench.move_master()
    figures = await failover(env, first_read, move, FAILOVER_INTERVALS // 2)
    waited, trace = await wait_locked(bench, 1, "master moved")
    figures.update(locked_again=waited is not None, states_after=trace[-1][2])
    if trace[-1][2][1 - bench.master_port] != PS_LISTENING:
        env.fail(f"master moved: port {1 - bench.master_port} in state "
                 f"{trace[-1][2][1 - bench.master_port]}, LISTENING expected")
    env.dut._log.info(f"master moved to port {bench.master_port}: LOCKED on it after about "
                      f"{figures['failover_cycles'] // SYNC_CYCLES} Sync intervals, phase step "
                      f"{figures['step_ps']:.1f} ps, PPS step {figures['pps_step_ps']:.1f} ps")
    # frames forwarded while the block failed over, bytes only
    bench.match_forwarded(now_fs(), "master moved, failover")
    during = [r for d in bench.directions for r in d.matched if r["out_fs"] >= moved["fs"]]
    figures["forwarded_during_failover"] = [sum(r["direction"] == d for r in during)
                                            for d in range(2)]
    for port in range(2):
        if not any(r["direction"] == port for r in during):
            env.fail(f"master moved: nothing forwarded from port {port} during the failover")
    await env.wait_cycles(4 * SYNC_CYCLES)
    await tracking(bench, "moved", "master on port 1", intervals=32, extra=figures)


async def transport_changed(bench):
    """Master, slave and both ports of the block move to UDP/IPv6 at one commit."""
    env = bench.env
    changed_fs = now_fs()
    await bench.set_transport("udp6")
    waited, trace = await wait_locked(bench, 40, "UDP/IPv6")
    figures = dict(relock_intervals=waited, trace=trace[-4:])
    if waited is None:
        write_results("tc_udp6", figures)
        return
    await env.wait_cycles(4 * SYNC_CYCLES)
    bench.match_forwarded(now_fs(), "UDP/IPv6 change")
    after = [r for d in bench.directions for r in d.matched if r["out_fs"] >= changed_fs]
    if not any(r["transport"] == 2 for r in after):
        env.fail("UDP/IPv6: no UDP/IPv6 frame forwarded after the change")
    await tracking(bench, "udp6", "UDP/IPv6", extra=figures)

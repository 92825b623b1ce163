"""Recovery of the ordinary clock slave: phase jumps, holdover with a trim, a second master."""

import math
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import PS_SLAVE, STAGES, STAGE_HOLDOVER, STAGE_LOCKED, now_fs  # noqa: E402
from sqmodel.link import BIT_FS, FS_PER_NS  # noqa: E402
from sqmodel.timefmt import FRAC  # noqa: E402
from switched import OtherMaster, SwitchedMasters  # noqa: E402
from test_top import (SYNC_CYCLES, cold_lock, drain_events, fault_records,  # noqa: E402
                      master_time_ns, near_second, slave_setup, write_results)

LOCK_LOST = 0x79
CAUSE_PHASE_JUMP = 1 << 3
WATCH_BEATS = 8
# most cycles from a trim commit in HOLDOVER to the engagement of the main loop
TRIM_CYCLES_MAX = 80_000
POLL = 256
RELOCK_INTERVALS = 48


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


async def locked_slave(dut, seed, prepare=None):
    """Cold lock on the lock link, then four more Sync intervals with the events drained."""
    env, link, bound, divider = await slave_setup(dut, seed, near_second(30), prepare=prepare)
    results = dict(first_lock=await cold_lock(env, bound, divider, name=f"recovery_{seed}"))
    await env.wait_cycles(4 * SYNC_CYCLES)
    results["acquisition_events"] = [hex(r["code"]) for r in await drain_events(env)]
    return env, link, bound, divider, results


async def relock(env, what, limit_intervals=RELOCK_INTERVALS):
    """Cycles to LOCKED and SLAVE, polled every 1,024 cycles, or None after the limit."""
    start = env.cycles()
    while env.cycles() - start < limit_intervals * SYNC_CYCLES:
        await env.wait_cycles(1024)
        stage = (await env.status())["STAGE"]
        if stage == STAGE_LOCKED and await env.port_state(0) == PS_SLAVE:
            return env.cycles() - start
    env.fail(f"{what}: not LOCKED and SLAVE within {limit_intervals} Sync intervals")
    return None


def finish(env, name, results):
    results.update(simulated_cycles=env.cycles() - env.sim_start,
                   cycles_per_second=env.cycles_per_second())
    write_results(name, results)
    assert not env.failures, "; ".join(env.failures[:10])


# Phase jump at the reset threshold

def grow_path(env, master, grow_subns):
    """Lengthen the fiber so that the master-to-slave path grows by exactly grow_subns,
    and move the recovered clock with it."""
    link = env.link
    before = link.fiber_ms_subns
    step = round(grow_subns * (1 << 30) / ((1 << 30) + link.asymmetry))
    link.fiber_sm_subns += step
    for _ in range(4):
        error = link.fiber_ms_subns - before - grow_subns
        if not error:
            break
        link.fiber_sm_subns -= error
    if link.fiber_ms_subns - before != grow_subns:
        raise AssertionError("no fiber length gives the wanted path growth")
    phase = master.to_block_fs() + master.serdes.divider * BIT_FS
    master.rx_phase_fs = phase
    env.dut.u_loop.u_plant.rx_phase_fs[0].value = phase
    return phase


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_oc_phase_jump_reset_threshold(dut):
    env, link, bound, divider, results = await locked_slave(dut, 81)
    master = env.far[0]
    regs = env.regs
    threshold = await regs.read("PHASE_JUMP_THR")
    results["phase_jump_thr"] = threshold
    if threshold != regs.map.register_reset("PHASE_JUMP_THR"):
        env.fail(f"PHASE_JUMP_THR reads {threshold:#x}, not its reset value")

    # a 10 ns jump looks like -6 ns to the main loop, which only sees it modulo 16 ns
    jump_subns = 10 * FRAC
    seen_ns = ((jump_subns + 8 * FRAC) % (16 * FRAC) - 8 * FRAC) / FRAC
    results["jump_seen_ns"] = seen_ns

    # jump half a Sync interval after a Sync, when the line is idle
    sent = master.sync_seq
    while master.sync_seq == sent:
        await env.wait_cycles(POLL)
    await env.wait_cycles(SYNC_CYCLES // 2)
    if (await env.status())["STAGE"] != STAGE_LOCKED:
        env.fail("not LOCKED before the phase jump")
    old_phase = master.rx_phase_fs
    jump_fs = now_fs()
    new_phase = grow_path(env, master, jump_subns)
    results["rx_phase_step_ps"] = (new_phase - old_phase) / 1000

    # watch the stage for 8 beats of N + 1 cycles
    beat_cycles = (1 << env.parameters["DMTD_LOG2N"]) + 1
    left_at = None
    trace = []
    for poll in range(WATCH_BEATS):
        await env.wait_cycles(beat_cycles)
        status = await env.status()
        error_ps = signed32(await regs.read("MAIN_ERR")) * 1000 // FRAC
        trace.append((STAGES.get(status["STAGE"], status["STAGE"]), error_ps))
        if status["STAGE"] != STAGE_LOCKED and left_at is None:
            left_at = poll + 1
    results.update(left_locked_beats=left_at, stage_and_main_err_ps=trace)
    records = await drain_events(env)
    results["events"] = [(hex(r["code"]), hex(r["data"])) for r in records]
    jump_ns = master_time_ns(env, jump_fs)
    losses = [r for r in records if r["code"] == LOCK_LOST]
    if left_at is None:
        env.fail(f"still LOCKED {WATCH_BEATS} beats after a 10 ns phase jump (seen as "
                 f"{seen_ns:.2f} ns) with PHASE_JUMP_THR at its reset value {threshold:#x}: (stage, MAIN_ERR ps) "
                 f"{trace}")
    if not losses or not losses[0]["data"] & CAUSE_PHASE_JUMP:
        env.fail(f"the first lock-lost record (0x79) after the phase jump does not carry cause "
                 f"bit 3, log holds {results['events']}")
    if losses:
        loss = losses[0]
        results["loss_latency_ns"] = loss["time_ns"] - jump_ns
        if (loss["data"] >> 8) & 0x7 != STAGE_LOCKED:
            env.fail(f"lock-lost record {loss['data']:#x} does not name LOCKED as the stage left")
        if not -16 <= loss["time_ns"] - jump_ns <= WATCH_BEATS * beat_cycles * 16:
            env.fail(f"lock-lost record {loss['time_ns'] - jump_ns} ns after the jump, more than "
                     f"{WATCH_BEATS} beats")

    # the loops engage again on the moved reference
    if left_at is not None:
        results["relock_cycles"] = await relock(env, "after the phase jump")
    finish(env, "oc_phase_jump_reset_threshold", results)


# Holdover with a rate trim

async def engaged_checks(env, checks):
    """ON_GRID and a time of day snapshot on the grid, while MAIN_ENGAGED reads 1.

    `checks` counts the polls made while engaged and keeps the first poll that
    failed each check.
    """
    before = await env.status()
    cycle, tod, _ = await env.read_tod()
    after = await env.status()
    if not (before["MAIN_ENGAGED"] and after["MAIN_ENGAGED"]):
        return before
    checks["polls"] += 1
    if not before["ON_GRID"] or not after["ON_GRID"]:
        checks["off_grid"] += 1
        checks.setdefault("first_off_grid", (cycle, str(tod), tod.frac))
    if tod.frac or tod.ns % 16:
        checks["off_grid_tod"] += 1
        checks.setdefault("first_off_grid_tod", (cycle, str(tod), tod.frac))
    return after


def report_checks(env, what, checks):
    if not checks["polls"]:
        env.fail(f"{what}: no poll saw the main loop engaged")
    if checks["off_grid"]:
        env.fail(f"{what}: STATUS.ON_GRID read 0 at {checks['off_grid']} of {checks['polls']} "
                 f"polls with the main loop engaged, first at {checks['first_off_grid']}")
    if checks["off_grid_tod"]:
        env.fail(f"{what}: {checks['off_grid_tod']} of {checks['polls']} time of day snapshots "
                 f"were off the 16 ns grid with the main loop engaged, first (cycle, time, "
                 f"fraction) {checks['first_off_grid_tod']}")


async def holdover_with_trim(env, master, divider, trim, limit_intervals):
    """Drop the link, trim the rate in HOLDOVER, bring the link back and follow the
    engagement of the main loop to LOCKED."""
    regs = env.regs
    what = f"TRIM {trim}"
    results = dict(trim=trim)
    await drain_events(env)
    env.disconnect(0)
    stage = None
    for _ in range(16):
        await env.wait_cycles(POLL)
        stage = (await env.status())["STAGE"]
        if stage == STAGE_HOLDOVER:
            break
    if stage != STAGE_HOLDOVER:
        env.fail(f"{what}: stage {STAGES.get(stage, stage)} after the link dropped, not HOLDOVER")

    await regs.write("TRIM", trim & 0xFFFFFFFF)
    await env.commit()

    # The trim leaves the block microseconds ahead, which could only be slewed out. The
    # master's time moves forward by more than that, so the block re-acquires with a
    # forward step and a slew of at most 9 ns.
    ahead_ns = trim * TRIM_CYCLES_MAX // 65536
    master.epoch_fs += (ahead_ns + 1000) * FS_PER_NS
    env.master_epoch_fs = master.epoch_fs
    results["master_moved_ns"] = ahead_ns + 1000

    master.next_announce = None
    env.connect(0, divider)
    start = env.cycles()
    engaged_at = None
    checks = dict(polls=0, off_grid=0, off_grid_tod=0)
    trace = []
    while env.cycles() - start < limit_intervals * SYNC_CYCLES:
        await env.wait_cycles(POLL if engaged_at is None else 1024)
        status = await engaged_checks(env, checks)
        if status["MAIN_ENGAGED"] and engaged_at is None:
            engaged_at = env.cycles() - start
        offset = await regs.read64("OFFSET_LO", "OFFSET_HI", 0)
        dacs = await regs.read("SERVO_DAC")
        trace.append((env.cycles() - start, STAGES.get(status["STAGE"], status["STAGE"]),
                      await env.port_state(0), status["MAIN_ENGAGED"], status["ON_GRID"],
                      status["MAIN_LOCK"], round(offset * 1000 / FRAC),
                      signed32(await regs.read("MAIN_ERR")) * 1000 // FRAC, hex(dacs & 0xFFFF)))
        del trace[:-40]
        if status["STAGE"] == STAGE_LOCKED and await env.port_state(0) == PS_SLAVE:
            break
    results.update(engaged_cycles=engaged_at, engaged_checks=checks,
                   relock_cycles=env.cycles() - start, last_polls=trace)
    if engaged_at is None:
        env.fail(f"{what}: MAIN_ENGAGED never rose within {limit_intervals} Sync intervals")
        results["events"] = [(hex(r["code"]), hex(r["data"])) for r in await drain_events(env)]
        return results
    if (await env.status())["STAGE"] != STAGE_LOCKED:
        env.fail(f"{what}: not LOCKED within {limit_intervals} Sync intervals of the re-link")
        results["events"] = [(hex(r["code"]), hex(r["data"])) for r in await drain_events(env)]
        report_checks(env, what, checks)
        return results

    # every PPS edge within the lock bound of the master's time
    lock_thr_ps = await regs.read("TIME_LOCK_THR") * 1000 / FRAC
    start_fs = now_fs()
    for _ in range(8):
        await env.wait_cycles(SYNC_CYCLES)
        await engaged_checks(env, checks)
    errors = env.pps_errors_ps(since_fs=start_fs)
    worst = max(errors, key=abs) if errors else None
    results.update(pps_edges=len(errors), pps_worst_ps=worst,
                   pps_mean_ps=sum(errors) / len(errors) if errors else None)
    if not errors:
        env.fail(f"{what}: no PPS edge in 8 Sync intervals after the re-lock")
    elif abs(worst) > lock_thr_ps:
        env.fail(f"{what}: a PPS edge {worst:.1f} ps off the master, more than TIME_LOCK_THR")
    report_checks(env, what, checks)
    return results


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_oc_holdover_trim_engage_on_grid(dut):
    env, link, bound, divider, results = await locked_slave(dut, 82)
    master = env.far[0]
    for _ in range(16):
        if (await env.status())["FREQ_MEM_VALID"]:
            break
        await env.wait_cycles(SYNC_CYCLES)
    else:
        env.fail("frequency memory not valid 16 Sync intervals after the lock")

    # a forward step leaves at most 9 ns to slew
    slew = await env.regs.read("SLEW_LIMIT")
    lock_count = await env.regs.read("TIME_LOCK_COUNT")
    limit = -(-9 * FRAC // max(1, min(slew, (1 << 19) - 1))) + lock_count + 32
    results["relock_limit_intervals"] = limit
    runs = []
    for trim in (100, 2721, 4999):
        runs.append(await holdover_with_trim(env, master, divider, trim, limit))
    results["runs"] = runs
    finish(env, "oc_holdover_trim_engage_on_grid", results)


# Two masters behind a switch

MASTER_A = 0x001122FFFE334455
MASTER_B = 0x0077EEFFFE8899AA


def switched_masters(env):
    old = env.far[0]
    master = SwitchedMasters(0, env.link, random.Random(83 * 7), env.master_epoch_fs,
                             transport="l2", link_timer=env.parameters["LINK_TIMER_CYCLES"],
                             clock_identity=MASTER_A,
                             sync_interval=env.parameters["SYNC_INTERVAL_RESET"],
                             announce_interval=env.parameters["ANNOUNCE_INTERVAL_RESET"],
                             others=[OtherMaster(MASTER_B, bytes.fromhex("001122334466"),
                                                 priority1=128, sync_offset=20)],
                             follow_up_words=60)
    master.announce_fields = dict(priority1=64)
    master.an.enabled = old.an.enabled
    master.an.restart()
    env.far[0] = master


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_oc_two_masters_one_port(dut):
    env, link, bound, divider = await slave_setup(dut, 83, near_second(30),
                                                  prepare=switched_masters)
    master = env.far[0]
    regs = env.regs
    results = {}
    try:
        results["first_lock"] = await cold_lock(env, bound, divider, name="two_masters")
    except AssertionError as error:
        # what the frame engine counted while the slave could not lock
        lost = await regs.read("CNT_FOLLOWUP_LOST", 0)
        codes = [hex(r["code"]) for r in await drain_events(env)]
        write_results("oc_two_masters_one_port", dict(followup_lost=lost, events=codes,
                                                      interleaved=master.interleaved()))
        raise AssertionError(f"{error}; CNT_FOLLOWUP_LOST {lost}, log {codes}") from None
    await env.wait_cycles(4 * SYNC_CYCLES)
    results["acquisition_events"] = [(hex(r["code"]), hex(r["data"]), r["time_ns"])
                                     for r in await drain_events(env)]
    parent = await regs.read("PARENT_ID_LO", 0) | (await regs.read("PARENT_ID_HI", 0) << 32)
    results["parent"] = hex(parent)
    if parent != MASTER_A:
        env.fail(f"parent {parent:#x}, the better master is {MASTER_A:#x}")

    # clean run with the usual accuracy
    start_fs = now_fs()
    stages = []
    for _ in range(16):
        await env.wait_cycles(SYNC_CYCLES)
        stages.append((await env.status())["STAGE"])
    errors = env.pps_errors_ps(since_fs=start_fs)
    mean = sum(errors) / len(errors)
    rms = math.sqrt(sum(e * e for e in errors) / len(errors))
    delay = await regs.read64("DELAY_LO", "DELAY_HI", 0)
    true_delay = link.tx_peer + link.fiber_ms_subns + link.rx_local
    records = await drain_events(env)
    lost = await regs.read("CNT_FOLLOWUP_LOST", 0)
    gaps = await regs.read("CNT_SEQ_GAP", 0)
    interleaved, follow_ups = master.interleaved()
    results.update(pps_mean_ps=mean, pps_rms_ps=rms, pps_edges=len(errors),
                   delay_ps=delay * 1000 / FRAC, true_delay_ps=true_delay * 1000 / FRAC,
                   run_events=[hex(r["code"]) for r in records], followup_lost=lost,
                   seq_gaps=gaps, interleaved_intervals=interleaved,
                   parent_follow_ups=follow_ups)

    # the stimulus happened as intended
    if follow_ups < 16 or interleaved != follow_ups:
        env.fail(f"only {interleaved} of {follow_ups} Sync intervals went out as A.Sync, B.Sync, "
                 f"A.Follow_Up, B.Follow_Up")
    if any(stage != STAGE_LOCKED for stage in stages):
        env.fail(f"not LOCKED throughout the run: {[STAGES.get(s, s) for s in stages]}")
    if abs(mean) > 150 or rms > 100:
        env.fail(f"PPS error mean {mean:.1f} ps, RMS {rms:.1f} ps, outside +/-150 ps and 100 ps")
    if abs(delay - true_delay) > 200 * FRAC // 1000:
        env.fail(f"DELAY {delay / FRAC:.4f} ns, the link has {true_delay / FRAC:.4f} ns")
    if lost:
        env.fail(f"CNT_FOLLOWUP_LOST reads {lost} with every Follow_Up sent")
    if gaps:
        env.fail(f"CNT_SEQ_GAP reads {gaps}")
    if fault_records(records):
        codes = [hex(r["code"]) for r in fault_records(records)]
        env.fail(f"fault records in the clean run: {codes}")
    finish(env, "oc_two_masters_one_port", results)

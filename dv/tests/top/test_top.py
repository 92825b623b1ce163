"""Top-level tests of the ordinary clock against the model master and slave peer."""

import json
import math
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import (Env, EPOCH_FS, PS_MASTER, PS_SLAVE, PS_UNCALIBRATED, STAGES,  # noqa: E402
                 STAGE_HELPER_ACQUIRE, STAGE_LOCKED, STAGE_HOLDOVER, ROOT, now_fs)
from hoststreams import HostStreams  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.link import LinkConfig, FS_PER_NS, LANE_FS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, Timestamp  # noqa: E402
from sqmodel.tshark import expert_warnings, tshark_decode, ptp_fields  # noqa: E402

BUILD = Path(os.environ.get("SQ_BUILD_DIR", ROOT / "build" / "top_oc"))
if "SQ_BUILD_DIR" in os.environ:
    # a run starts a fresh results file, so no figure outlives the run that measured it
    (BUILD / "results.json").unlink(missing_ok=True)
SYNC_CYCLES = 4096
BLOCK_CLOCK_ID = 0x020000FFFE000001
ASYMMETRY = round(0.004 * (1 << 30))


def lock_link():
    return LinkConfig(tx_local=round(20.5 * FRAC), rx_local=round(31.25 * FRAC),
                      tx_peer=round(12.75 * FRAC), rx_peer=17 * FRAC,
                      fiber_sm_subns=round(487.3 * FRAC), asymmetry=ASYMMETRY,
                      noise_sigma_fs=20_000)


def write_results(name, results):
    """Per-test results, also merged into results.json of the build folder."""
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / f"results_{name}.json").write_text(json.dumps(results, indent=2, sort_keys=True))
    merged_path = BUILD / "results.json"
    merged = json.loads(merged_path.read_text()) if merged_path.exists() else {}
    merged[name] = results
    merged_path.write_text(json.dumps(merged, indent=2, sort_keys=True))


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def check_timestamp(env, msg, what):
    sec, ns = msg.timestamp
    if ns >= NS_PER_SEC:
        env.fail(f"{what} seq {msg.sequence_id}: nanoseconds {ns} not below 10^9")


async def program_port(env, port=0, transport=None, link=None):
    link = link or env.link
    regs = env.regs
    await regs.write("TX_DELAY_LOCAL", link.tx_local, port)
    await regs.write("RX_DELAY_LOCAL", link.rx_local, port)
    await regs.write("TX_DELAY_PEER", link.tx_peer, port)
    await regs.write("RX_DELAY_PEER", link.rx_peer, port)
    await regs.write("ASYMMETRY", link.asymmetry & 0xFFFFFFFF, port)
    if transport is not None:
        await regs.update("PORT_CTRL", port, TRANSPORT=int(transport == "udp"))
    for name, value in (("TX_DELAY_LOCAL", link.tx_local), ("ASYMMETRY", link.asymmetry & 0xFFFFFFFF)):
        back = await regs.read(name, port)
        if back != value:
            env.fail(f"{name} reads back {back:#x}, wrote {value:#x}")


async def anchor_clock(env):
    """Tie the cycle count to the block's time of day and check it against the next PPS edge.

    The snapshot of a TOD_NS read is the time of day of the setup cycle of the read, so
    the PPS edge must fall on a multiple of the PPS period with no residual at all.
    """
    cycle, tod, _ = await env.read_tod()
    env.clock.anchor_tod(cycle, tod.sec * NS_PER_SEC + tod.ns)
    start = len(env.pps_times)
    while len(env.pps_times) == start:
        await env.wait_cycles(256)
    pps_cycle = env.clock.cycle_of(env.pps_times[-1])
    residual = env.clock.tod_at_cycle(pps_cycle) % env.parameters["PPS_PERIOD_NS"]
    if residual > env.parameters["PPS_PERIOD_NS"] // 2:
        residual -= env.parameters["PPS_PERIOD_NS"]
    if residual:
        env.fail(f"TOD_NS snapshot is {-residual} ns off the time of day of the setup cycle "
                 f"(checked at the next PPS edge)")
        # the PPS is the better anchor for the checks that follow
        env.clock.anchor_tod(cycle, tod.sec * NS_PER_SEC + tod.ns - residual)
    return residual


def check_free_running_tod(env):
    """While nothing steps or trims the time, every snapshot and PPS edge sits on the anchor."""
    period = env.parameters["PPS_PERIOD_NS"]
    for cycle, ts, _ in env.tod_reads:
        expected = env.clock.tod_at_cycle(cycle)
        got = ts.sec * NS_PER_SEC + ts.ns
        if got != expected or ts.frac:
            env.fail(f"TOD_NS snapshot {ts} for setup cycle {cycle}, expected {expected} ns")
            break
    anchor_cycle = env.clock.anchor[0]
    for t in env.pps_times:
        try:
            cycle = env.clock.cycle_of(t)
        except KeyError:
            continue
        if cycle > anchor_cycle and env.clock.tod_at_cycle(cycle) % period:
            env.fail(f"PPS edge at cycle {cycle} is {env.clock.tod_at_cycle(cycle) % period} ns "
                     f"past a multiple of the PPS period")
            break


# Ordinary clock as slave

async def cold_lock(env, bound, divider, limit=400_000, name="oc_slave_lock"):
    """Run from link-up to LOCKED and SLAVE with time valid, checking the sequencer bound."""
    dut = env.dut
    states, stages, trace = [], [], []
    acquire_start = None
    locked_at = None
    first_set_error_ns = None
    start = env.cycles()
    while env.cycles() - start < limit:
        await env.wait_cycles(1024)
        status = await env.status()
        state = await env.port_state(0)
        stage = status["STAGE"]
        cycle, tod, _ = await env.read_tod()
        if env.tod_reads[-1][2] and first_set_error_ns is None:
            # the coarse set lands on the edge grid and near the master's time
            master_ns = (env.master_epoch_fs + await env.edge_time(cycle)) / FS_PER_NS
            first_set_error_ns = tod.sec * NS_PER_SEC + tod.ns - master_ns
            dut._log.info(f"time valid at cycle {cycle}: {tod}, {first_set_error_ns:.3f} ns "
                          f"from the master")
            if tod.ns % 16 or tod.frac or abs(first_set_error_ns) > 2000:
                env.fail(f"first valid time {tod} is off the grid or {first_set_error_ns:.1f} ns "
                         f"from the master")
        if not states or states[-1] != state:
            states.append(state)
        dacs = await env.regs.read("SERVO_DAC")
        trace.append(dict(cycle=env.cycles(), stage=STAGES.get(stage, stage),
                          main_dac=hex(dacs & 0xFFFF), helper_dac=hex(dacs >> 16),
                          main_err_ps=signed32(await env.regs.read("MAIN_ERR")) * 1000 // FRAC,
                          helper_err_ps=signed32(await env.regs.read("HELPER_ERR")) * 1000 // FRAC,
                          port_states=[await env.port_state(p) for p in range(env.num_ports)]))
        del trace[:-24]
        stages_changed = not stages or stages[-1] != stage
        if stages_changed:
            stages.append(stage)
            dut._log.info(f"cycle {env.cycles()}: stage {STAGES.get(stage, stage)}, "
                          f"port state {state}")
        # An attempt begins on entry to an acquiring stage from outside, or on a return to
        # HELPER_ACQUIRE, which implies a pass through FREE_RUN or HOLDOVER between polls.
        acquiring = (1, 2, 3)
        previous = stages[-2] if len(stages) > 1 else None
        if stages_changed and stage in acquiring and \
                (previous not in acquiring or stage == STAGE_HELPER_ACQUIRE):
            acquire_start = env.cycles()
        if stage not in acquiring:
            acquire_start = None
        if env.cycles() - start > 200_000 and not await env.regs.field("PORT_STATUS", "LINK_UP", 0):
            results = dict(states=states, stages=stages, cycles_per_second=env.cycles_per_second())
            write_results(name, results)
            raise AssertionError(f"link not up 200,000 cycles after link-up of the fiber, port "
                                 f"states {states}")
        if acquire_start is not None and env.cycles() - acquire_start > bound + 2048:
            env.fail(f"sequencer still acquiring {bound} cycles after acquisition began")
            acquire_start = None
        if stage == STAGE_LOCKED and state == PS_SLAVE and status["TIME_VALID"]:
            locked_at = env.cycles()
            break
    results = dict(states=states, stages=stages, lock_cycle=locked_at, bound=bound,
                   first_set_error_ns=first_set_error_ns)
    if locked_at is None:
        results["last_polls"] = trace
        results["cycles_per_second"] = env.cycles_per_second()
        write_results(name, results)
        raise AssertionError(f"no lock within {limit} cycles: port states {states}, "
                             f"stages {[STAGES.get(s, s) for s in stages]}; {env.failures}")
    slide = await env.regs.field("PORT_STATUS", "BITSLIDE", 0)
    results["bitslide"] = slide
    if slide != divider:
        env.fail(f"BITSLIDE reads {slide}, the link needs {divider} slips to align")
    return results



async def relink_new_slide(env, master, bound, divider, name, results):
    """Master back and the link up again with the word divider 7 bits on: re-lock
    within 32 Sync intervals, then the PPS mean over the next 16."""
    master.running = True
    master.next_announce = None
    new_divider = (divider + 7) % 20
    env.connect(0, new_divider)
    relink = env.cycles()
    relock = await cold_lock(env, bound, new_divider, limit=32 * SYNC_CYCLES, name=name)
    relock_cycles = env.cycles() - relink
    results.update(relock_cycles=relock_cycles, relock_intervals=relock_cycles / SYNC_CYCLES,
                   new_divider=new_divider, relock_bitslide=relock["bitslide"])
    start_fs = now_fs()
    await env.wait_cycles(16 * SYNC_CYCLES)
    errors = env.pps_errors_ps(since_fs=start_fs)
    mean = sum(errors) / len(errors)
    results["relock_pps_mean_ps"] = mean
    if abs(mean) > 150:
        env.fail(f"PPS mean error {mean:.1f} ps after re-lock with a new bit-slide")


def near_second(ms_before):
    """A master epoch whose seconds roll over ms_before milliseconds into the run."""
    return ((1_800_000_000 + 1) * NS_PER_SEC - ms_before * 1_000_000 + 123) * FS_PER_NS + 317_000


async def slave_setup(dut, seed, epoch_fs=EPOCH_FS, transport="l2", prepare=None,
                      program=program_port, vcxo_ppm=2.0, helper_ppm=-1.5):
    """Port 0 as slave with narrowed DAC ranges, its link up.

    `prepare(env)` runs before the start and `program(env)` programs the port.
    """
    link = lock_link()
    env = Env(dut, role="slave", seed=seed, link=link, transport=transport, vcxo_ppm=vcxo_ppm,
              helper_ppm=helper_ppm, epoch_fs=epoch_fs)
    if prepare:
        prepare(env)
    await env.start()
    env.dac_range = dict(main=(0x2000, 0xE000), helper=(0x2000, 0xE000))
    await program(env)
    await env.regs.update("MAIN_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.regs.update("HELPER_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.commit()
    bound = sum([await env.regs.read(name) for name in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    divider = env.connect(0)
    dut._log.info(f"link up, divider phase {divider}, sequencer bound {bound} cycles")
    return env, link, bound, divider


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_oc_slave_lock(dut):
    env, link, bound, divider = await slave_setup(dut, 11, near_second(4))
    master = env.far[0]
    # The master's first Sync carries 0xFFC0, so its sequenceId wraps 64 intervals after
    # link-up, inside the accuracy run. Its seconds roll over 4 ms in, also inside it.
    master.sync_seq = 0xFFC0
    results = await cold_lock(env, bound, divider)
    results["divider"] = divider
    states = results["states"]
    if PS_UNCALIBRATED not in states:
        env.fail(f"port never reported UNCALIBRATED on the way to SLAVE: {states}")

    start_fs, end_fs = await accuracy_run(env, link, results, "Layer 2", offset=True)
    check_pps_spacing(env, start_fs, end_fs)
    results.update(cycles_per_second=env.cycles_per_second(),
                   simulated_cycles=env.cycles() - env.sim_start)
    await check_run_faults(env, results)
    gaps = await env.regs.read("CNT_SEQ_GAP", 0)
    results.update(seq_gaps=gaps, last_sync_seq=master.sync_seq)
    results.update(check_sync_wrap(env, master, start_fs, end_fs))
    results.update(check_second_crossed(env, master, start_fs, end_fs))
    if gaps:
        env.fail(f"CNT_SEQ_GAP reads {gaps} after a clean sequenceId wrap")
    check_slave_traffic(env, master)
    write_results("oc_slave_lock", results)
    assert not env.failures, "; ".join(env.failures[:8])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_oc_slave_lock_negative(dut):
    """Lock accuracy and re-lock at the other end of the VCXO offset range."""
    env, link, bound, divider = await slave_setup(dut, 13, near_second(4), vcxo_ppm=-2.0,
                                                  helper_ppm=1.5)
    master = env.far[0]
    master.sync_seq = 0xFFC0
    results = await cold_lock(env, bound, divider, name="oc_slave_lock_negative")
    results.update(divider=divider, vcxo_ppm=env.vcxo_ppm, helper_ppm=env.helper_ppm)
    if PS_UNCALIBRATED not in results["states"]:
        env.fail(f"port never reported UNCALIBRATED on the way to SLAVE: {results['states']}")

    # accuracy over 64 Sync intervals
    start_fs, end_fs = await accuracy_run(env, link, results, "Layer 2, VCXO -2 ppm",
                                          offset=True)
    check_pps_spacing(env, start_fs, end_fs)
    await check_run_faults(env, results)
    results["seq_gaps"] = await env.regs.read("CNT_SEQ_GAP", 0)
    if results["seq_gaps"]:
        env.fail(f"CNT_SEQ_GAP reads {results['seq_gaps']} after a clean sequenceId wrap")
    results.update(check_sync_wrap(env, master, start_fs, end_fs))
    results.update(check_second_crossed(env, master, start_fs, end_fs))
    check_slave_traffic(env, master)

    # master loss, link drop, re-link with another bit-slide
    master.running = False
    await env.wait_cycles(6 * SYNC_CYCLES)
    env.disconnect(0)
    await env.wait_cycles(2000)
    await relink_new_slide(env, master, bound, divider, "oc_slave_lock_negative", results)

    results.update(cycles_per_second=env.cycles_per_second(),
                   simulated_cycles=env.cycles() - env.sim_start)
    write_results("oc_slave_lock_negative", results)
    assert not env.failures, "; ".join(env.failures[:8])


async def accuracy_run(env, link, results, what, offset=False):
    """Lock accuracy over 64 Sync intervals, with the stage polled once per interval.

    Returns the start and end of the run, which the master's Syncs are checked against.
    """
    results["acquisition_events"] = [hex(r["code"]) for r in await drain_events(env)]
    await env.regs.write("IRQ_STATUS", env.regs.map.compose("IRQ_STATUS", FAULT=1))
    start_fs = now_fs()
    stages_seen = []
    for _ in range(64):
        await env.wait_cycles(SYNC_CYCLES)
        stages_seen.append((await env.status())["STAGE"])
    unlocked = sum(stage != STAGE_LOCKED for stage in stages_seen)
    results["unlocked_polls"] = unlocked
    if unlocked:
        env.fail(f"not LOCKED at {unlocked} of 64 polls during the accuracy run: "
                 f"{sorted(set(STAGES.get(s, s) for s in stages_seen))}")
    errors = env.pps_errors_ps(since_fs=start_fs)
    end_fs = now_fs()

    # figures of the run
    mean = sum(errors) / len(errors)
    rms = math.sqrt(sum(e * e for e in errors) / len(errors))
    std = math.sqrt(sum((e - mean) ** 2 for e in errors) / len(errors))
    if offset:
        results["offset_ps"] = await env.regs.read64("OFFSET_LO", "OFFSET_HI", 0) * 1000 / FRAC
    delay_reg = await env.regs.read64("DELAY_LO", "DELAY_HI", 0)
    true_delay = link.tx_peer + link.fiber_ms_subns + link.rx_local
    fault = await env.regs.field("IRQ_STATUS", "FAULT")
    results.update(pps_mean_ps=mean, pps_rms_ps=rms, pps_std_ps=std, pps_edges=len(errors),
                   delay_ps=delay_reg * 1000 / FRAC, true_delay_ps=true_delay * 1000 / FRAC,
                   fault_flag=fault)
    env.dut._log.info(f"{what}: PPS error mean {mean:.1f} ps, RMS {rms:.1f} ps over "
                      f"{len(errors)} edges")

    # bounds
    if abs(mean) > 150:
        env.fail(f"PPS mean error {mean:.1f} ps outside +/-150 ps")
    if rms > 100:
        env.fail(f"PPS RMS error {rms:.1f} ps over 100 ps")
    if abs(delay_reg - true_delay) > 200 * FRAC // 1000:
        env.fail(f"DELAY {delay_reg / FRAC:.4f} ns, link has {true_delay / FRAC:.4f} ns")
    return start_fs, end_fs


async def check_run_faults(env, results):
    """No fault flag and no fault event over the accuracy run."""
    window = await drain_events(env)
    results["run_events"] = [hex(r["code"]) for r in window]
    if results["fault_flag"] or fault_records(window):
        env.fail(f"fault events logged while locked: {[hex(r['code']) for r in fault_records(window)]}")


def check_pps_spacing(env, start_fs, end_fs):
    """Consecutive PPS edges of the accuracy run one period apart, within 100 ppm."""
    period_fs = env.parameters["PPS_PERIOD_NS"] * FS_PER_NS
    edges = [t for t in env.pps_times if start_fs <= t <= end_fs]
    for a, b in zip(edges, edges[1:]):
        if abs((b - a) - period_fs) > period_fs // 10000:
            env.fail(f"PPS edges {(b - a) / FS_PER_NS:.3f} ns apart while locked")
            return


def check_sync_wrap(env, master, start_fs, end_fs):
    """The master's Syncs 65535 and 0 both left inside the accuracy run, in that order."""
    last, first = master.sent_syncs.get(0xFFFF), master.sent_syncs.get(0)
    if last is None or first is None:
        env.fail(f"the master's Sync sequenceId never wrapped, last sent "
                 f"{(master.sync_seq - 1) & 0xFFFF}")
        return dict(sync_wrap_ms=None)
    if not start_fs <= last[0] < first[0] <= end_fs:
        env.fail(f"Syncs 65535 and 0 left at {last[0] / 1e12:.4f} ms and {first[0] / 1e12:.4f} ms, "
                 f"outside the accuracy run ({start_fs / 1e12:.4f} to {end_fs / 1e12:.4f} ms)")
    return dict(sync_wrap_ms=first[0] / 1e12)


def check_second_crossed(env, master, start_fs, end_fs):
    """The t1 of the Syncs sent in the accuracy run span two seconds of the master."""
    seconds = sorted({t1.sec for plane_fs, t1 in master.sent_syncs.values()
                      if start_fs <= plane_fs <= end_fs})
    if len(seconds) < 2:
        env.fail(f"the accuracy run never crossed a second of the master, t1 seconds {seconds}")
    rollover_fs = -(-master.epoch_fs // (NS_PER_SEC * FS_PER_NS)) * NS_PER_SEC * FS_PER_NS \
        - master.epoch_fs
    return dict(second_rollover_ms=rollover_fs / 1e12, sync_t1_seconds=seconds)


def check_slave_traffic(env, master):
    """The block's Delay_Req stream as seen by the model master."""
    if not master.delay_reqs:
        env.fail("no Delay_Req received from the block")
    seqs = [r[0] for r in master.delay_reqs]
    for a, b in zip(seqs, seqs[1:]):
        if b != (a + 1) & 0xFFFF:
            env.fail(f"Delay_Req sequenceId {a} followed by {b}")
            break
    for error in master.errors[:5]:
        env.fail(f"link from the block: {error}")


# Ordinary clock as master

async def master_run(dut, transport, seed, an=True):
    env = Env(dut, role="master", seed=seed, link=lock_link(), transport=transport, an=an)
    await env.start()
    peer = env.far[0]
    pcap_path = BUILD / f"oc_master_{transport}.pcap"
    BUILD.mkdir(parents=True, exist_ok=True)
    peer.pcap = eth.PcapWriter(pcap_path)
    await program_port(env, transport=transport)
    await env.commit()
    residual = await anchor_clock(env)
    env.connect(0)
    env.linked_at = env.cycles()
    limit = 200_000
    while env.cycles() - env.sim_start < limit:
        await env.wait_cycles(2048)
        await env.read_tod()
        if len(peer.responses) >= 6 and len(peer.announces) >= 2:
            break
    peer.pcap.close()
    return env, peer, pcap_path, residual


def startup_cycles(env):
    """Link-up to the first message of a port that becomes MASTER, with margin.

    We allow eight link timers for the link to come up, then LISTENING waits the announce
    receipt timeout and PRE_MASTER one announce interval. One Sync interval on top covers
    the comparison runs and the frame time.
    """
    params = env.parameters
    return (8 * params["LINK_TIMER_CYCLES"]
            + (params["ANNOUNCE_TIMEOUT_RESET"] + 1) * params["ANNOUNCE_INTERVAL_RESET"]
            + SYNC_CYCLES)


def check_message_counts(env, peer, since):
    """Every interval since the port could first be MASTER must have brought its messages.

    The first Sync and Announce leave on entry to MASTER. The last Sync of the window may
    still wait for its Follow_Up, and its Delay_Req for the answer.
    """
    serving = env.cycles() - since - startup_cycles(env)
    syncs = max(0, serving // SYNC_CYCLES)
    wanted = dict(follow_ups=max(4, syncs), responses=max(0, syncs - 1),
                  announces=serving // env.parameters["ANNOUNCE_INTERVAL_RESET"] + 1
                  if serving >= 0 else 0)
    got = dict(follow_ups=len(peer.follow_ups), responses=len(peer.responses),
               announces=len(peer.announces))
    names = dict(follow_ups="Follow_Up", responses="Delay_Resp", announces="Announce")
    for key, least in wanted.items():
        if got[key] < least:
            env.fail(f"{got[key]} {names[key]} messages from the block in a window of "
                     f"{env.cycles() - since} cycles, at least {least} expected")
    return dict(window_cycles=env.cycles() - since, minimum=wanted)


def check_master_messages(env, peer, transport):
    clock = env.clock
    syncs = [(t, m) for t, m in peer.messages if m.msg_type == ptp.SYNC]
    if len(peer.follow_ups) < 4:
        env.fail(f"only {len(peer.follow_ups)} Follow_Up messages from the block")
    # every t1 names exactly its own Sync's SFD edge
    for fu in peer.follow_ups:
        msg, sync = fu["msg"], fu["sync"]
        check_timestamp(env, msg, "Follow_Up")
        if sync is None:
            env.fail(f"Follow_Up seq {msg.sequence_id} without its Sync")
            continue
        edge_fs = sync["sfd_fs"] - LANE_FS
        lane_ns = 8
        expected_ns = clock.tod_at_cycle(clock.cycle_of(edge_fs)) + lane_ns
        t1_subns = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC + msg.correction
        if t1_subns != expected_ns * FRAC:
            env.fail(f"Follow_Up seq {msg.sequence_id}: t1 {t1_subns / FRAC:.4f} ns, "
                     f"Sync SFD left at {expected_ns} ns")
        if msg.log_interval != -14 or not sync["msg"].flags & ptp.FLAG_TWO_STEP:
            env.fail(f"Sync/Follow_Up seq {msg.sequence_id}: log interval {msg.log_interval}, "
                     f"flags {sync['msg'].flags:#06x}")
    cycles = [clock.cycle_of(t - LANE_FS) for t, _ in syncs]
    for a, b in zip(cycles, cycles[1:]):
        if b - a != SYNC_CYCLES:
            env.fail(f"Syncs {b - a} cycles apart, expected {SYNC_CYCLES}")
            break
    seqs = [m.sequence_id for _, m in syncs]
    for a, b in zip(seqs, seqs[1:]):
        if b != (a + 1) & 0xFFFF:
            env.fail(f"Sync sequenceId {a} followed by {b}")
    # every t4 is the arrival of its own Delay_Req
    worst = 0.0
    for entry in peer.responses:
        msg, request = entry["msg"], entry["request"]
        check_timestamp(env, msg, "Delay_Resp")
        if request is None:
            env.fail(f"Delay_Resp seq {msg.sequence_id} for no Delay_Req")
            continue
        if (msg.requesting_identity, msg.requesting_port) != (peer.clock_identity, 1):
            env.fail(f"Delay_Resp seq {msg.sequence_id} names port "
                     f"{msg.requesting_identity:#x}/{msg.requesting_port}")
        # t4 = receiveTimestamp - (Delay_Resp correction - Delay_Req correction)
        t4_subns = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC - msg.correction \
            + request.get("correction", 0)
        t4_fs = t4_subns * FS_PER_NS // FRAC
        expected = clock.tod_at(request["arrival_fs"])
        error_ps = (t4_fs - expected) / 1000.0
        worst = max(worst, abs(error_ps))
        if abs(error_ps) > 1000:
            env.fail(f"Delay_Resp seq {msg.sequence_id}: t4 off the Delay_Req arrival by "
                     f"{error_ps:.0f} ps")
    for msg in peer.announces:
        check_timestamp(env, msg, "Announce")
        a = msg.announce
        want = dict(priority1=128, priority2=128, clock_class=248, accuracy=0xFE,
                    variance=0xFFFF, gm_identity=BLOCK_CLOCK_ID, steps_removed=0,
                    time_source=0xA0, utc_offset=37)
        wrong = {k: (a[k], v) for k, v in want.items() if a[k] != v}
        if wrong or msg.log_interval != -12:
            env.fail(f"Announce seq {msg.sequence_id}: {wrong}, log interval {msg.log_interval}")
    for _, msg in peer.messages:
        if (msg.clock_identity, msg.port_number, msg.domain) != (BLOCK_CLOCK_ID, 1, 0):
            env.fail(f"message type {msg.msg_type} from {msg.clock_identity:#x}/"
                     f"{msg.port_number} domain {msg.domain}")
            break
    for error in peer.errors[:5]:
        env.fail(f"link from the block: {error}")
    return worst


def sent_as_ptp(frame):
    """PTP by EtherType 0x88F7, or IPv4 UDP to port 319 or 320, whatever the payload holds."""
    if len(frame) < 14:
        return False
    ethertype = int.from_bytes(frame[12:14], "big")
    if ethertype == eth.ETH_PTP:
        return True
    if ethertype != eth.ETH_IPV4 or len(frame) < 34 or frame[23] != 17:
        return False
    udp = 14 + (frame[14] & 0x0F) * 4
    return len(frame) >= udp + 4 and \
        int.from_bytes(frame[udp + 2:udp + 4], "big") in (eth.UDP_EVENT, eth.UDP_GENERAL)


def check_pcap(env, peer, path, transport, others_expected=False):
    packets = tshark_decode(path)
    frames = [frame for _, frame in peer.frames_in]
    if len(packets) != len(frames):
        env.fail(f"tshark read {len(packets)} packets, {len(frames)} were written")
    sent_ptp = sum(sent_as_ptp(frame) for frame in frames)
    decoded_ptp = 0
    for n, (layers, frame) in enumerate(zip(packets, frames)):
        warnings = expert_warnings(layers)
        if warnings:
            env.fail(f"tshark flags packet {n}: {warnings}")
        fields = ptp_fields(layers)
        if not sent_as_ptp(frame):
            if fields or not others_expected:
                env.fail(f"packet {n}: a frame of EtherType {frame[12:14].hex()} that is not "
                         f"PTP, tshark fields {sorted(fields)[:4]}")
            continue
        if not fields:
            env.fail(f"packet {n}: sent as PTP, but tshark decodes no PTP field")
            continue
        kind, message = eth.ptp_payload(frame)
        if message is None:
            env.fail(f"packet {n}: sent as PTP, but the model finds no PTP payload")
            continue
        decoded_ptp += 1
        msg = ptp.parse(message)
        if ("udp" in layers) != (transport == "udp"):
            env.fail(f"packet {n}: tshark sees transport {'udp' if 'udp' in layers else 'l2'}")
        checks = {"ptp.v2.messagetype": msg.msg_type, "ptp.v2.sequenceid": msg.sequence_id,
                  "ptp.v2.versionptp": 2, "ptp.v2.domainnumber": msg.domain}
        for key, value in checks.items():
            if key not in fields or int(fields[key], 0) != value:
                env.fail(f"packet {n}: tshark {key} = {fields.get(key)}, model {value}")
        if "ptp.v2.correction.ns" in fields and int(fields["ptp.v2.correction.ns"]) != msg.correction >> 16:
            env.fail(f"packet {n}: correction {fields['ptp.v2.correction.ns']} ns, model "
                     f"{msg.correction >> 16}")
        if transport == "udp":
            ip = layers.get("ip", {})
            if ip.get("ip.dst") != "224.0.1.129" or ip.get("ip.checksum.status") not in (None, "2", "1"):
                env.fail(f"packet {n}: IPv4 dst {ip.get('ip.dst')}")
            want_port = "319" if msg.msg_type in ptp.EVENT_TYPES else "320"
            if layers.get("udp", {}).get("udp.dstport") != want_port:
                env.fail(f"packet {n}: UDP port {layers.get('udp', {}).get('udp.dstport')}")
        elif layers.get("eth", {}).get("eth.dst") != "01:1b:19:00:00:00":
            env.fail(f"packet {n}: L2 destination {layers.get('eth', {}).get('eth.dst')}")
    if decoded_ptp != sent_ptp:
        env.fail(f"tshark decoded {decoded_ptp} PTP frames, the block sent {sent_ptp}")
    return len(packets)


async def master_test(dut, transport, seed, an=True):
    env, peer, path, residual = await master_run(dut, transport, seed, an)
    state = await env.port_state(0)
    if state != PS_MASTER:
        env.fail(f"port state {state}, expected MASTER")
    worst = check_master_messages(env, peer, transport)
    counts = check_message_counts(env, peer, env.linked_at)
    check_free_running_tod(env)
    packets = check_pcap(env, peer, path, transport)
    write_results(f"oc_master_{transport}{'' if an else '_an_off'}", dict(
        packets=packets, follow_ups=len(peer.follow_ups), responses=len(peer.responses),
        announces=len(peer.announces), t4_worst_ps=worst, tod_snapshot_residual_ns=residual,
        cycles_per_second=env.cycles_per_second(), **counts))
    dut._log.info(f"{packets} packets decoded by tshark, worst t4 error {worst:.0f} ps")
    assert not env.failures, "; ".join(env.failures[:8])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_master_l2(dut):
    await master_test(dut, "l2", 21)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_master_udp(dut):
    await master_test(dut, "udp", 22)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_master_l2_an_off(dut):
    """The same checks with auto-negotiation off on both ends."""
    await master_test(dut, "l2", 23, an=False)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_host_streams(dut):
    env = Env(dut, role="master", seed=31, link=lock_link())
    await env.start()
    host = HostStreams(env, random.Random(31))
    env.connect(0)
    for _ in range(400):
        await env.wait_cycles(512)
        if await env.regs.field("PORT_STATUS", "LINK_UP", 0):
            break
    else:
        raise AssertionError("link never came up")
    await host.run(frames=24)
    assert not env.failures, "; ".join(env.failures[:8])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_host_time_refused(dut):
    """A refused host set or step sets IRQ_STATUS.TIME_REFUSED and, when enabled, the interrupt."""
    env = Env(dut, role="master", seed=41, link=lock_link())
    await env.start()
    regs = env.regs

    async def refused():
        await env.wait_cycles(100)
        return await regs.field("IRQ_STATUS", "TIME_REFUSED")

    async def host_set(sec):
        await regs.write("TOD_SET_NS", 0)
        await regs.write("TOD_SET_SEC_LO", sec)
        await regs.write("TOD_SET_SEC_HI", 0)
        await regs.write("TOD_CMD", regs.map.compose("TOD_CMD", SET=1))

    async def host_step(ns):
        await regs.write("TOD_STEP_LO", ns & 0xFFFF_FFFF)
        await regs.write("TOD_STEP_HI", (ns >> 32) & 0xFFFF_FFFF)
        await regs.write("TOD_CMD", regs.map.compose("TOD_CMD", STEP=1))

    bit = regs.map.compose("IRQ_STATUS", TIME_REFUSED=1)
    await regs.write("IRQ_STATUS", 0xFFFF_FFFF)
    await regs.write("IRQ_MASK", bit)
    await host_set(1000)
    assert not await refused(), "a set while time is not valid was refused"
    assert await regs.field("STATUS", "TIME_VALID") == 1
    assert int(dut.irq.value) == 0
    await host_set(500)
    assert await refused(), "a backward set while time is valid was not refused"
    assert int(dut.irq.value) == 1
    await regs.write("IRQ_STATUS", bit)
    await env.wait_cycles(4)
    assert not await regs.field("IRQ_STATUS", "TIME_REFUSED") and int(dut.irq.value) == 0
    await host_step(-16_000)
    assert await refused(), "a backward step while time is valid was not refused"
    await regs.write("IRQ_STATUS", bit)
    await host_step(16_000)
    assert not await refused(), "a forward step was refused"
    await regs.write("CTRL", regs.map.compose("CTRL", TIME_INVALIDATE=1))
    await host_step(-16_000)
    assert not await refused(), "a backward step after TIME_INVALIDATE was refused"
    assert int(dut.irq.value) == 0


# Faults and re-lock

EVENT_LOG_DEPTH = 32


async def drain_events(env):
    """Pop every event log record: (code, port, time in ns, data)."""
    records = []
    regs = env.regs
    while not await regs.field("EVT_STATUS", "EMPTY"):
        if len(records) == EVENT_LOG_DEPTH:
            env.fail(f"event log not empty after {EVENT_LOG_DEPTH} pops, level "
                     f"{await regs.field('EVT_STATUS', 'LEVEL')}")
            break
        data = await regs.read("EVT_DATA")
        ns = await regs.field("EVT_NS", "NS")
        sec_lo = await regs.read("EVT_SEC_LO")
        word = await regs.read("EVT_CODE")
        sec = sec_lo | (regs.map.extract("EVT_CODE", "SEC_HI", word) << 32)
        records.append(dict(code=regs.map.extract("EVT_CODE", "CODE", word),
                            port=regs.map.extract("EVT_CODE", "PORT", word),
                            time_ns=sec * NS_PER_SEC + ns, data=data))
        if ns >= NS_PER_SEC:
            env.fail(f"event record nanoseconds {ns} not below 10^9")
        await regs.update("CTRL", EVT_POP=1)
    return records


def master_time_ns(env, fs):
    return (env.master_epoch_fs + fs) // FS_PER_NS


FAULT_CODES = {"corrupt CRC": {0x10}, "lost Follow_Up": {0x20}, "sequence gap": {0x21},
               "timestamp outlier": {0x30, 0x31, 0x32, 0x33}, "DDMTD glitch": {0x50},
               "master loss": {0x70}}
MASTER_LOSS = 0x70


async def inject(env, name, arm, fault_fs, counter=None, settle=4):
    """Arm one fault, then require its log record within two Sync intervals of it."""
    regs = env.regs
    name_port = counter if isinstance(counter, tuple) else (counter, 0)
    before = await regs.read(*name_port) if counter else None
    arm()
    await env.wait_cycles(settle * SYNC_CYCLES)
    when = fault_fs()
    records = await drain_events(env)
    result = dict(fault=name, codes=[r["code"] for r in records], fault_time_ns=None,
                  latency_ns=None)
    if when is None:
        env.fail(f"{name}: the fault was never sent")
        return result
    when_ns = master_time_ns(env, when)
    wanted = FAULT_CODES[name]
    hits = [r for r in records if r["code"] in wanted and r["time_ns"] >= when_ns - 16]
    result.update(fault_time_ns=when_ns)
    if not hits:
        env.fail(f"{name}: no event with code {sorted(wanted)} after the fault, log holds "
                 f"{[hex(r['code']) for r in records]}")
    else:
        latency = hits[0]["time_ns"] - when_ns
        result.update(latency_ns=latency, latency_intervals=latency / (SYNC_CYCLES * 16))
        if latency > 2 * SYNC_CYCLES * 16:
            env.fail(f"{name}: event {latency} ns after the fault, over two Sync intervals")
    if counter:
        after = await regs.read(*name_port)
        result["counter"] = (name_port[0], before, after)
        if after <= before:
            env.fail(f"{name}: {counter} stayed at {after}")
    return result


def fault_records(records):
    return [r for r in records if r["code"] < 0x80]


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_oc_relock_faults(dut):
    env, link, bound, divider = await slave_setup(dut, 12, near_second(20))
    master = env.far[0]
    results = await cold_lock(env, bound, divider, name="oc_relock_faults")
    await env.wait_cycles(4 * SYNC_CYCLES)
    results["acquisition_events"] = [hex(r["code"]) for r in await drain_events(env)]

    # clean run: no event at all
    await env.wait_cycles(8 * SYNC_CYCLES)
    clean = await drain_events(env)
    results["clean_events"] = [hex(r["code"]) for r in clean]
    if fault_records(clean):
        env.fail(f"fault events logged in the clean run: "
                 f"{[hex(r['code']) for r in fault_records(clean)]}")

    def sync_time(seq):
        entry = master.sent_syncs.get(seq)
        return entry[0] if entry else None

    faults = []
    seq = (master.sync_seq + 1) & 0xFFFF
    faults.append(await inject(env, "corrupt CRC", lambda: master.corrupt_syncs.add(seq),
                               lambda: sync_time(seq), "CNT_RX_CRC_ERR"))
    if MASTER_LOSS in faults[-1]["codes"]:
        env.fail("one corrupt Sync was taken for master loss")
    seq_fu = (master.sync_seq + 1) & 0xFFFF
    faults.append(await inject(env, "lost Follow_Up", lambda: master.drop_follow_up.add(seq_fu),
                               lambda: sync_time(seq_fu), "CNT_FOLLOWUP_LOST"))
    gap = {}

    def skip():
        gap["seq"] = (master.sync_seq + 1) & 0xFFFF
        master.skip_sequence()
    faults.append(await inject(env, "sequence gap", skip,
                               lambda: sync_time(gap["seq"]), "CNT_SEQ_GAP"))
    seq_out = (master.sync_seq + 1) & 0xFFFF
    faults.append(await inject(env, "timestamp outlier",
                               lambda: master.t1_error_subns.__setitem__(seq_out, 1000 * FRAC),
                               lambda: sync_time(seq_out), ("CNT_OUTLIER", None)))
    glitch = {}

    def jitter_burst():
        glitch["fs"] = now_fs()
        env.dut.u_loop.u_plant.noise_sigma_fs.value = 1_500_000

    async def calm():
        await env.wait_cycles(400)
        env.dut.u_loop.u_plant.noise_sigma_fs.value = link.noise_sigma_fs
    cocotb.start_soon(calm())
    faults.append(await inject(env, "DDMTD glitch", jitter_burst, lambda: glitch.get("fs")))

    # master loss, counted from the first Sync that does not come
    def stop():
        master.running = False

    def first_missing():
        sent = [t for t, _ in master.sent_syncs.values()]
        return max(sent) + SYNC_CYCLES * 16 * FS_PER_NS if sent else None
    loss = await inject(env, "master loss", stop, first_missing, settle=6)
    faults.append(loss)
    status = await env.status()
    results["after_loss"] = dict(stage=status["STAGE"], state=await env.port_state(0))
    if status["STAGE"] != STAGE_HOLDOVER:
        env.fail(f"stage {STAGES.get(status['STAGE'])} after master loss, expected HOLDOVER")
    results["faults"] = faults

    # re-link with another bit-slide and the master back
    env.disconnect(0)
    await env.wait_cycles(2000)
    await relink_new_slide(env, master, bound, divider, "oc_relock_faults", results)

    # holdover that ends with the block 20 ns ahead of the master
    master.running = False
    await env.wait_cycles(6 * SYNC_CYCLES)
    master.epoch_fs -= 20 * FS_PER_NS
    env.master_epoch_fs = master.epoch_fs
    master.running = True
    master.next_announce = None
    ahead_start = env.cycles()
    # 20 ns ahead is below STEP_THRESHOLD, and a backward offset is never stepped while
    # time is valid, so it is slewed at SLEW_LIMIT per Sync down to the time lock
    # threshold. The deadline is that slew time plus the re-lock budget of 32 intervals.
    slew = await env.regs.read("SLEW_LIMIT")
    lock_thr = await env.regs.read("TIME_LOCK_THR")
    lock_count = await env.regs.read("TIME_LOCK_COUNT")
    slew_intervals = -(-max(0, 20 * FRAC - lock_thr) // max(1, min(slew, (1 << 19) - 1)))
    ahead_limit = slew_intervals + lock_count + 32
    trace = []
    relocked = None
    while env.cycles() - ahead_start < ahead_limit * SYNC_CYCLES:
        await env.wait_cycles(2 * SYNC_CYCLES)
        await env.read_tod()
        status = await env.status()
        offset_ps = await env.regs.read64("OFFSET_LO", "OFFSET_HI", 0) * 1000 // FRAC
        trace.append((STAGES.get(status["STAGE"]), offset_ps))
        if env.cycles() - ahead_start > 8 * SYNC_CYCLES and \
                status["STAGE"] == STAGE_LOCKED and await env.port_state(0) == PS_SLAVE:
            relocked = env.cycles() - ahead_start
            break
    results.update(ahead_relock_cycles=relocked, ahead_limit_intervals=ahead_limit,
                   ahead_trace=trace)
    if relocked is None:
        env.fail(f"no lock within {ahead_limit} Sync intervals after holdover ended 20 ns "
                 f"ahead, (stage, offset ps) every 2 intervals: {trace}")
    else:
        start_fs = now_fs()
        await env.wait_cycles(8 * SYNC_CYCLES)
        errors = env.pps_errors_ps(since_fs=start_fs)
        results["ahead_pps_mean_ps"] = sum(errors) / len(errors)
        if abs(results["ahead_pps_mean_ps"]) > 150:
            env.fail(f"PPS mean error {results['ahead_pps_mean_ps']:.1f} ps after the slave "
                     f"was 20 ns ahead")

    # a different master with another UTC offset takes over the same link
    await drain_events(env)
    master.running = False
    await env.wait_cycles(4 * SYNC_CYCLES)
    master.clock_identity = 0x00AABBFFFECCDD01
    master.utc_offset = 36
    master.running = True
    master.next_announce = None
    switch_start = env.cycles()
    switched = None
    while env.cycles() - switch_start < 48 * SYNC_CYCLES:
        await env.wait_cycles(2 * SYNC_CYCLES)
        cycle, tod, _ = await env.read_tod()
        master_ns = (env.master_epoch_fs + await env.edge_time(cycle)) // FS_PER_NS
        if abs(tod.sec * NS_PER_SEC + tod.ns - master_ns) > 1000:
            env.fail(f"time of day {tod} moved away from the master after the switch")
            break
        parent = await env.regs.read("PARENT_ID_LO", 0) | (await env.regs.read("PARENT_ID_HI", 0) << 32)
        status = await env.status()
        if parent == master.clock_identity and status["STAGE"] == STAGE_LOCKED and \
                await env.port_state(0) == PS_SLAVE:
            switched = env.cycles() - switch_start
            break
    results["switch_cycles"] = switched
    switch_codes = [r["code"] for r in await drain_events(env)]
    results["switch_events"] = [hex(c) for c in switch_codes]
    if switched is None:
        env.fail("no lock on the new master within 48 Sync intervals")
    if 0xB1 not in switch_codes:
        env.fail(f"the master switch with a new UTC offset logged no UTC offset change (0xB1): "
                 f"{results['switch_events']}")

    results["cycles_per_second"] = env.cycles_per_second()
    write_results("oc_relock_faults", results)
    assert not env.failures, "; ".join(env.failures[:10])


# Reset of each domain alone

def clear_peer(peer):
    for store in (peer.follow_ups, peer.responses, peer.announces, peer.messages):
        store.clear()
    peer.syncs.clear()
    peer.errors.clear()


async def run_until(env, peer, responses, follow_ups, limit):
    start = env.cycles()
    while env.cycles() - start < limit:
        await env.wait_cycles(1024)
        if len(peer.responses) >= responses and len(peer.follow_ups) >= follow_ups:
            return True
    return False


async def pulse_reset(env, signal, clock, cycles):
    await RisingEdge(clock)
    signal.value = 1
    for _ in range(cycles):
        await RisingEdge(clock)
    await FallingEdge(clock)
    signal.value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_oc_domain_resets(dut):
    env = Env(dut, role="master", seed=41, link=lock_link())
    await env.start()
    peer = env.far[0]
    await anchor_clock(env)
    divider = env.connect(0, 17)
    since = env.cycles()
    phases = {}
    if not await run_until(env, peer, 3, 4, 150_000):
        raise AssertionError("no exchange with the peer before the resets")
    check_master_messages(env, peer, "l2")
    windows = dict(start=check_message_counts(env, peer, since))
    clear_peer(peer)
    slides = dict(before=await env.regs.field("PORT_STATUS", "BITSLIDE", 0))

    # rx alone, while a Delay_Req is on the line
    for _ in range(SYNC_CYCLES * 2):
        await RisingEdge(dut.clk_ref)
        if peer.tx.groups:
            break
    # The SerDes restarts its slip count with the receiver, so the block must align again
    # from no slip and end with the same count as before.
    resets_before = len(peer.serdes.resets)
    await pulse_reset(env, dut.rst_rx, dut.g_port[0].clk, 16)
    await env.wait_cycles(2 * SYNC_CYCLES)
    if len(peer.serdes.resets) == resets_before:
        env.fail("the SerDes model never saw rst_rx")
    clear_peer(peer)
    since = env.cycles()
    # the port goes through LISTENING again, which takes three announce intervals
    phases["rx"] = await run_until(env, peer, 3, 4, 40 * SYNC_CYCLES)
    if not phases["rx"]:
        env.fail("exchanges did not resume within 40 Sync intervals after an rx reset")
    check_master_messages(env, peer, "l2")
    windows["rx"] = check_message_counts(env, peer, since)
    clear_peer(peer)
    slides["after_rx_reset"] = await env.regs.field("PORT_STATUS", "BITSLIDE", 0)
    slides["serdes"] = peer.serdes.slips
    for when, slide in slides.items():
        if slide != divider:
            env.fail(f"bit-slide {slide} ({when}), the link needs {divider} slips")

    # dmtd alone
    await pulse_reset(env, dut.rst_dmtd, dut.clk_dmtd, 16)
    await env.wait_cycles(2 * SYNC_CYCLES)
    clear_peer(peer)
    since = env.cycles()
    phases["dmtd"] = await run_until(env, peer, 3, 4, 40 * SYNC_CYCLES)
    if not phases["dmtd"]:
        env.fail("exchanges did not resume within 40 Sync intervals after a dmtd reset")
    check_master_messages(env, peer, "l2")
    windows["dmtd"] = check_message_counts(env, peer, since)
    clear_peer(peer)

    # ref alone, with a host frame in flight, then an access in the first cycle after it
    host_frame = bytes(range(200))
    sender = cocotb.start_soon(HostStreams(env, random.Random(4)).send(host_frame))
    await env.wait_cycles(10)
    await RisingEdge(dut.clk_ref)
    dut.rst_ref.value = 1
    held = []
    for _ in range(20):
        await RisingEdge(dut.clk_ref)
        await ReadOnly()
        held.append((int(dut.s_axis_tready.value), int(dut.m_axis_tvalid.value),
                     int(dut.s_apb_pready.value)))
    sender.cancel()
    await FallingEdge(dut.clk_ref)
    dut.rst_ref.value = 0
    dut.s_axis_tvalid.value = 0
    if any(any(h) for h in held[1:]):
        env.fail(f"tready, tvalid or pready high during rst_ref: {held}")
    ident = await env.apb.read(env.regs.map.address("ID"))
    if ident != env.regs.map.register_reset("ID") or env.apb.errors:
        env.fail(f"ID read in the first cycle after rst_ref: {ident:#x}, errors {env.apb.errors}")
    if not env.an:
        await env.regs.update("PORT_CTRL", 0, AN_ENABLE=0)
        await env.commit()
    await anchor_clock(env)
    clear_peer(peer)
    since = env.cycles()
    phases["ref"] = await run_until(env, peer, 3, 4, 120_000)
    if not phases["ref"]:
        env.fail("the block did not serve the peer again after a ref reset")
    check_master_messages(env, peer, "l2")
    windows["ref"] = check_message_counts(env, peer, since)
    write_results("oc_domain_resets", dict(phases=phases, slides=slides, windows=windows,
                                           ts_mismatch=await env.regs.read("CNT_TS_MISMATCH", 0),
                                           cycles_per_second=env.cycles_per_second()))
    assert not env.failures, "; ".join(env.failures[:10])

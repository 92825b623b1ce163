"""Boundary clock: recovery on one port, service on the other, failover, re-link and resets."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bcenv import (CYCLE_FS, FRAC, FS_PER_NS, NS_PER_SEC, PS_MASTER,  # noqa: E402
                   PS_SLAVE, PS_UNCALIBRATED, STAGES, STAGE_LOCKED, SYNC_CYCLES, anchor,
                   bring_up, check_error_changes, check_leaving_master, check_pcap,
                   check_pps_after, check_service, close_and_decode, cold_lock, drain_events,
                   error_changes, failover, failover_env, leave_from_record, line_cycles,
                   locked_and_serving, make_env, mean, open_pcap, parent_dataset, parent_of,
                   program_port, ptp, reach_cycle, recovering_on, return_to_first,
                   run_scenarios, serve_after_failover, serve_before_failover,
                   service_windows, state_of, take_service, wait_for, write_results)
from env import STAGE_HOLDOVER, now_fs  # noqa: E402
from hoststreams import HostStreams  # noqa: E402


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_bc_failover_group(dut):
    """Failover scenarios between master A on port 0 and master B on port 1, on one lock."""
    env, first, second = failover_env(dut, 51)
    pcaps = [open_pcap(far, f"bc_failover_port{port}") for port, far in enumerate(env.far)]
    await env.start()
    results, bound, divider = await bring_up(env, "bc_failover")
    await run_scenarios(env, [
        ("test_bc_failover", lambda: failover_and_return(env, results, pcaps)),
        ("test_bc_failover_window", lambda: failover_in_follow_up_window(env)),
        ("test_bc_failover_ahead", lambda: failover_ahead(env)),
    ], ready=lambda: locked_and_serving(env))


def split_after(env, leave):
    """SFD time from which frames started after the last cycle of `leave` on the line."""
    return env.clock.time_of(leave[1] + 4)


def check_sync_sequence(env, far, since_fs, what):
    """Sync sequenceIds run on across every change of port state."""
    seqs = [msg.sequence_id for t, msg in far.messages if t >= since_fs and msg.msg_type == ptp.SYNC]
    for a, b in zip(seqs, seqs[1:]):
        if b != (a + 1) & 0xFFFF:
            env.fail(f"{what}: Sync sequenceId {a} followed by {b}")
            break


async def failover_and_return(env, results, pcaps):
    first, second = env.far
    start = env.cycles()
    state1, first_read, anchored = await serve_before_failover(env, results)
    results["port1_state"] = state1
    leaves = {}

    # A stops, then its loss takes 2.5 intervals and the re-lock budget is 32
    async def lose():
        await drain_events(env)
        first.running = False

    async def lost():
        leaves[1] = leave_from_record(env, await drain_events(env), 1, second.clock_identity,
                                      "failover")
    results.update(await failover(env, first_read, lose, 18, lost))
    await serve_after_failover(env, results)

    # A comes back and wins again, so the recovery returns to port 0
    async def come_back():
        await drain_events(env)
        first.running = True
        first.next_announce = None
        # qualification needs A's second Announce, one announce interval after the first
        return env.parameters["ANNOUNCE_INTERVAL_RESET"] // SYNC_CYCLES + 32

    async def returned(back):
        leaves[0] = leave_from_record(env, await drain_events(env), 0, first.clock_identity,
                                      "return")
    results["return_edges"] = await return_to_first(env, results, first_read, come_back, returned)

    # every message either port sent as master, through both changes of the recovery port,
    # checked in windows split where the port left MASTER
    results["leaves"] = leaves
    results["service_whole_run"] = [
        service_windows(env, far, port, [anchored] + ([split_after(env, leaves[port])]
                                                      if leaves.get(port) else []),
                        f"port {port} over the whole run") for port, far in enumerate(env.far)]
    results["leaving_master"] = [
        check_leaving_master(env, far, port, leaves[port], f"port {port} leaving MASTER")
        for port, far in enumerate(env.far) if leaves.get(port)]
    for port, far in enumerate(env.far):
        check_sync_sequence(env, far, anchored, f"port {port} over the whole run")
    results["packets"] = [close_and_decode(env, far, path) for far, path in zip(env.far, pcaps)]
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - start
    write_results("bc_failover", results)


# Cycles from the link drop of port 0 to port 1 leaving MASTER, from the descriptions of the
# harness and the units: the word pump hands the SerDes its words 8 to 15 cycles ahead, the
# PCS loses sync on the second bad word and its pipeline takes about 3 cycles, the summary
# reaches clk_ref in 10 to 15 cycles, port selection moves port 0 to FAULTY and starts a
# run a cycle later, and the run decides in its 14th cycle.
DROP_TO_LEAVE_CYCLES = 12 + 2 + 3 + 13 + 2 + 14
# the six idle cycles after a frame, so a Follow_Up starts 7 cycles after its Sync's FCS
FOLLOW_UP_GAP_CYCLES = 6


async def aim_link_drop(env, served):
    """Drop the link of port 0 so that port 1 leaves MASTER while one of its Syncs is on
    the line, then poll PORT_STATUS of port 1 until it has left.

    Syncs of a MASTER port are exactly one interval apart, so the target Sync is the last
    one seen plus whole intervals. Returns the aim and the cycles (first, last) between
    which port 1 left MASTER.
    """
    clock = env.clock
    interval = env.parameters["SYNC_INTERVAL_RESET"]
    spans = line_cycles(served, clock)
    syncs = [t for t, msg in served.messages if msg.msg_type == ptp.SYNC]
    if not syncs:
        raise AssertionError("no Sync from port 1 to aim the link drop at")
    start, sfd, end = spans[syncs[-1]]
    # the middle of the span from the Sync's first word to the last cycle before its
    # Follow_Up could start
    middle = (start + end + FOLLOW_UP_GAP_CYCLES) // 2 - sfd
    now = env.cycles()
    target = sfd + interval
    while target + middle - DROP_TO_LEAVE_CYCLES < now + 64:
        target += interval
    drop = target + middle - DROP_TO_LEAVE_CYCLES
    await reach_cycle(env, drop)
    env.disconnect(0)
    polls = []
    while env.cycles() - drop < 400:
        state = await env.port_state(1)
        polls.append((env.apb.setup_cycle, state))
        if state != PS_MASTER:
            break
    else:
        raise AssertionError("port 1 still MASTER 400 cycles after the link of port 0 dropped")
    masters = [cycle for cycle, state in polls if state == PS_MASTER]
    if not masters:
        raise AssertionError(f"port 1 left MASTER before the first poll after the link drop "
                             f"at cycle {drop}: {polls[:2]}")
    return dict(drop_cycle=drop, target_sfd_cycle=target, aim_cycle=target + middle,
                drop_to_leave_cycles=DROP_TO_LEAVE_CYCLES, polls=len(polls),
                leave=(masters[-1] + 1, polls[-1][0]), leave_after_drop=polls[-1][0] - drop)


class ExpectedFlag:
    """Takes the failures of a check, all but one expected text, which it only notes."""

    def __init__(self, env, expected):
        self.env = env
        self.expected = expected
        self.seen = 0

    def fail(self, text):
        if text == self.expected:
            self.seen += 1
        else:
            self.env.fail(text)


def decode_without_follow_up(env, far, path, sync_fs, seq):
    """close_and_decode, where tshark must flag the Sync at sync_fs, and nothing else, for
    its missing Follow_Up."""
    far.pcap.close()
    far.pcap = None
    index = [t for t, _ in far.frames_in].index(sync_fs)
    flag = ExpectedFlag(env, f"tshark flags packet {index}: {['No Follow Up for this Two Step Sync']}")
    packets = check_pcap(flag, far, path, far.transport)
    if flag.seen != 1:
        env.fail(f"tshark does not flag Sync seq {seq} (packet {index}) as without its Follow_Up")
    return packets


async def failover_in_follow_up_window(env):
    """Failover by a link drop of port 0 timed so that port 1 leaves MASTER after one of
    its Syncs and before the Follow_Up of that Sync is due, which cancels the Follow_Up."""
    first, second = env.far
    start = env.cycles()
    results = {}
    pcaps = [open_pcap(far, f"bc_failover_window_port{port}") for port, far in enumerate(env.far)]
    state1, first_read, anchored = await serve_before_failover(env, results)
    results["port1_state"] = state1
    window_first = env.clock.base() + len(env.clock.edges)
    aim = {}

    async def drop():
        await drain_events(env)
        aim.update(await aim_link_drop(env, second))

    async def lost():
        records = await drain_events(env)
        aim["events"] = [(hex(r["code"]), r["port"], hex(r["data"])) for r in records]
        if not has_event(records, 0x70, port=0, data=3):
            env.fail(f"no master loss by link down (0x70, cause 3) on port 0: {aim['events']}")
        aim["leave_record"] = leave_from_record(env, records, 1, second.clock_identity, "link drop")
    results.update(await failover(env, first_read, drop, 18, lost))
    results["aim"] = aim

    # the link of port 0 comes back, and A wins again
    async def come_back():
        env.connect(0)
        first.next_announce = None
        # link-up, A's second Announce one announce interval after the first, and the
        # re-lock budget
        return env.parameters["ANNOUNCE_INTERVAL_RESET"] // SYNC_CYCLES + 32 + 2
    results["return_edges"] = await return_to_first(env, results, first_read, come_back)

    # the Sync on the line when port 1 left MASTER never gets its Follow_Up
    leave = aim["leave"]
    landing = check_leaving_master(env, second, 1, leave, "port 1 leaving MASTER")
    results["landing"] = landing
    if landing is not None:
        sync_start, sync_sfd, sync_end = landing["sync_cycles"]
        if not (sync_start <= leave[0] and leave[1] <= sync_end + FOLLOW_UP_GAP_CYCLES):
            env.fail(f"port 1 left MASTER between cycles {leave[0]} and {leave[1]}, not between "
                     f"the start of Sync seq {landing['sync_seq']} at {sync_start} and the "
                     f"earliest start of its Follow_Up at {sync_end + FOLLOW_UP_GAP_CYCLES + 1}")
        if landing["follow_ups"]:
            env.fail(f"Follow_Up sent for Sync seq {landing['sync_seq']}, although port 1 left "
                     f"MASTER before it was due")
    record = aim.get("leave_record")
    if record is not None and (record[1] < leave[0] or record[0] > leave[1]):
        env.fail(f"master change record of port 1 places the change in cycles {record}, the "
                 f"polls in {leave}")

    # every message of a master, time never stepped, and every frame decoded
    results["service_whole_run"] = [
        service_windows(env, far, port, [anchored] + ([split_after(env, leave)] if port else []),
                        f"port {port} over the scenario") for port, far in enumerate(env.far)]
    check_sync_sequence(env, second, anchored, "port 1 over the scenario")
    await env.read_tod()
    figures = error_changes(env, window_first, env.clock.base() + len(env.clock.edges), first_read)
    check_error_changes(env, figures, "failover between Sync and Follow_Up")
    results["scenario_edges"] = {k: v for k, v in figures.items() if k != "pps_errors_ps"}
    results["packets"] = [close_and_decode(env, first, pcaps[0])]
    if landing is None:
        results["packets"].append(close_and_decode(env, second, pcaps[1]))
    else:
        results["packets"].append(decode_without_follow_up(env, second, pcaps[1], landing["sync_fs"],
                                                           landing["sync_seq"]))
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - start
    write_results("bc_failover_window", results)


def has_event(records, code, port=None, data=None):
    return any(r["code"] == code and (port is None or r["port"] == port) and
               (data is None or r["data"] == data) for r in records)


@cocotb.test(timeout_time=140, timeout_unit="ms")
async def test_bc_service_group(dut):
    """Port 1 serves a pure slave while port 0 recovers from A: a master switch, a re-link
    and domain resets, on one lock."""
    env = make_env(dut, 61, masters=(True, False))
    first, peer = env.far
    pcap = open_pcap(peer, "bc_utc_port1")
    await env.start()
    results, bound, divider = await bring_up(env, "bc_utc_switch")
    await run_scenarios(env, [
        ("test_bc_utc_switch", lambda: utc_switch(env, results, pcap)),
        ("test_bc_relink", lambda: relink(env, bound)),
        ("test_bc_domain_resets", lambda: domain_resets(env, bound)),
    ], ready=lambda: locked_and_serving(env))


async def utc_switch(env, results, pcap):
    first, peer = env.far
    start = env.cycles()
    await env.wait_cycles(4 * SYNC_CYCLES)
    first_read = await anchor(env)
    since = await take_service(env, peer)
    results["service_before"] = check_service(env, peer, 1, parent_dataset(first),
                                              "port 1 before the master switch", since_fs=since)
    await drain_events(env)

    # another master with a UTC offset of 36 takes over the link of port 0
    window_first = env.clock.base() + len(env.clock.edges)
    old_offset = first.utc_offset
    first.running = False
    await env.wait_cycles(4 * SYNC_CYCLES)
    first.clock_identity = 0x00AABBFFFECCDD01
    first.utc_offset = 36
    first.running = True
    first.next_announce = None
    start = env.cycles()
    switched = None
    trace = []
    while env.cycles() - start < 48 * SYNC_CYCLES:
        await env.wait_cycles(2 * SYNC_CYCLES)
        cycle, tod, _ = await env.read_tod()
        master_ns = (env.master_epoch_fs + await env.edge_time(cycle)) // FS_PER_NS
        if abs(tod.sec * NS_PER_SEC + tod.ns - master_ns) > 1000:
            env.fail(f"time of day {tod} moved away from the master after the switch")
            break
        state = await state_of(env)
        trace.append((STAGES.get(state["stage"]), state["ports"]))
        if recovering_on(0)(state) and await parent_of(env, 0) == first.clock_identity:
            switched = env.cycles() - start
            break
    results.update(switch_cycles=switched, switch_trace=trace)
    if switched is None:
        env.fail(f"no lock on the new master within 48 Sync intervals: {trace[-6:]}")
    records = await drain_events(env)
    results["switch_events"] = [(hex(r["code"]), r["port"], hex(r["data"])) for r in records]
    change = (old_offset << 16) | first.utc_offset
    if not has_event(records, 0xB1, data=change):
        env.fail(f"no UTC offset change (0xB1, data {change:#x}) logged: {results['switch_events']}")
    if not has_event(records, 0xB0, port=0, data=first.clock_identity & 0xFFFFFFFF):
        env.fail(f"no master change (0xB0) for the new master on port 0: {results['switch_events']}")

    # port 1 serves the new parent dataset, and the time of day was never stepped
    since = await take_service(env, peer)
    results["service_after"] = check_service(env, peer, 1, parent_dataset(first),
                                             "port 1 after the master switch", since_fs=since)
    await env.read_tod()
    figures = error_changes(env, window_first, env.clock.base() + len(env.clock.edges), first_read)
    results["switch_edges"] = {k: v for k, v in figures.items() if k != "pps_errors_ps"}
    if figures["tod_steps"]:
        env.fail(f"time of day stepped across the master switch (cycle, ns): {figures['tod_steps']}")
    if figures["pps_off_count"]:
        env.fail(f"PPS edges at cycles {figures['pps_off_count']} off the counted time of day")
    results["packets"] = close_and_decode(env, peer, pcap)
    # the link of port 0 from the block, from power-up on
    for when, error in first.errors[:5]:
        env.fail(f"port 0 link from the block: {error}")
    first.errors.clear()
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - start
    write_results("bc_utc_switch", results)


async def relink(env, bound):
    first, peer = env.far
    start = env.cycles()
    results = {}
    divider = first.serdes.divider
    await env.wait_cycles(4 * SYNC_CYCLES)
    await anchor(env)
    since = await take_service(env, peer)
    results["service_before"] = check_service(env, peer, 1, parent_dataset(first),
                                              "port 1 before the re-link", since_fs=since)

    # the recovery port's link drops and comes back with the word divider 7 bits later
    env.disconnect(0)
    await env.wait_cycles(2000)
    first.next_announce = None
    new_divider = (divider + 7) % 20
    env.connect(0, new_divider)
    relink = env.cycles()
    relock = await cold_lock_bc(env, bound, new_divider)
    relock_cycles = env.cycles() - relink
    results.update(divider=divider, new_divider=new_divider, relock_bitslide=relock["bitslide"],
                   relock_cycles=relock_cycles, relock_intervals=relock_cycles / SYNC_CYCLES)
    since = now_fs()
    await env.wait_cycles(16 * SYNC_CYCLES)
    errors = env.pps_errors_ps(since)
    results["relock_pps_mean_ps"] = mean(errors)
    results["relock_pps_edges"] = len(errors)
    if not errors or abs(mean(errors)) > 150:
        env.fail(f"PPS mean error {mean(errors)} ps over {len(errors)} edges after the re-link")

    # port 1 still serves, with the parent dataset of port 0
    await anchor(env)
    if await env.port_state(1) != PS_MASTER:
        env.fail("port 1 not serving after the re-link of port 0")
    since = await take_service(env, peer)
    results["service_after"] = check_service(env, peer, 1, parent_dataset(first),
                                             "port 1 after the re-link", since_fs=since)
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - start
    write_results("bc_relink", results)


async def cold_lock_bc(env, bound, divider, intervals=32):
    """Back to LOCKED on port 0 within `intervals` Sync intervals, time never decreasing."""
    return await cold_lock(env, bound, divider, limit=intervals * SYNC_CYCLES, name="bc_relock")


# resets of one domain alone

RX_STATISTICS = ("CNT_RX_FRAMES", "CNT_TX_FRAMES", "CNT_RX_PTP", "CNT_TX_PTP")


async def frame_arriving(env, far, limit=2 * SYNC_CYCLES):
    """Wait for the far end's next event frame and return once its SFD has reached the block.

    Returns the frame's kind and sequenceId. A reset that starts now cuts the frame.
    """
    sent = far.sent_syncs if far.running else far.requests
    known = set(sent)
    start = env.cycles()
    while env.cycles() - start < limit:
        await RisingEdge(env.dut.clk_ref)
        new = set(sent) - known
        if new:
            seq = new.pop()
            if far.running:
                arrival_fs = sent[seq][0] + far.to_block_fs()
            else:
                arrival_fs = sent[seq]["arrival_fs"]
            await Timer(max(1, arrival_fs + 2 * CYCLE_FS - now_fs()), "fs")
            return ("Sync" if far.running else "Delay_Req"), seq
    return None, None


async def pulse(env, signal, clock, value, cycles=16):
    await RisingEdge(clock)
    signal.value = value
    for _ in range(cycles):
        await RisingEdge(clock)
    await FallingEdge(clock)
    signal.value = 0


async def reset_rx(env, port, results):
    """rst_rx of one port, then a PORT_STATUS read in the first clk_ref cycle after it."""
    dut = env.dut
    far = env.far[port]
    regs = env.regs
    before = {name: await regs.read(name, port) for name in RX_STATISTICS}
    losses = await regs.read("CNT_LOSS_OF_SYNC", port)
    mismatches = await regs.read("CNT_TS_MISMATCH", port)
    resets = len(far.serdes.resets)
    kind, seq = await frame_arriving(env, far)
    if kind is None:
        env.fail(f"no frame on the line of port {port} to cut")
    cut_fs = now_fs()
    await pulse(env, dut.rst_rx, dut.g_port[port].clk, 1 << port)
    word = await env.apb.read(regs.map.address("PORT_STATUS", port))
    link = regs.map.extract("PORT_STATUS", "LINK_UP", word, port)
    errors = list(env.apb.errors)
    await env.wait_cycles(64)
    link_later = await regs.field("PORT_STATUS", "LINK_UP", port)
    phase = dict(first_read=hex(word), link_up_after_64=link_later, cut=(kind, seq, cut_fs),
                 serdes_reset=len(far.serdes.resets) > resets)
    if errors:
        env.fail(f"rst_rx[{port}]: APB error on the read right after the reset: {errors}")
    if link and link_later:
        env.fail(f"rst_rx[{port}]: LINK_UP still high after the reset")
    if len(far.serdes.resets) == resets:
        env.fail(f"rst_rx[{port}]: the SerDes model never saw the reset")
    after = {name: await regs.read(name, port) for name in RX_STATISTICS}
    kept = {name: (before[name], after[name]) for name in RX_STATISTICS if after[name] < before[name]}
    if kept:
        env.fail(f"rst_rx[{port}]: ref-side statistics not kept (before, after): {kept}")
    phase["losses"] = (losses, await regs.read("CNT_LOSS_OF_SYNC", port))
    if phase["losses"][1] <= losses:
        env.fail(f"rst_rx[{port}]: CNT_LOSS_OF_SYNC stayed at {losses}")
    results[f"rx{port}"] = phase
    return mismatches


async def domain_resets(env, bound):
    dut = env.dut
    first, peer = env.far
    start = env.cycles()
    start_fs = now_fs()
    results = {}
    divider = first.serdes.divider
    await env.wait_cycles(4 * SYNC_CYCLES)
    first_read = await anchor(env)
    since = await take_service(env, peer)
    check_service(env, peer, 1, parent_dataset(first), "port 1 before the resets", since_fs=since)
    await drain_events(env)
    divider1 = peer.serdes.divider
    phases = {}

    # rx of the serving port alone, while the peer's Delay_Req is on the line
    window_first = env.clock.base() + len(env.clock.edges)
    mismatches = await reset_rx(env, 1, phases)
    served, trace = await wait_for(env, lambda s: s["ports"][1] == PS_MASTER, 40, step=1)
    stages = {t[0] for t in trace}
    if stages != {"LOCKED"}:
        env.fail(f"recovery on port 0 left LOCKED during a reset of port 1: {sorted(stages)}")
    if served is None:
        env.fail(f"port 1 not MASTER within 40 intervals after its rx reset: {trace[-4:]}")
    since = await take_service(env, peer)
    phases["rx1"]["service"] = check_service(env, peer, 1, parent_dataset(first),
                                             "port 1 after its rx reset", since_fs=since)
    phases["rx1"]["master_cycles"] = served
    kind, seq, cut_fs = phases["rx1"]["cut"]
    if any(m.msg_type == ptp.DELAY_RESP and m.sequence_id == seq and t > cut_fs
           for t, m in peer.messages):
        env.fail(f"the Delay_Req seq {seq} cut by rst_rx[1] was answered")
    slide = await env.regs.field("PORT_STATUS", "BITSLIDE", 1)
    phases["rx1"]["bitslide"] = (divider1, slide)
    if slide != divider1:
        env.fail(f"BITSLIDE of port 1 reads {slide} after its rx reset, the link needs {divider1}")
    # the recovery was not touched, so the time of day still runs on the anchored count
    figures = error_changes(env, window_first, env.clock.base() + len(env.clock.edges), first_read)
    if figures["tod_steps"]:
        env.fail(f"time of day stepped during the rx reset of port 1: {figures['tod_steps']}")
    if await env.regs.read("CNT_TS_MISMATCH", 1) != mismatches:
        env.fail("rst_rx[1] left an RX timestamp unbound (CNT_TS_MISMATCH counted)")
    records = await drain_events(env)
    phases["rx1"]["events"] = sorted({hex(r["code"]) for r in records})
    if has_event(records, 0x11):
        env.fail("rst_rx[1] logged an RX timestamp mismatch (0x11)")

    # rx of the recovery port alone, while the master's frame is on the line
    mismatches = await reset_rx(env, 0, phases)
    start = env.cycles()
    relock = await cold_lock_bc(env, bound, divider)
    phases["rx0"]["relock_intervals"] = (env.cycles() - start) / SYNC_CYCLES
    phases["rx0"]["bitslide"] = (divider, relock["bitslide"])
    records = await drain_events(env)
    phases["rx0"]["events"] = sorted({hex(r["code"]) for r in records})
    if not has_event(records, 0x70, port=0, data=3):
        env.fail(f"rst_rx[0] logged no master loss by link down (0x70, cause 3): {phases['rx0']['events']}")
    if has_event(records, 0x11) or await env.regs.read("CNT_TS_MISMATCH", 0) != mismatches:
        env.fail("rst_rx[0] left an RX timestamp unbound")
    await anchor(env)
    since = await take_service(env, peer)
    phases["rx0"]["service"] = check_service(env, peer, 1, parent_dataset(first),
                                             "port 1 after the rx reset of port 0", since_fs=since, steady=False)

    # dmtd alone
    await pulse(env, dut.rst_dmtd, dut.clk_dmtd, 1)
    word = await env.apb.read(env.regs.map.address("STATUS"))
    if env.apb.errors:
        env.fail(f"APB error on the read right after rst_dmtd: {env.apb.errors}")
    start = env.cycles()
    await env.wait_cycles(2 * SYNC_CYCLES)
    relock = await cold_lock_bc(env, bound, divider)
    records = await drain_events(env)
    lost = sorted({r["port"] for r in records if r["code"] == 0x51})
    phases["dmtd"] = dict(first_status=hex(word), relock_intervals=(env.cycles() - start) / SYNC_CYCLES,
                          channels_lost=lost, events=sorted({hex(r["code"]) for r in records}))
    if lost != [0, 1, 2]:
        env.fail(f"rst_dmtd: channels {lost} logged as lost (0x51), expected 0, 1 and 2")
    if not any(r["code"] in (0x79, 0xC0) and r["data"] & 0x60 for r in records):
        env.fail(f"rst_dmtd: the sequencer logged no lost reference (0x79 or 0xC0 with cause bit "
                 f"5 or 6): {phases['dmtd']['events']}")
    await anchor(env)
    since = await take_service(env, peer)
    phases["dmtd"]["service"] = check_service(env, peer, 1, parent_dataset(first),
                                              "port 1 after the dmtd reset", since_fs=since, steady=False)

    # ref alone, with a host frame for port 1 in flight, then an access in the first cycle after it
    sender = cocotb.start_soon(HostStreams(env, random.Random(8)).send(bytes(range(200)), 1))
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
    env.spi_base = int(dut.u_loop.u_plant.spi_violations.value)
    await FallingEdge(dut.clk_ref)
    dut.rst_ref.value = 0
    dut.s_axis_tvalid.value = 0
    # the PCS sends no valid code groups while it is in reset, so the far ends' line errors
    # count from a few cycles after it on
    settled_fs = now_fs() + 16 * 16 * FS_PER_NS
    if any(any(h) for h in held[1:]):
        env.fail(f"tready, tvalid or pready high during rst_ref: {held}")
    ident = await env.apb.read(env.regs.map.address("ID"))
    if ident != env.regs.map.register_reset("ID") or env.apb.errors:
        env.fail(f"ID read in the first cycle after rst_ref: {ident:#x}, errors {env.apb.errors}")
    status = await env.status()
    delays = [await env.regs.read("TX_DELAY_LOCAL", port) for port in range(2)]
    sent = [await env.regs.read("CNT_TX_PTP", port) for port in range(2)]
    states = [await env.port_state(port) for port in range(2)]
    phases["ref"] = dict(status_after=dict(stage=status["STAGE"], time_valid=status["TIME_VALID"]),
                         tx_delay_local=delays, tx_ptp=sent, port_states=states)
    if status["TIME_VALID"] or status["STAGE"] != 0 or any(delays) or any(sent):
        env.fail(f"after rst_ref: TIME_VALID {status['TIME_VALID']}, stage "
                 f"{STAGES.get(status['STAGE'])}, TX_DELAY_LOCAL {delays}, CNT_TX_PTP {sent}, "
                 f"not the reset state")
    if any(state in (PS_MASTER, PS_SLAVE, PS_UNCALIBRATED) for state in states):
        env.fail(f"port states {states} right after rst_ref")
    env.tod_reads.clear()
    if not env.an:
        for port in range(2):
            await env.regs.update("PORT_CTRL", port, AN_ENABLE=0)
    relock, bound, _ = await bring_up_again(env)
    phases["ref"]["lock_cycle"] = relock["lock_cycle"]
    for far in env.far:
        phases["ref"][f"line_errors_in_reset_port{far.port}"] = sum(t <= settled_fs for t, _ in far.errors)
        far.errors[:] = [(t, e) for t, e in far.errors if t > settled_fs]
    await anchor(env)
    served, trace = await wait_for(env, lambda s: s["ports"][1] == PS_MASTER, 32, step=1)
    if served is None:
        env.fail(f"port 1 not MASTER within 32 intervals after the ref reset: {trace[-4:]}")
    since = await take_service(env, peer)
    phases["ref"]["service"] = check_service(env, peer, 1, parent_dataset(first),
                                             "port 1 after the ref reset", since_fs=since, steady=False)
    # errors from the re-link before this scenario are not the resets' own
    for when, error in [(t, e) for t, e in first.errors if t >= start_fs][:5]:
        env.fail(f"port 0 link from the block: {error}")
    results.update(phases=phases, cycles_per_second=env.cycles_per_second(),
                   simulated_cycles=env.cycles() - start)
    write_results("bc_domain_resets", results)


async def bring_up_again(env):
    """After rst_ref: program both ports again and lock on port 0 with the links still up."""
    for port in range(2):
        await program_port(env, port, link=env.links[port])
    await env.commit()
    bound = sum([await env.regs.read(reg) for reg in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    divider = env.far[0].serdes.divider
    results = await cold_lock(env, bound, divider, name="bc_domain_resets")
    return results, bound, divider


async def failover_ahead(env):
    first, second = env.far
    start = env.cycles()
    results = {}
    ahead_ns = 20
    # B falls silent until its entry has aged out, so that it comes back 20 ns ahead and
    # qualifies afresh while we recover from A
    second.running = False
    silent = (env.parameters["ANNOUNCE_TIMEOUT_RESET"] + 2) * \
        env.parameters["ANNOUNCE_INTERVAL_RESET"] // SYNC_CYCLES
    _, trace = await wait_for(env, lambda s: False, silent)
    if {t[0] for t in trace} != {"LOCKED"} or any(t[2] != [PS_SLAVE, PS_MASTER] for t in trace):
        env.fail(f"lock on A or service of port 1 lost while B was silent: {trace}")
    second.epoch_fs = env.master_epoch_fs + ahead_ns * FS_PER_NS

    # One cycle of step threshold, so the 20 ns to B would be stepped if steps were allowed.
    await env.regs.write("STEP_THRESHOLD", 16)
    await env.commit()
    second.running = True
    second.next_announce = None
    qualified, trace = await wait_for(env, lambda s: False, 3 * env.parameters["ANNOUNCE_INTERVAL_RESET"] // SYNC_CYCLES)
    if {t[0] for t in trace} != {"LOCKED"} or any(t[2] != [PS_SLAVE, PS_MASTER] for t in trace):
        env.fail(f"lock on A or service of port 1 lost while B qualified: {trace}")
    first_read = await anchor(env)
    window_first = env.clock.base() + len(env.clock.edges)

    # B is 20 ns ahead, so the failover is slewed at SLEW_LIMIT per Sync, never stepped
    first.running = False
    slew = await env.regs.read("SLEW_LIMIT")
    lock_thr = await env.regs.read("TIME_LOCK_THR")
    lock_count = await env.regs.read("TIME_LOCK_COUNT")
    slew_intervals = -(-(ahead_ns * FRAC - lock_thr) // slew)
    limit = 3 + slew_intervals + lock_count + 32
    locked, trace = await wait_for(env, recovering_on(1), limit)
    results.update(ahead_ns=ahead_ns, limit_intervals=limit,
                   failover_intervals=None if locked is None else locked / SYNC_CYCLES,
                   trace=trace[-8:])
    if locked is None:
        env.fail(f"no lock on port 1 within {limit} Sync intervals of losing A: {trace[-6:]}")

    await env.read_tod()
    figures = error_changes(env, window_first, env.clock.base() + len(env.clock.edges), first_read)
    slew_ps = slew * 1000 / FRAC
    lsb_ps = 16_000 / (1 << env.parameters["DMTD_LOG2N"])
    pps_bound = slew_ps + lsb_ps + 3 * 2 ** 0.5 * env.links[1].noise_sigma_fs / 1000
    results.update(slew_edges={k: v for k, v in figures.items() if k != "pps_errors_ps"},
                   pps_change_bound_ps=pps_bound)
    if figures["tod_steps"]:
        env.fail(f"time of day stepped after the change of recovery port (cycle, ns): "
                 f"{figures['tod_steps']}")
    if figures["pps_off_count"]:
        env.fail(f"PPS edges at cycles {figures['pps_off_count']} off the counted time of day")
    if abs(figures["pps_worst_ps"]) > pps_bound:
        env.fail(f"PPS time error changed by {figures['pps_worst_ps']:.1f} ps from one PPS edge to "
                 f"the next at cycle {figures['pps_worst_cycle']}, over SLEW_LIMIT plus one LSB and "
                 f"the noise ({pps_bound:.1f} ps)")
    if figures["edge_worst_ps"] > pps_bound:
        env.fail(f"time error changed by {figures['edge_worst_ps']:.1f} ps between two clk_ref edges")

    # on B's time once locked
    env.master_epoch_fs = second.epoch_fs
    await check_pps_after(env, results, "failover")
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - start
    write_results("bc_failover_ahead", results)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_bc_failover_behind_before_lock(dut):
    """Port 0 is lost in TIME_ACQUIRE, with time valid and near A, and B runs 20 ns behind A."""
    env, first, second = failover_env(dut, 95)
    behind_ns = 20
    first.epoch_fs = env.master_epoch_fs + behind_ns * FS_PER_NS
    env.master_epoch_fs = first.epoch_fs
    await env.start()
    for port in range(2):
        await program_port(env, port, link=env.links[port])
    await env.commit()
    timeouts = {reg: await env.regs.read(reg) for reg in
                ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")}
    slew = await env.regs.read("SLEW_LIMIT")
    env.connect(0)
    env.connect(1)

    # cold start on A, lost in TIME_ACQUIRE once the block is within 4 ns of A, so at least
    # 16 ns ahead of B
    near_ns = 4
    trace = []
    start = env.cycles()
    lost_at = None
    while env.cycles() - start < 400_000:
        await env.wait_cycles(512)
        cycle, tod, _ = await env.read_tod()
        status = await env.status()
        edge_fs = await env.edge_time(cycle)
        tod_fs = (tod.sec * NS_PER_SEC + tod.ns) * FS_PER_NS + tod.frac * FS_PER_NS // FRAC
        from_a_ns = (tod_fs - first.epoch_fs - edge_fs) / FS_PER_NS
        trace.append((env.cycles() - start, STAGES.get(status["STAGE"]), status["TIME_VALID"],
                      round(from_a_ns, 3)))
        del trace[:-16]
        if status["STAGE"] == STAGE_LOCKED:
            break
        if status["STAGE"] == 3 and status["TIME_VALID"] and status["RECOVERY_PORT"] == 0 \
                and abs(from_a_ns) <= near_ns:
            env.disconnect(0)
            lost_at = env.cycles()
            break
    if lost_at is None:
        write_results("bc_failover_behind_before_lock", dict(before_loss=trace))
        raise AssertionError(f"port 0 never in TIME_ACQUIRE with valid time within {near_ns} ns "
                             f"of A before LOCKED: {trace}")
    cycle, tod, _ = await env.read_tod()
    edge_fs = await env.edge_time(cycle)
    tod_fs = (tod.sec * NS_PER_SEC + tod.ns) * FS_PER_NS + tod.frac * FS_PER_NS // FRAC
    ahead_of_b_ns = (tod_fs - second.epoch_fs - edge_fs) / FS_PER_NS
    ahead_of_a_ns = (tod_fs - first.epoch_fs - edge_fs) / FS_PER_NS
    env.master_epoch_fs = second.epoch_fs
    dut._log.info(f"port 0 lost {lost_at - start} cycles after link-up, the block "
                  f"{ahead_of_a_ns:.3f} ns ahead of A and {ahead_of_b_ns:.3f} ns ahead of B")

    # The sequencer's bound from the start of an acquisition is the three stage timeouts
    # plus three cycles plus the TIME_ACQUIRE cycles up to the last slew pulse. We count it
    # from the loss, and with one slew pulse per Sync interval, as in a slew that never stalls.
    offset_subns = abs(round(ahead_of_b_ns * FRAC))
    slew_intervals = -(-offset_subns // slew)
    timeout_sum = sum(timeouts.values())
    bound = timeout_sum + 3 + (slew_intervals + 1) * SYNC_CYCLES
    worst_bound = timeouts["HELPER_TIMEOUT"] + timeouts["MAIN_TIMEOUT"] + 3 + \
        (2 + 2 * offset_subns // slew) * timeouts["TIME_TIMEOUT"]
    reached = None
    acquiring_at = None
    stages = []
    worst_step_ns = 0.0
    last_read = env.tod_reads[-1]
    while env.cycles() - lost_at < bound + 4 * SYNC_CYCLES:
        await env.wait_cycles(1024)
        cycle, tod, _ = await env.read_tod()
        if last_read[2] and env.tod_reads[-1][2]:
            # Steps are whole cycles and the trim is parts per million, so a change of the
            # count below -8 ns between two reads is a backward step.
            before_cycle, before, _ = last_read
            moved = (tod.sec - before.sec) * NS_PER_SEC + tod.ns - before.ns + \
                (tod.frac - before.frac) / FRAC - 16 * (cycle - before_cycle)
            worst_step_ns = min(worst_step_ns, moved)
            if moved < -8:
                env.fail(f"time of day stepped back by {-moved:.3f} ns between cycles "
                         f"{before_cycle} and {cycle}")
        last_read = env.tod_reads[-1]
        state = await state_of(env)
        entry = (STAGES.get(state["stage"]), state["recovery"], state["ports"])
        if not stages or stages[-1][1:] != entry:
            stages.append((env.cycles() - lost_at,) + entry)
        if acquiring_at is None and state["stage"] in (1, 2, 3) and state["recovery_valid"] \
                and state["recovery"] == 1:
            acquiring_at = env.cycles() - lost_at
        if recovering_on(1)(state) or (acquiring_at is not None and
                                       state["stage"] == STAGE_HOLDOVER):
            reached = env.cycles() - lost_at
            break
    results = dict(lost_after_cycles=lost_at - start, ahead_of_a_ns=ahead_of_a_ns,
                   ahead_of_b_ns=ahead_of_b_ns, timeouts=timeouts, timeout_sum=timeout_sum,
                   slew_limit=slew, slew_intervals=slew_intervals, bound_cycles=bound,
                   worst_case_bound_cycles=worst_bound, acquiring_after_cycles=acquiring_at,
                   reached_cycles=reached,
                   reached_intervals=None if reached is None else reached / SYNC_CYCLES,
                   reached_stage=stages[-1][1] if stages else None, stages=stages[-16:],
                   worst_backward_ns=worst_step_ns, before_loss=trace[-4:])
    if reached is None:
        env.fail(f"neither LOCKED on port 1 nor HOLDOVER within {bound} cycles of losing port 0 "
                 f"({timeout_sum} of stage timeouts and {slew_intervals} intervals of slew "
                 f"for {ahead_of_b_ns:.1f} ns): {stages[-6:]}")
    elif stages[-1][1] == "LOCKED":
        await check_pps_after(env, results, "lock")
    dut._log.info(f"LOCKED or HOLDOVER {reached} cycles after the loss, bound {bound}")
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - env.sim_start
    write_results("bc_failover_behind_before_lock", results)
    assert not env.failures, "; ".join(env.failures[:10])

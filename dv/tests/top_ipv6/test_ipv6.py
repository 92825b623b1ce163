"""PTP over UDP/IPv6 at the top level, against the model master, slave peer and tshark."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_bc"))

from env import Env, PS_MASTER, PS_UNCALIBRATED  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.link import FS_PER_NS  # noqa: E402
from test_top import (BLOCK_CLOCK_ID, BUILD, SYNC_CYCLES, accuracy_run,  # noqa: E402
                      anchor_clock, check_free_running_tod, check_master_messages,
                      check_run_faults, check_second_crossed, check_slave_traffic,
                      check_sync_wrap, cold_lock, drain_events, lock_link, near_second,
                      program_port, slave_setup, write_results)
from bcenv import (MASTER_FLAGS, bring_up, failover, failover_env,  # noqa: E402
                   parent_dataset, return_to_first, serve_after_failover,
                   serve_before_failover, service_windows)
from ipv6env import (MAC_GAP_CYCLES, address, aimed_commit, check_decode,  # noqa: E402
                     check_frames, check_order, check_reset_addresses, landings,
                     program_address, sync_message, zero_checksum_address)


# Ordinary clock as slave

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_ipv6_slave_lock(dut):
    """Lock accuracy with the master on UDP/IPv6, measured as for Layer 2."""
    pcap = BUILD / "ipv6_slave_lock.pcap"

    def prepare(env):
        master = env.far[0]
        master.block_addresses = [address(0, "udp6")]
        master.sync_seq = 0xFFC0
        BUILD.mkdir(parents=True, exist_ok=True)
        master.pcap = eth.PcapWriter(pcap)

    async def program(env):
        await check_reset_addresses(env, 0)
        await program_port(env)
        await program_address(env, 0, address(0, "udp6"), addresses=False)
    env, link, bound, divider = await slave_setup(dut, 111, near_second(4), "udp6", prepare,
                                                  program)
    master = env.far[0]
    results = await cold_lock(env, bound, divider, name="ipv6_slave_lock")
    if PS_UNCALIBRATED not in results["states"]:
        env.fail(f"port never reported UNCALIBRATED on the way to SLAVE: {results['states']}")

    start_fs, end_fs = await accuracy_run(env, link, results, "UDP/IPv6")
    await check_run_faults(env, results)
    results.update(check_sync_wrap(env, master, start_fs, end_fs))
    results.update(check_second_crossed(env, master, start_fs, end_fs))
    results["ip6_errors"] = await env.regs.read("CNT_RX_IP6_ERR", 0)
    if results["ip6_errors"]:
        env.fail(f"CNT_RX_IP6_ERR reads {results['ip6_errors']} for clean UDP/IPv6 traffic")
    results["frames"] = check_frames(env, master, "Delay_Req to the master")
    check_slave_traffic(env, master)
    master.pcap.close()
    master.pcap = None
    results["packets"] = check_decode(env, master, pcap, "frames to the master")
    results.update(cycles_per_second=env.cycles_per_second(),
                   simulated_cycles=env.cycles() - env.sim_start)
    write_results("ipv6_slave_lock", results)
    assert not env.failures, "; ".join(env.failures[:8])


# Ordinary clock as master

async def master_start(dut, seed, config, name, least_responses=6, least_announces=2,
                       limit=200_000):
    """Program `config`, link up and run until the peer has the given service."""
    env = Env(dut, role="master", seed=seed, link=lock_link(), transport=config.transport)
    peer = env.far[0]
    peer.block_addresses = [config]
    path = BUILD / f"{name}.pcap"
    BUILD.mkdir(parents=True, exist_ok=True)
    peer.pcap = eth.PcapWriter(path)
    await env.start()
    await program_port(env)
    await program_address(env, 0, config)
    await env.commit()
    await anchor_clock(env)
    env.connect(0)
    start = env.cycles()
    while env.cycles() - start < limit:
        await env.wait_cycles(2048)
        await env.read_tod()
        if len(peer.responses) >= least_responses and len(peer.announces) >= least_announces:
            break
    else:
        raise AssertionError(f"{len(peer.responses)} Delay_Resp and {len(peer.announces)} "
                             f"Announce within {limit} cycles of link-up")
    return env, peer, path


def back_to_back(env, far, first_kind, second_kind):
    """Gaps in cycles from /T/ to /S/ of adjacent frames of the two kinds, in either order."""
    clock = env.clock
    spans = {span["sfd_fs"]: span for span in far.frame_spans}
    frames = [(spans[t], kind, seq) for t, _, kind, seq, _ in far.frame_matches]
    pairs = []
    for (a, kind_a, seq_a), (b, kind_b, seq_b) in zip(frames, frames[1:]):
        if {kind_a, kind_b} == {first_kind, second_kind}:
            gap = clock.cycle_of(b["start_fs"]) - clock.cycle_of(a["end_fs"])
            pairs.append(dict(first=(kind_a, seq_a), second=(kind_b, seq_b), gap_cycles=gap,
                              first_bytes=a["length"], second_bytes=b["length"]))
    return pairs


def is_sync(frame, sequence_id):
    message = eth.ptp_payload(frame)[1]
    if message is None:
        return False
    msg = ptp.parse(message)
    return msg.msg_type == ptp.SYNC and msg.sequence_id == sequence_id


@cocotb.test(timeout_time=15, timeout_unit="ms")
async def test_ipv6_master(dut):
    """Every frame of a UDP/IPv6 master decoded by tshark, a Sync with a zero computed
    checksum, and back-to-back Sync and Announce."""
    log_sync = -14
    zero_seq = 3
    config, zero_frame = zero_checksum_address(address(0, "udp6", serial=7, scope=0x2),
                                               zero_seq, log_sync)
    env, peer, path = await master_start(dut, 121, config, "ipv6_master")
    while not any(fu["msg"].sequence_id == zero_seq + 1 for fu in peer.follow_ups):
        await env.wait_cycles(2048)
    await env.wait_cycles(SYNC_CYCLES)
    peer.pcap.close()
    peer.pcap = None
    results = dict(address=config.ip6.hex(), scope=config.scope, zero_checksum_seq=zero_seq)
    if await env.port_state(0) != PS_MASTER:
        env.fail("port not MASTER")
    results["t4_worst_ps"] = check_master_messages(env, peer, "udp6")
    check_free_running_tod(env)
    results["frames"] = check_frames(env, peer, "frames to the peer", least=16)
    results["packets"] = check_decode(env, peer, path, "frames to the peer")

    # every Sync is the model's whole frame, and the one whose computed checksum is zero
    # left with 0xFFFF and the peer took it
    syncs = [(seq, frame) for seq in range(16) for _, frame in peer.frames_in
             if is_sync(frame, seq)]
    wrong = [seq for seq, frame in syncs
             if frame != config.frame(sync_message(seq, log_sync).pack(), True)]
    results["syncs_checked"] = len(syncs)
    if wrong or len(syncs) < zero_seq + 2:
        env.fail(f"Syncs {wrong} of {len(syncs)} are not the model's frames")
    sent = [frame for _, frame in peer.frames_in if is_sync(frame, zero_seq)]
    taken = zero_seq in peer.syncs and any(fu["msg"].sequence_id == zero_seq and fu["sync"]
                                           for fu in peer.follow_ups)
    results["zero_checksum"] = dict(sent=len(sent), field=sent[0][60:62].hex() if sent else None,
                                    taken_by_peer=taken)
    if len(sent) != 1:
        env.fail(f"{len(sent)} Syncs with sequenceId {zero_seq} on the line")
    elif sent[0] != zero_frame:
        env.fail(f"Sync {zero_seq} is not the model's frame with checksum 0xFFFF: "
                 f"{sent[0][54:70].hex()}, model {zero_frame[54:70].hex()}")
    if not taken:
        env.fail(f"the peer did not take Sync {zero_seq} with its Follow_Up")
    if results["packets"]["checksum_ffff"] < 1:
        env.fail("tshark saw no frame with checksum 0xFFFF")

    # Sync and Announce fall due together, so they leave with the MAC's gap between them
    pairs = back_to_back(env, peer, ptp.SYNC, ptp.ANNOUNCE)
    results["sync_announce"] = pairs
    if len(pairs) < len(peer.announces):
        env.fail(f"{len(pairs)} Sync and Announce pairs back to back for {len(peer.announces)} "
                 f"Announce messages")
    wrong = [p for p in pairs if p["gap_cycles"] != MAC_GAP_CYCLES]
    if wrong or not pairs:
        env.fail(f"Sync and Announce not {MAC_GAP_CYCLES} cycles apart from /T/ to /S/: {wrong}")
    results["ip6_errors"] = await env.regs.read("CNT_RX_IP6_ERR", 0)
    if results["ip6_errors"]:
        env.fail(f"CNT_RX_IP6_ERR reads {results['ip6_errors']} for the peer's clean Delay_Req")
    results.update(follow_ups=len(peer.follow_ups), responses=len(peer.responses),
                   announces=len(peer.announces), cycles_per_second=env.cycles_per_second())
    write_results("ipv6_master", results)
    assert not env.failures, "; ".join(env.failures[:8])


# Commits while frames leave

# Where each commit lands, in cycles after the /S/ of the aimed Delay_Resp. The builder
# takes a frame some cycles before its /S/ reaches the line, and the IPv6 source
# address leaves in words 11 to 18.
AIMS = (-12, -8, -6, 4, 18, 40)


async def commit_run(dut, seed, name, configs, aims, codes=None):
    """Start on configs[0], then commit each later one aimed at a frame on the line.

    `codes` gives the TRANSPORT value written for each configuration, where it is not the
    transport's own.
    """
    codes = codes or [None] * len(configs)
    env, peer, path = await master_start(dut, seed, configs[0], name, least_responses=3,
                                         least_announces=1)
    peer.block_addresses = list(configs)
    ticks = []
    for n, config in enumerate(configs[1:]):
        old = configs[n]
        changes_addresses = (old.mac, old.ip, old.ip6, old.scope) != \
            (config.mac, config.ip, config.ip6, config.scope)

        async def write(config=config, changes_addresses=changes_addresses, code=codes[n + 1]):
            await program_address(env, 0, config, addresses=changes_addresses, code=code)
        transport = config.transport if config.transport != old.transport else None
        ticks.append(await aimed_commit(env, peer, write, aims[n % len(aims)], transport))
        await env.wait_cycles(SYNC_CYCLES)
    await env.wait_cycles(SYNC_CYCLES)
    peer.pcap.close()
    peer.pcap = None
    results = dict(configs=[(c.transport, c.mac.hex(), c.ip.hex(), c.ip6.hex(), c.scope)
                            for c in configs], ticks=ticks)
    results["frames"] = check_frames(env, peer, "frames to the peer", least=8 * len(configs))
    phases = check_order(env, peer, ticks, "frames to the peer")
    seen = sorted({phase for _, phase in phases})
    results["configurations_seen"] = seen
    if seen != list(range(len(configs))):
        env.fail(f"frames seen from configurations {seen} of {len(configs)}")
    results["landings"] = landings(env, peer, ticks)
    inside = [land for land in results["landings"] if land is not None]
    results["commits_inside_a_frame"] = len(inside)
    if not inside:
        env.fail(f"no commit landed while a frame was on the line: ticks {ticks}")
    results["t4_worst_ps"] = check_master_messages(env, peer, configs[-1].transport)
    results["packets"] = check_decode(env, peer, path, "frames to the peer")
    results["cycles_per_second"] = env.cycles_per_second()
    return env, results


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ipv6_transport_change(dut):
    """The transport changes at commits in mid-traffic: L2, UDP/IPv6, UDP/IPv4, the reserved
    code 3 (sent as L2), UDP/IPv6 and L2."""
    base = address(0, "l2", serial=3, scope=0x5)
    configs = [base.but(transport=t) for t in ("l2", "udp6", "udp", "l2", "udp6", "l2")]
    codes = [None, None, None, 3, None, None]
    env, results = await commit_run(dut, 131, "ipv6_transport_change", configs, AIMS[1:],
                                    codes)
    back = await env.regs.field("PORT_CTRL", "TRANSPORT", 0)
    results["transport_read_back"] = back
    if back != 0:
        env.fail(f"PORT_CTRL.TRANSPORT reads {back} after the last commit wrote 0")
    write_results("ipv6_transport_change", results)
    assert not env.failures, "; ".join(env.failures[:8])


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_ipv6_address_commits(dut):
    """Source MAC, IPv4 and IPv6 address commits that land while frames leave, on each
    transport."""
    configs = []
    serial = 10
    for transport in ("l2", "udp", "udp6"):
        for _ in range(3 if transport == "l2" else 4):
            serial += 1
            configs.append(address(0, transport, serial=serial,
                                   scope=0x5 if serial % 2 else 0xE))
    env, results = await commit_run(dut, 141, "ipv6_address_commits", configs, AIMS)
    write_results("ipv6_address_commits", results)
    assert not env.failures, "; ".join(env.failures[:8])


# Boundary clock with port 0 on UDP/IPv6 and port 1 on Layer 2

# The UTC offset change is logged about 37 cycles after the loss or the qualifying Announce
# in these runs, so an aim 15 cycles before an Announce starts puts the change well
# inside even a Layer 2 Announce, which is 45 cycles on the line.
LANDING_AIM_CYCLES = -15


def announce_start_fs(far, after_fs=0):
    """Line start of the last Announce the block sent to `far` after `after_fs`, or None."""
    spans = {span["sfd_fs"]: span for span in far.frame_spans}
    starts = [spans[t]["start_fs"] for t, msg in far.messages
              if msg.msg_type == ptp.ANNOUNCE and t >= after_fs and t in spans]
    return starts[-1] if starts else None


async def aim_master_loss(env, master, served, period_fs, announce_cycles):
    """Stop `master` after a last Sync timed so that the block declares it lost (2.5 Sync
    intervals after that Sync) just after an Announce of the other port starts on the line.

    Returns the aimed loss time and the Announce start it was aimed at.
    """
    last = announce_start_fs(served)
    if last is None:
        raise AssertionError("no Announce on the serving port to aim the master loss at")
    sync_words = (len(eth.add_fcs(master.frame_of(master._header(ptp.SYNC, 0)))) + 8) // 2
    timeout_fs = SYNC_CYCLES * 5 // 2 * period_fs
    for _ in range(64):
        now_word = master.next_word or 0
        for k in range(1, 8):
            target_fs = last + k * announce_cycles * period_fs
            loss_fs = target_fs + LANDING_AIM_CYCLES * period_fs
            arrival_fs = loss_fs - timeout_fs
            word = (arrival_fs - master.to_block_fs() - master.phase_fs) // (16 * FS_PER_NS) - sync_words
            if now_word + 200 < word < now_word + SYNC_CYCLES + 200:
                seq = master.sync_seq
                master.next_sync = word
                while seq not in master.sent_syncs:
                    await env.wait_cycles(128)
                master.running = False
                return dict(loss_fs=loss_fs, announce_fs=target_fs, last_sync=seq)
        await env.wait_cycles(1024)
    raise AssertionError("found no Sync slot to aim the master loss at")


def dataset_landing(env, records, far, old, new, what):
    """Cycle of the logged UTC offset change against the nearest Announce to `far`.

    The record carries the time of day of the change, which the anchor turns into a
    clk_ref cycle, since the time of day is never stepped in these runs.
    """
    change = (old << 16) | new
    hits = [r for r in records if r["code"] == 0xB1 and r["data"] == change]
    if not hits:
        env.fail(f"{what}: no UTC offset change from {old} to {new} (0xB1, data {change:#x}) "
                 f"logged: {[hex(r['code']) for r in records]}")
        return None
    clock = env.clock
    cycle0, tod0 = clock.anchor
    cycle = cycle0 + (hits[0]["time_ns"] - tod0) // 16
    spans = {span["sfd_fs"]: span for span in far.frame_spans}
    starts = [clock.cycle_of(spans[t]["start_fs"]) for t, msg in far.messages
              if msg.msg_type == ptp.ANNOUNCE and t in spans]
    if not starts:
        return dict(event_cycle=cycle)
    nearest = min(starts, key=lambda start: abs(cycle - start))
    return dict(event_cycle=cycle, announce_start_cycle=nearest,
                after_announce_start_cycles=cycle - nearest)


def without_pps_errors(figures):
    return {k: v for k, v in figures.items() if k != "pps_errors_ps"}


def check_announce_datasets(env, far, port, datasets, what):
    """Every Announce is wholly one of the datasets: (name, body, flags or None for any)."""
    seen = {}
    for t, msg in far.messages:
        if msg.msg_type != ptp.ANNOUNCE:
            continue
        names = [name for name, body, flags in datasets
                 if msg.announce == body and (flags is None or msg.flags == flags)]
        if not names:
            env.fail(f"{what}: Announce seq {msg.sequence_id} from port {port} is none of the "
                     f"datasets wholly: {msg.announce}, flags {msg.flags:#06x}")
            continue
        seen[names[0]] = seen.get(names[0], 0) + 1
    return seen


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_ipv6_bc_failover(dut):
    """Failover from port 0 on UDP/IPv6 to port 1 on Layer 2 and back, with a master of
    another UTC offset on port 1 and the dataset changes aimed at Announce frames."""
    await bc_failover(dut, ("udp6", "l2"), "ipv6_bc_failover")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_ipv6_bc_failover_udp(dut):
    """The same with port 0 on UDP/IPv4 and port 1 on UDP/IPv6."""
    await bc_failover(dut, ("udp", "udp6"), "ipv6_bc_failover_udp")


async def bc_failover(dut, transports, name):
    env, first, second = failover_env(dut, 151)
    first.transport, second.transport = transports
    second.utc_offset = 36
    configs = [address(port, transport) for port, transport in enumerate(transports)]
    for far, config in zip(env.far, configs):
        far.block_addresses = [config]
    paths = [BUILD / f"{name}_port{port}.pcap" for port in range(2)]
    BUILD.mkdir(parents=True, exist_ok=True)
    for far, path in zip(env.far, paths):
        far.pcap = eth.PcapWriter(path)
    await env.start()
    for port, config in enumerate(configs):
        await program_address(env, port, config, addresses=False)
    results, bound, divider = await bring_up(env, name)
    _, first_read, anchored = await serve_before_failover(env, results)

    # A stops so that its loss lands on an Announce of port 1
    edges = env.clock.edges
    announce_cycles = env.parameters["ANNOUNCE_INTERVAL_RESET"]
    aimed = {}

    async def lose():
        aimed["period_fs"] = (edges[-1] - edges[-1025]) // 1024
        await drain_events(env)
        aimed["loss"] = await aim_master_loss(env, first, second, aimed["period_fs"],
                                              announce_cycles)

    async def lost():
        aim, period_fs = aimed["loss"], aimed["period_fs"]
        started = announce_start_fs(second, aim["announce_fs"] - 200 * period_fs)
        results["loss_aim"] = dict(aim, loss_after_announce_start_cycles=None if started is None
                                   else (aim["loss_fs"] - started) / period_fs)
        results["loss_landing"] = dataset_landing(env, await drain_events(env), second,
                                                  first.utc_offset, second.utc_offset, "failover")
    figures = await failover(env, first_read, lose, 20, lost)
    results.update(step_ps=figures["step_ps"], pps_step_ps=figures["pps_step_ps"],
                   failover_cycles=figures["failover_cycles"],
                   failover_edges=without_pps_errors(figures["failover_edges"]))
    aim, period_fs = aimed["loss"], aimed["period_fs"]
    await serve_after_failover(env, results)

    # A comes back with its second Announce, which qualifies it, aimed at an Announce of port 0
    async def come_back():
        last = announce_start_fs(first)
        a_words = (len(eth.add_fcs(first.frame_of(first._header(ptp.ANNOUNCE, 0)))) + 8) // 2
        now_word = first.next_word or 0
        k = 1
        while True:
            target_fs = last + (k * announce_cycles + LANDING_AIM_CYCLES) * period_fs
            word = (target_fs - first.to_block_fs() - first.phase_fs) // (16 * FS_PER_NS) \
                - a_words - announce_cycles
            if word > now_word + 200:
                break
            k += 1
        await drain_events(env)
        first.running = True
        first.next_announce = word
        first.next_sync = word + 56
        aimed["return_fs"] = target_fs
        results["return_aim"] = dict(second_announce_end_fs=target_fs)
        return announce_cycles // SYNC_CYCLES * k + 40

    async def returned(back):
        target_fs = aimed["return_fs"]
        started = [s for s in (announce_start_fs(first, target_fs - 300 * period_fs),)
                   if s is not None]
        results["return_aim"]["qualified_after_announce_start_cycles"] = \
            (target_fs - started[0]) / period_fs if started else None
        results["return_landing"] = dataset_landing(env, await drain_events(env), first,
                                                    second.utc_offset, first.utc_offset, "return")
    figures = await return_to_first(env, results, first_read, come_back, returned)
    results["return_edges"] = without_pps_errors(figures)
    target_fs = aimed["return_fs"]

    # every message and frame of the whole run
    # A port that leaves MASTER cancels the Follow_Up of a Sync already sent, so each
    # port's run is checked in windows split where it left MASTER, half a Sync interval
    # after the aimed loss or qualification. The last Sync of a window may go without its
    # Follow_Up.
    half = SYNC_CYCLES // 2 * period_fs
    splits = {1: [aim["loss_fs"] + half], 0: [target_fs + half]}
    results["service_whole_run"] = [
        service_windows(env, far, port, [anchored] + splits[port], f"port {port} over the whole run")
        for port, far in enumerate(env.far)]
    own = dict(priority1=128, priority2=128, clock_class=248, accuracy=0xFE, variance=0xFFFF,
               gm_identity=BLOCK_CLOCK_ID, steps_removed=0, time_source=0xA0, utc_offset=37)
    datasets = [("A", parent_dataset(first), MASTER_FLAGS), ("B", parent_dataset(second), MASTER_FLAGS),
                ("own", own, None)]
    results["announce_datasets"] = [check_announce_datasets(env, far, port, datasets, "whole run")
                                    for port, far in enumerate(env.far)]
    results["frames"] = [check_frames(env, far, f"port {port}") for port, far in enumerate(env.far)]
    for far in env.far:
        far.pcap.close()
        far.pcap = None
    results["packets"] = [check_decode(env, far, path, f"port {port}")
                          for port, (far, path) in enumerate(zip(env.far, paths))]
    results["ip6_errors"] = await env.regs.read("CNT_RX_IP6_ERR", 0)
    if results["ip6_errors"]:
        env.fail(f"CNT_RX_IP6_ERR of port 0 reads {results['ip6_errors']} for clean traffic")
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - env.sim_start
    write_results(name, results)
    assert not env.failures, "; ".join(env.failures[:10])

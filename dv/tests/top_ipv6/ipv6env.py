"""Addresses, frame checks and aimed commits for the UDP/IPv6 top-level tests."""

import ipaddress
import sys
from pathlib import Path

from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import now_fs  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.link import BlockAddress, CYCLE_FS  # noqa: E402
from sqmodel.tshark import flatten, frame_flags, ptp_fields, tshark_decode  # noqa: E402

# MAC TX sends six idle cycles after every frame, so back-to-back frames of even length
# have their /S/ six words after the word that holds /T/
MAC_GAP_CYCLES = 6


def address(port, transport, serial=0, scope=None):
    """A configuration of one port: the reset addresses for serial 0, others after it."""
    base = BlockAddress.reset(port, transport)
    if not serial:
        return base if scope is None else base.but(scope=scope)
    mac = bytes([0x02, 0x5A, 0x00, port, serial >> 8, serial & 0xFF])
    ip = bytes([10, 20 + port, serial >> 8, serial & 0xFF])
    ip6 = bytes.fromhex("20010db8") + bytes([0, port, 0, serial & 0xFF]) + \
        bytes.fromhex("0000a5a5") + bytes([0x5A, serial & 0xFF, port, serial & 0xFF])
    return BlockAddress(transport, mac, ip, ip6, base.scope if scope is None else scope)


async def program_address(env, port, config, addresses=True, code=None):
    """Shadow writes of the transport and, with `addresses`, every source address field.

    `code` writes another TRANSPORT value for the same frames (3, which works as 0).
    """
    regs = env.regs
    code = ptp.TRANSPORTS[config.transport] if code is None else code
    await regs.update("PORT_CTRL", port, TRANSPORT=code)
    if not addresses:
        return
    mac = int.from_bytes(config.mac, "big")
    await regs.write("MAC_LO", mac & 0xFFFFFFFF, port)
    await regs.write("MAC_HI", mac >> 32, port)
    await regs.write("IP_ADDR", int.from_bytes(config.ip, "big"), port)
    for n in range(4):
        await regs.write(f"IP6_ADDR_{n}", int.from_bytes(config.ip6[4 * n:4 * n + 4], "big"), port)
    await regs.write("IP6_SCOPE", config.scope, port)


async def check_reset_addresses(env, port):
    """The address registers read their reset values, which the frames must then carry."""
    regs = env.regs
    want = BlockAddress.reset(port)
    got = ((await regs.read("MAC_HI", port)) << 32 | await regs.read("MAC_LO", port)).to_bytes(6, "big")
    got_ip = (await regs.read("IP_ADDR", port)).to_bytes(4, "big")
    got_ip6 = b""
    for n in range(4):
        got_ip6 += (await regs.read(f"IP6_ADDR_{n}", port)).to_bytes(4, "big")
    scope = await regs.read("IP6_SCOPE", port)
    wrong = {name: (a.hex(), b.hex()) for name, a, b in
             (("mac", got, want.mac), ("ip", got_ip, want.ip), ("ip6", got_ip6, want.ip6))
             if a != b}
    if scope != want.scope:
        wrong["scope"] = (scope, want.scope)
    if wrong:
        env.fail(f"port {port} address registers after reset (read, expected): {wrong}")


def checksum_sum(frame):
    """Ones' complement sum of a UDP/IPv6 frame's datagram and pseudo-header, field as zero."""
    udp_length = int.from_bytes(frame[58:60], "big")
    datagram = frame[54:60] + bytes(2) + frame[62:54 + udp_length]
    return eth.ones_complement_sum(eth.udp6_pseudo_header(frame[22:38], frame[38:54], udp_length)
                                   + datagram)


def zero_checksum_address(config, sequence_id, log_sync):
    """The configuration with the last address word chosen so that the block's Sync with
    `sequence_id` has a computed UDP checksum of zero, which goes out as 0xFFFF."""
    sync = sync_message(sequence_id, log_sync)
    trial = config.but(ip6=config.ip6[:14] + bytes(2))
    word = 0xFFFF - checksum_sum(trial.frame(sync.pack(), True))
    chosen = config.but(ip6=config.ip6[:14] + word.to_bytes(2, "big"))
    frame = chosen.frame(sync.pack(), True)
    if checksum_sum(frame) != 0xFFFF or frame[60:62] != b"\xff\xff":
        raise AssertionError(f"no address word gives a zero checksum for Sync {sequence_id}")
    return chosen, frame


def sync_message(sequence_id, log_sync, clock_identity=0x020000FFFE000001, port=1):
    """The block's Sync as the frame engine description gives it."""
    return ptp.Message(ptp.SYNC, sequence_id, clock_identity, port_number=port,
                       flags=ptp.FLAG_TWO_STEP, log_interval=log_sync)


# frames against the model

def check_frames(env, far, what, least=4):
    """Every frame the far end received was the model's frame of a configuration."""
    found = dict(frames=len(far.frame_matches),
                 unmatched=sum(1 for m in far.frame_matches if not m[4]))
    if len(far.frame_matches) < least:
        env.fail(f"{what}: {len(far.frame_matches)} PTP frames from the block, at least {least} "
                 f"expected")
    for _, error in far.errors[:6]:
        env.fail(f"{what}: {error}")
    far.errors.clear()
    return found


def check_order(env, far, ticks, what, latest_old=-4, earliest_new=100):
    """Configurations in force frame by frame, in line order, never going back.

    `ticks` holds the clk_ref cycle of each commit. A frame whose /S/ is on the line
    before a commit's tick, less `latest_old`, was accepted before it and is old. One whose
    /S/ comes `earliest_new` cycles or more after it is new, since no frame waits longer
    than one frame and its gap behind another. Between the two either is right, but
    never a mix.
    """
    clock = env.clock
    spans = {span["sfd_fs"]: span for span in far.frame_spans}
    current = 0
    phases = []
    for sfd_fs, transport, kind, seq, matches in far.frame_matches:
        if not matches:
            continue
        start = clock.cycle_of(spans[sfd_fs]["start_fs"])
        older = sum(1 for tick in ticks if tick + latest_old <= start)
        newer = sum(1 for tick in ticks if tick + earliest_new <= start)
        allowed = [n for n in matches if newer <= n <= older and n >= current]
        if not allowed:
            env.fail(f"{what}: {transport} frame type {kind} seq {seq} at cycle {start} matches "
                     f"configurations {matches}, the commits allow {newer} to {older} and "
                     f"configuration {current} was already seen")
            break
        current = min(allowed)
        phases.append((start, current))
    return phases


def landings(env, far, ticks):
    """For each commit tick, the frame on the line around it: (tick - /S/ cycle, kind)."""
    clock = env.clock
    kinds = {t: k for t, _, k, _, _ in far.frame_matches}
    near = []
    for tick in ticks:
        best = None
        for span in far.frame_spans:
            start = clock.cycle_of(span["start_fs"])
            end = clock.cycle_of(span["end_fs"])
            if start - 16 <= tick <= end:
                best = (tick - start, end - start, kinds.get(span["sfd_fs"]))
                break
        near.append(best)
    return near


def check_decode(env, far, path, what):
    """tshark with checksum validation on every frame the far end received."""
    packets = tshark_decode(path)
    frames = [frame for _, frame in far.frames_in]
    found = dict(packets=len(packets), udp6=0, checksum_ffff=0)
    if len(packets) != len(frames):
        env.fail(f"{what}: tshark read {len(packets)} packets, {len(frames)} were written")
    for n, (layers, frame) in enumerate(zip(packets, frames)):
        flags = frame_flags(layers)
        if flags:
            env.fail(f"{what}: tshark flags packet {n}: {flags}")
        transport, message = eth.ptp_payload(frame)
        fields = ptp_fields(layers)
        if message is None or not fields:
            env.fail(f"{what}: packet {n} is not PTP to the model or to tshark "
                     f"({sorted(fields)[:3]})")
            continue
        msg = ptp.parse(message)
        checks = {"ptp.v2.messagetype": msg.msg_type, "ptp.v2.sequenceid": msg.sequence_id,
                  "ptp.v2.versionptp": 2, "ptp.v2.domainnumber": msg.domain}
        for key, value in checks.items():
            if key not in fields or int(fields[key], 0) != value:
                env.fail(f"{what}: packet {n}: tshark {key} = {fields.get(key)}, model {value}")
        if ("ipv6" in layers) != (transport == "udp6") or ("udp" in layers) == (transport == "l2"):
            env.fail(f"{what}: packet {n}: tshark layers {sorted(layers)} for a {transport} frame")
            continue
        if transport != "udp6":
            continue
        found["udp6"] += 1
        values = flatten(layers)
        ip6 = layers["ipv6"]
        udp = layers["udp"]
        port = "319" if msg.msg_type in ptp.EVENT_TYPES else "320"
        want = {"ipv6.src": str(ipaddress.IPv6Address(frame[22:38])),
                "ipv6.nxt": "17", "ipv6.hlim": "1", "ipv6.plen": str(len(message) + 8),
                "udp.length": str(len(message) + 8), "udp.dstport": port, "udp.srcport": port,
                "udp.checksum.status": "1"}
        got = {key: (ip6 if key.startswith("ipv6") else udp).get(key) for key in want}
        wrong = {key: (got[key], value) for key, value in want.items() if got[key] != value}
        destination = ipaddress.IPv6Address(ip6.get("ipv6.dst", "::"))
        if destination.packed != eth.ipv6_ptp_dst(frame[39] & 0xF):
            wrong["ipv6.dst"] = str(destination)
        calculated = values.get("udp.checksum_calculated", [None])[0]
        if calculated != udp.get("udp.checksum"):
            wrong["udp.checksum_calculated"] = (calculated, udp.get("udp.checksum"))
        if wrong:
            env.fail(f"{what}: packet {n} (type {msg.msg_type} seq {msg.sequence_id}), tshark "
                     f"(got, expected): {wrong}")
        if udp.get("udp.checksum") == "0xffff":
            found["checksum_ffff"] += 1
    return found


# commits aimed at frames on the line

def request_latency(far):
    """Cycles from the word a Delay_Req leaves the far end to the /S/ of its Delay_Resp."""
    spans = {span["sfd_fs"]: span for span in far.frame_spans}
    lags = []
    for sfd_fs, msg in far.messages:
        if msg.msg_type != ptp.DELAY_RESP or msg.sequence_id not in far.request_words:
            continue
        span = spans.get(sfd_fs)
        if span is not None:
            lags.append(span["start_fs"] - far.word_time_fs(far.request_words[msg.sequence_id]))
    lags.sort()
    return lags[len(lags) // 2] if lags else None


async def aimed_commit(env, far, write, offset, transport=None):
    """Shadow writes and a commit that lands `offset` cycles after the /S/ of a Delay_Resp.

    We wait for a PPS edge, predict the next one, and have the far end send an extra
    Delay_Req timed from the latency of the earlier exchanges. Returns the clk_ref cycle
    of the PPS edge at which the commit landed. With `transport`, the far end changes
    to it at that edge.
    """
    latency = request_latency(far)
    if latency is None:
        raise AssertionError("no Delay_Resp yet to time an aimed commit from")
    edges = env.clock.edges
    count = len(env.pps_times)
    while len(env.pps_times) == count:
        await env.wait_cycles(64)
    period_fs = (edges[-1] - edges[-1025]) // 1024
    tick_fs = env.pps_times[-1] + env.parameters["PPS_PERIOD_NS"] // 16 * period_fs
    await write()
    await env.regs.update("CTRL", COMMIT=1)
    word = (tick_fs - offset * period_fs - latency - far.phase_fs) // CYCLE_FS
    far.extra_requests.append(word)
    await Timer(max(1, tick_fs - now_fs()), "fs")
    if transport is not None:
        far.transport = transport
    await env.wait_cycles(200)
    if (await env.status())["COMMIT_PENDING"]:
        env.fail("a commit was still pending one PPS period after it was written")
    landed = [t for t in env.pps_times if abs(t - tick_fs) < 64 * period_fs]
    if not landed:
        raise AssertionError(f"no PPS edge near the predicted one at {tick_fs} fs")
    while not edges or edges[-1] < landed[0]:
        await env.wait_cycles(16)
    return env.clock.cycle_of(landed[0])

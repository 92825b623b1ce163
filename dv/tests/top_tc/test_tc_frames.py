"""Transparent clock: which frames are forwarded, how event frames are corrected, and load."""

import random
import struct
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_bc"))

import tcenv  # noqa: E402
from bcenv import run_scenarios, parent_of, state_of  # noqa: E402
from env import PS_SLAVE, STAGES, STAGE_LOCKED, now_fs  # noqa: E402
from hoststreams import test_frame  # noqa: E402
from sqmodel import eth, pcs, ptp, tc  # noqa: E402
from sqmodel.link import CYCLE_FS, FS_PER_NS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402
from sqmodel.tshark import PAIRING, expert_warnings, flatten  # noqa: E402
from tcframes import (TRANSPORTS, l2, message, pdelay_req, udp4, udp6, wrap,  # noqa: E402
                      zeroing_word)
from tcwatch import Watch, is_host_test_frame  # noqa: E402
from test_top import BUILD, near_second, write_results  # noqa: E402

PS_LISTENING = 4
# injected messages use a domain the block does not serve, so they all go to the host
# and none of them moves the time loop
DOMAIN = 7
# the master announces the block's default dataset, and the block's clockIdentity is
# set below the master's
BLOCK_DATASET = dict(priority1=128, clock_class=248, accuracy=0xFE, variance=0xFFFF,
                     priority2=128)
BLOCK_LOW_ID = 0x001122FFFE000001
# the master's seconds roll over this far into the run, after the other scenarios
ROLLOVER_MS = 5
LINE_RATE_IDLE_WORDS = 5
HOST_FRAME = 1518
# Expert notes on the pairing of messages in a capture, which say nothing of one frame
CAPTURE_NOTES = PAIRING + ("ptp.v2.pdelay_req_without_resp",)


class Cases:
    """Frames of one scenario, with their names, sent from the far ends."""

    def __init__(self, watch):
        self.watch = watch
        self.names = []
        self.seq = 0x4000

    def next_seq(self):
        self.seq += 1
        return self.seq

    def send(self, port, name, frame, fcs=True):
        name = f"p{port}:{name}"
        self.names.append(name)
        return self.watch.send(port, frame, name, fcs)


# checks of one window between two quiet points

def check_window(env, watch, what, since_fs, until_fs, before, after, drops_allowed=False,
                 results=None, host=None):
    """Every forwarded frame of both directions, the counters and, with `host`, m_axis."""
    figures = {}
    for direction in range(2):
        window = watch.match(direction, since_fs, until_fs)
        watch.check_forwarded(window, lambda text: env.fail(f"{what}: {text}"))
        for egress_fs, frame in window.unmatched[:4]:
            env.fail(f"{what}: port {1 - direction} sent a frame that no forwarded frame of port "
                     f"{direction} explains: {len(frame)} bytes {frame[:48].hex()}")
        if window.dropped and not drops_allowed:
            env.fail(f"{what}: {len(window.dropped)} frames from port {direction} not forwarded: "
                     f"{[r.name or r.index for r in window.dropped[:6]]}")
        delta = {name: after[direction][name] - before[direction][name] for name in tc.COUNTERS}
        corrected = [item for item in window.forwarded if item.sent.ingress.correct]
        expected = {tc.FWD: len(window.forwarded), tc.CORRECTED: len(corrected),
                    tc.DROP_SPACE: len(window.dropped) if drops_allowed else 0,
                    tc.DROP_TS: 0, tc.DROP_AGE: 0, tc.DROP_FLUSH: 0}
        wrong = {name: (delta[name], value) for name, value in expected.items()
                 if delta[name] != value}
        if wrong:
            env.fail(f"{what}: direction {direction} counters (read, expected) {wrong}")
        if corrected and after[direction]["TC_RESIDENCE"] != corrected[-1].residence \
                and not corrected[-1].saturated:
            env.fail(f"{what}: TC_RESIDENCE_{direction} reads {after[direction]['TC_RESIDENCE']}, "
                     f"the last correction added {corrected[-1].residence}")
        waits = [(item.egress_fs - item.sent.arrival_fs) // CYCLE_FS for item in window.forwarded]
        gaps = [(b.egress_fs - a.egress_fs) // CYCLE_FS
                for a, b in zip(window.forwarded, window.forwarded[1:])]
        host_frames = sum(since_fs <= t < until_fs and is_host_test_frame(f)
                          for t, f in env.far[1 - direction].frames_in)
        figures[f"direction_{direction}"] = dict(
            expected=len(window.expected), forwarded=len(window.forwarded),
            corrected=len(corrected), dropped=len(window.dropped), counters=delta,
            wait_cycles=[min(waits, default=None), max(waits, default=None)],
            shortest_gap_cycles=min(gaps, default=None), host_frames_on_egress=host_frames)
    check_egress_errors(env, watch, what, since_fs, until_fs)
    check_tshark(env, watch, what, since_fs, until_fs)
    if host is not None:
        figures["host_frames"] = check_host(env, watch, what, since_fs, until_fs, host)
    if results is not None:
        results[what] = figures
    return figures


def check_egress_errors(env, watch, what, since_fs, until_fs):
    """A far end finds fault only with forwarded frames that were malformed on the way in."""
    for port, far in enumerate(env.far):
        allowed = {frame for t, frame in far.frames_in if since_fs <= t < until_fs
                   and malformed_ptp(frame)}
        allowed_times = {t for t, frame in far.frames_in if frame in allowed}
        keep = []
        for when, text in far.errors:
            if since_fs <= when < until_fs and when in allowed_times:
                continue
            keep.append((when, text))
            if since_fs <= when < until_fs:
                env.fail(f"{what}: far end of port {port}: {text}")
        far.errors[:] = keep


def malformed_ptp(frame):
    """A PTP frame that the receiving model cannot read, as the short forwarded frames are."""
    ingress = tc.classify(frame)
    if not ingress.forward:
        return False
    return len(frame) < tc.CORRECT_MIN[ingress.transport] or \
        eth.ptp_payload(frame)[1] is None


def check_tshark(env, watch, what, since_fs, until_fs):
    """tshark, with checksum validation, over every frame the block sent in the window.

    A frame forwarded unchanged with a PTP message shorter than its messageLength is
    malformed for tshark as it was on the way in, so only its checksums count.
    """
    out = []
    for port, far in enumerate(env.far):
        out += [(t, port, frame) for t, frame in far.frames_in if since_fs <= t < until_fs]
    if not out:
        env.fail(f"{what}: the block sent nothing in the window")
        return
    out.sort()
    tag = what.replace(" ", "_")
    layers = watch.decode(BUILD / f"tc_frames_{tag}.pcap", [frame for _, _, frame in out])
    if len(layers) != len(out):
        env.fail(f"{what}: tshark read {len(layers)} packets of {len(out)}")
    for n, ((t, port, frame), packet) in enumerate(zip(out, layers)):
        found = set()
        if not malformed_ptp(frame):
            found = set(expert_warnings(packet, ignore=CAPTURE_NOTES))
        fields = flatten(packet)
        if fields.get("ip.checksum.status", ["2"]) not in (["2"], ["1"]):
            found.add(f"ip.checksum.status {fields.get('ip.checksum.status')}")
        verdict = tc.classify(frame)
        if verdict.forward and verdict.transport in tc.CHECKSUM_OFFSET:
            checksum = struct.unpack_from(">H", frame, tc.CHECKSUM_OFFSET[verdict.transport])[0]
            status = fields.get("udp.checksum.status", [])
            if checksum and status != ["1"]:
                found.add(f"udp.checksum.status {status} for checksum {checksum:#06x}")
            if not checksum and status != ["3"]:
                found.add(f"udp.checksum.status {status} for an absent checksum")
        if found:
            env.fail(f"{what}: tshark on packet {n} (port {port}, {len(frame)} bytes): "
                     f"{sorted(found)}")


def check_host(env, watch, what, since_fs, until_fs, host):
    """The host decision of every frame a far end sent in the window is the model's.

    `host` holds the transports of the ports, the domain and the frames of m_axis.
    """
    transport, domain, host_rx = host
    counts = []
    for port in range(2):
        expected = [r.frame for r in watch.sent[port] if since_fs <= r.plane_fs < until_fs
                    and r.clean and not ptp.receive(r.frame, transport[port], domain).handled]
        got = [frame for t, dest, frame in host_rx if since_fs <= t < until_fs
               and dest == port]
        counts.append(len(got))
        if not expected:
            env.fail(f"{what}: no frame from port {port} for the host in the window")
        if got != expected:
            names = {r.frame: r.name for r in watch.sent[port]}
            env.fail(f"{what}: m_axis from port {port}: "
                     f"{[names.get(f, len(f)) for f in got]}, expected "
                     f"{[names.get(f, len(f)) for f in expected]}")
    return counts


async def window(env, watch, what, inject, results, drops_allowed=False, host=None):
    """Quiet point, `inject()`, quiet point, then every check of the window."""
    since = await watch.quiet()
    before = await watch.counters()
    await inject()
    until = await watch.quiet()
    after = await watch.counters()
    return check_window(env, watch, what, since, until, before, after, drops_allowed,
                        results, host)


def expect(env, watch, what, names, forwarded):
    """Each named frame was (or was not) forwarded, whatever else the window held."""
    for name in names:
        record = watch.by_name(name)
        if record is None:
            env.fail(f"{what}: {name} never left its far end")
        elif record.ingress.forward != forwarded:
            env.fail(f"{what}: the model {'refuses' if forwarded else 'forwards'} {name} "
                     f"({record.ingress.reason}), the case is built wrong")


# scenarios

async def equal_datasets(env, watch, results):
    """Equal datasets, the block's clockIdentity lower: it locks on port 0 and forwards."""
    state = await state_of(env)
    parent = await parent_of(env, 0)
    results["equal_datasets"] = dict(stage=STAGES.get(state["stage"]), ports=state["ports"],
                                     recovery=state["recovery"], parent=hex(parent))
    if state["stage"] != STAGE_LOCKED or state["recovery"] != 0 or \
            state["ports"][0] != PS_SLAVE:
        env.fail(f"not LOCKED with port 0 SLAVE: {results['equal_datasets']}")
    if state["ports"][1] != PS_LISTENING:
        env.fail(f"port 1 in state {state['ports'][1]}, it hears no master so must be LISTENING")
    if parent != tcenv.MASTER_ID:
        env.fail(f"port 0 parent {parent:#x}, expected the master {tcenv.MASTER_ID:#x}")
    for port, far in enumerate(env.far):
        own = [frame for _, frame in far.frames_in if bytes(frame[6:12]) in watch.block_macs]
        kinds = {eth.ptp_payload(frame)[1][0] & 0x0F for frame in own
                 if eth.ptp_payload(frame)[1] is not None}
        if kinds - {ptp.DELAY_REQ}:
            env.fail(f"the block sent messages of types {sorted(kinds)} of its own on port {port}")

    async def nothing():
        await env.wait_cycles(2 * tcenv.SYNC_CYCLES)

    figures = await window(env, watch, "equal_datasets_forwarding", nothing, results)
    if figures["direction_0"]["corrected"] < 2:
        env.fail(f"only {figures['direction_0']['corrected']} of the master's Syncs forwarded "
                 "to port 1")


def not_forwarded_cases(cases, port):
    """The frames the rules refuse, and those with a header but no whole message."""
    seq = cases.next_seq
    sync = lambda **kw: message(ptp.SYNC, seq(), DOMAIN, **kw)  # noqa: E731
    refused = []

    def no(name, frame, fcs=True):
        cases.send(port, name, frame, fcs)
        refused.append(f"p{port}:{name}")

    # peer-delay groups of the three transports
    no("pdelay_l2", l2(pdelay_req(seq(), DOMAIN), dst=tc.PEER_L2_DST))
    no("pdelay_udp", udp4(pdelay_req(seq(), DOMAIN), dst_ip=tc.PEER_IPV4_DST,
                          dst_mac=tc.PEER_IPV4_DST_MAC))
    no("pdelay_udp6", udp6(pdelay_req(seq(), DOMAIN) + bytes(2), dst_ip6=tc.PEER_IPV6_DST,
                           dst_mac=tc.PEER_IPV6_DST_MAC))
    # unicast, by MAC and by IP address
    block_mac = bytes([0x02, 0, 0, 0, 0, port + 1])
    no("unicast_l2", l2(sync(), dst=block_mac))
    no("unicast_udp", udp4(sync(), dst_ip=bytes([192, 168, 0, port + 1]), dst_mac=block_mac))
    no("unicast_ip_udp", udp4(sync(), dst_ip=bytes([192, 168, 0, port + 1])))
    no("unicast_udp6", udp6(sync() + bytes(2), dst_ip6=bytes.fromhex(
        "fe800000000000000000000000000001")))
    # clean PTP to the primary group but a bad CRC, or one byte over MAX_FRAME_LEN
    bad = eth.add_fcs(l2(sync()))
    no("bad_crc", bad[:-1] + bytes([bad[-1] ^ 0x5A]), fcs=False)
    no("over_length", l2(message(ptp.ANNOUNCE, seq(), DOMAIN, extra=bytes(1519 - 78))))
    # not PTP, or PTP of another version
    no("not_ptp_l2", l2(bytes(46), ethertype=0x88B5))
    no("not_ptp_udp", udp4(sync(), port=123))
    no("not_ptp_udp6", udp6(sync() + bytes(2), port=123))
    no("version_1", l2(sync(version=1)))
    no("version_3_udp", udp4(sync(version=3)))
    # UDP/IPv6 Syncs that end before the common header: 64, 77 and 99 bytes with the FCS
    for size in (64, 77, 99):
        no(f"short_sync_udp6_{size}", udp6(sync() + bytes(2))[:size - 4])
    no("short_sync_udp_79", udp4(sync())[:79 - 4])
    return refused


def header_only_cases(cases, port):
    """Syncs that hold the common header but not the 44-byte message: forwarded unchanged."""
    names = []
    for transport, size in (("udp6", 96), ("udp6", 105), ("udp", 76), ("udp", 85)):
        payload = message(ptp.SYNC, cases.next_seq(), DOMAIN, correction=0x12345)
        payload = payload[:size - tc.PTP_OFFSET[TRANSPORTS[transport]]]
        name = f"header_only_{transport}_{size}"
        cases.send(port, name, wrap(transport, payload))
        names.append(f"p{port}:{name}")
    return names


def forwarded_cases(cases, port):
    """Reference frames of every transport, forwarded and some corrected."""
    seq = cases.next_seq
    names = []

    def yes(name, frame):
        cases.send(port, name, frame)
        names.append(f"p{port}:{name}")

    yes("sync_l2", l2(message(ptp.SYNC, seq(), DOMAIN, correction=1000 << 16)))
    yes("sync_udp", udp4(message(ptp.SYNC, seq(), DOMAIN, correction=77)))
    yes("sync_udp_no_checksum", udp4(message(ptp.SYNC, seq(), DOMAIN, correction=5 << 16),
                                     checksum=False))
    yes("sync_udp6", udp6(message(ptp.SYNC, seq(), DOMAIN, correction=3 << 16) + bytes(2)))
    yes("sync_udp6_scope_2", udp6(message(ptp.SYNC, seq(), DOMAIN) + bytes(2),
                                  dst_ip6=eth.ipv6_ptp_dst(2)))
    yes("sync_udp6_scope_5", udp6(message(ptp.SYNC, seq(), DOMAIN) + bytes(2),
                                  dst_ip6=eth.ipv6_ptp_dst(5)))
    yes("follow_up_l2", l2(message(ptp.FOLLOW_UP, seq(), DOMAIN, correction=99 << 16)))
    yes("follow_up_udp", udp4(message(ptp.FOLLOW_UP, seq(), DOMAIN), port=eth.UDP_GENERAL))
    yes("pdelay_req_primary_l2", l2(pdelay_req(seq(), DOMAIN)))
    yes("max_length_l2", l2(message(ptp.ANNOUNCE, seq(), DOMAIN, extra=bytes(1518 - 78))))
    yes("sync_udp_event_on_320", udp4(message(ptp.SYNC, seq(), DOMAIN), port=eth.UDP_GENERAL))
    yes("sync_udp6_longer", udp6(message(ptp.SYNC, seq(), DOMAIN) + bytes(40)))
    return names


async def rules(env, watch, results, host):
    """Frames that must not be forwarded, frames forwarded unchanged, and references."""
    cases = Cases(watch)
    names = {}

    async def inject():
        for port in range(2):
            names.setdefault("refused", []).extend(not_forwarded_cases(cases, port))
            names.setdefault("header_only", []).extend(header_only_cases(cases, port))
            names.setdefault("forwarded", []).extend(forwarded_cases(cases, port))

    await window(env, watch, "rules", inject, results, host=host)
    expect(env, watch, "rules", names["refused"], False)
    expect(env, watch, "rules", names["header_only"] + names["forwarded"], True)
    for name in names["header_only"]:
        record = watch.by_name(name)
        if record is not None and record.ingress.correct:
            env.fail(f"rules: the model would correct {name}, the case is built wrong")
    left = {frame for far in env.far for _, frame in far.frames_in}
    for name in names["refused"]:
        record = watch.by_name(name)
        if record is not None and record.frame in left:
            env.fail(f"rules: {name} left the block")
    for name in names["header_only"]:
        record = watch.by_name(name)
        if record is not None and record.frame not in left:
            env.fail(f"rules: {name} did not leave the block unchanged")


async def checksums(env, watch, results):
    """UDP checksums that come out 0x0000 after the update, and an absent IPv4 checksum.

    A correctionField close below 0x7FFF_FFFF_FFFF_FFFF saturates with any residence
    above 16 ns, so the new correctionField is known before the frame is sent and the
    frame can be built so that the updated checksum comes out 0x0000.
    """
    cases = Cases(watch)
    old = 0x7FFF_FFFF_FFF0_1234
    built = {}

    async def inject():
        for port in range(2):
            for transport in ("udp", "udp6"):
                code = TRANSPORTS[transport]
                payload = message(ptp.SYNC, cases.next_seq(), DOMAIN, correction=old)
                # the word made up is the trailer over IPv6 and the sequenceId over IPv4
                if transport == "udp6":
                    frame, at = udp6(payload + bytes(2)), tc.PTP_OFFSET[code] + 44
                else:
                    frame, at = udp4(payload), tc.PTP_OFFSET[code] + 30
                frame = zeroing_word(frame, transport, at, tc.CORRECTION_MAX)
                checksum = struct.unpack_from(">H", frame, tc.CHECKSUM_OFFSET[code])[0]
                out = tc.corrected(frame, code, 1 << 30)
                updated = struct.unpack_from(">H", out, tc.CHECKSUM_OFFSET[code])[0]
                if checksum in (0, 0xFFFF) or updated != 0xFFFF or \
                        tc.update_checksum(checksum, old, tc.CORRECTION_MAX) != 0xFFFF:
                    env.fail(f"checksums: case {transport} built wrong, checksum {checksum:#06x}")
                name = f"zero_after_update_{transport}"
                cases.send(port, name, frame)
                built[f"p{port}:{name}"] = checksum
            cases.send(port, "ipv4_no_checksum",
                       udp4(message(ptp.SYNC, cases.next_seq(), DOMAIN, correction=-(3 << 16)),
                            checksum=False))
            cases.send(port, "ipv4_no_checksum_delay_req",
                       udp4(message(ptp.DELAY_REQ, cases.next_seq(), DOMAIN), checksum=False))

    await window(env, watch, "checksums", inject, results)
    out = outputs(env, watch)
    for name in cases.names:
        record = watch.by_name(name)
        frame = out.get(name)
        if frame is None:
            env.fail(f"checksums: {name} not forwarded")
            continue
        code = record.ingress.transport
        checksum = struct.unpack_from(">H", frame, tc.CHECKSUM_OFFSET[code])[0]
        if name in built:
            if checksum != 0xFFFF or tc.read_correction(frame, code) != tc.CORRECTION_MAX:
                env.fail(f"checksums: {name} left with checksum {checksum:#06x} and "
                         f"correctionField {tc.read_correction(frame, code):#x}, expected 0xffff "
                         "and 0x7fffffffffffffff")
        elif checksum != 0:
            env.fail(f"checksums: {name} arrived without a checksum and left with {checksum:#06x}")
    results["checksums_in"] = {name: hex(value) for name, value in built.items()}


def outputs(env, watch):
    """Name of each injected frame to the frame it left as, matched in order per direction."""
    found = {}
    for direction in range(2):
        window = watch.match(direction, 0, 1 << 80)
        for item in window.forwarded:
            if item.sent.name:
                found[item.sent.name] = item.frame
    return found


async def corrections(env, watch, results):
    """Negative and saturating correctionFields over every transport, both directions."""
    cases = Cases(watch)
    values = {"negative": -(123_456_789 << 16) - 0x4321, "minus_one": -1,
              "most_negative": -(1 << 63), "saturates": 0x7FFF_FFFF_FFFF_0000,
              "at_maximum": tc.CORRECTION_MAX, "below_maximum": 0x7FFF_FFFF_0000_0000}

    async def inject():
        for port in range(2):
            for label, value in values.items():
                for transport in ("l2", "udp", "udp6"):
                    kind = ptp.DELAY_REQ if label == "minus_one" else ptp.SYNC
                    payload = message(kind, cases.next_seq(), DOMAIN, correction=value)
                    if transport == "udp6":
                        payload += bytes(2)
                    cases.send(port, f"{label}_{transport}", wrap(transport, payload))

    await window(env, watch, "corrections", inject, results)
    out = outputs(env, watch)
    for name in cases.names:
        record = watch.by_name(name)
        frame = out.get(name)
        if frame is None:
            env.fail(f"corrections: {name} not forwarded")
            continue
        code = record.ingress.transport
        new = tc.read_correction(frame, code)
        old = tc.read_correction(record.frame, code)
        if ("saturates" in name or "at_maximum" in name) and new != tc.CORRECTION_MAX:
            env.fail(f"corrections: {name} left with {new:#x}, it must saturate")
        if ("negative" in name or "minus_one" in name) and not old < new < old + (1 << 40):
            env.fail(f"corrections: {name} went from {old} to {new}")
        if "below_maximum" in name and not old < new < tc.CORRECTION_MAX:
            env.fail(f"corrections: {name} went from {old:#x} to {new:#x}")


async def rollover(env, watch, results):
    """A Sync in each direction whose residence holds the second boundary of the time."""
    epoch = env.master_epoch_fs
    second_fs = NS_PER_SEC * FS_PER_NS
    boundary = -(-epoch // second_fs) * second_fs - epoch
    lead_fs = 6_000 * FS_PER_NS
    if now_fs() > boundary - 4 * tcenv.SYNC_CYCLES * CYCLE_FS:
        raise AssertionError(f"the second boundary at {boundary / 1e12:.4f} ms is too close "
                             f"or past (now {now_fs() / 1e12:.4f} ms), the scenarios before "
                             "took longer than planned")
    cases = Cases(watch)
    sizes = {0: ("l2", 1200), 1: ("udp6", 1100)}

    async def inject():
        while now_fs() < boundary - lead_fs - 64 * CYCLE_FS:
            await env.wait_cycles(max(32, (boundary - lead_fs - now_fs()) // CYCLE_FS - 48))
        for port, (transport, size) in sizes.items():
            payload = message(ptp.SYNC, cases.next_seq(), DOMAIN, correction=0x1234)
            payload += bytes(size - tc.PTP_OFFSET[TRANSPORTS[transport]] - len(payload))
            cases.send(port, f"rollover_{transport}", wrap(transport, payload))

    await window(env, watch, "rollover", inject, results)
    out = outputs(env, watch)
    figures = {}
    for name in cases.names:
        record = watch.by_name(name)
        egress = next((item for d in range(2) for item in watch.match(d, 0, 1 << 80).forwarded
                       if item.sent is record), None)
        if egress is None:
            env.fail(f"rollover: {name} not forwarded")
            continue
        ingress_ns = (epoch + record.arrival_fs) // FS_PER_NS
        egress_ns = (epoch + egress.egress_fs) // FS_PER_NS
        code = record.ingress.transport
        added = tc.read_correction(egress.frame, code) - tc.read_correction(record.frame, code)
        figures[name] = dict(ingress_ns=ingress_ns % NS_PER_SEC, egress_ns=egress_ns % NS_PER_SEC,
                             residence_ns=added / FRAC)
        before = NS_PER_SEC - ingress_ns % NS_PER_SEC
        if ingress_ns // NS_PER_SEC == egress_ns // NS_PER_SEC or before < 200 or \
                egress_ns % NS_PER_SEC < 200:
            env.fail(f"rollover: {name} did not hold the second boundary well inside its "
                     f"residence: {figures[name]}")
        if out.get(name) is None:
            env.fail(f"rollover: {name} missing")
    results["rollover_times"] = figures


# load

class HostLoad:
    """Back-to-back maximum-length host frames on s_axis, alternating between the ports."""

    def __init__(self, env, rng, first_number):
        self.env = env
        self.rng = rng
        self.first_number = first_number
        self.running = False
        self.sent = [[], []]
        self.task = None
        self.since_fs = None

    def start(self):
        self.running = True
        self.since_fs = now_fs()
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task

    async def _run(self):
        dut = self.env.dut
        clk = dut.clk_ref
        number = 0
        while self.running:
            port = number & 1
            frame = test_frame(self.rng, HOST_FRAME, port, self.first_number + number)
            number += 1
            beats = [frame[i:i + 4] for i in range(0, len(frame), 4)]
            for n, beat in enumerate(beats):
                dut.s_axis_tdata.value = int.from_bytes(beat.ljust(4, b"\0"), "little")
                dut.s_axis_tkeep.value = (1 << len(beat)) - 1
                dut.s_axis_tlast.value = int(n == len(beats) - 1)
                dut.s_axis_tdest.value = port
                dut.s_axis_tvalid.value = 1
                while True:
                    await ReadOnly()
                    ready = dut.s_axis_tready.value == 1
                    await RisingEdge(clk)
                    if ready:
                        break
            self.sent[port].append(frame)
        dut.s_axis_tvalid.value = 0

    def check(self, env, what):
        """Host frames on each line are whole and in the order sent; some may be dropped."""
        for port, far in enumerate(env.far):
            got = [frame for t, frame in far.frames_in
                   if t >= self.since_fs and is_host_test_frame(frame)]
            position = 0
            for frame in got:
                try:
                    position = self.sent[port].index(frame, position) + 1
                except ValueError:
                    env.fail(f"{what}: port {port} sent a host frame that is not the next sent "
                             f"to it: {frame[:20].hex()}")
                    break
            if not got:
                env.fail(f"{what}: no host frame left port {port}")


def line_rate(on):
    """Far ends send at exactly line rate (12 bytes of gap, /T/R/ included) or as before."""
    pcs.IDLE_WORDS_MIN = LINE_RATE_IDLE_WORDS if on else 6


def minimum_frame(cases, port, kind):
    payload = message(kind, cases.next_seq(), DOMAIN, correction=cases.seq << 8)
    return l2(payload)


def host_spans(far):
    """Line spans of the host frames a far end received, oldest first."""
    host = {t for t, frame in far.frames_in if is_host_test_frame(frame)}
    return [span for span in far.frame_spans if span["sfd_fs"] in host]


def host_busy(env, port, since_fs, until_fs):
    """Cycles of [since, until) in which a host frame was on the line of `port`."""
    busy = 0
    for span in host_spans(env.far[port]):
        start, end = max(span["start_fs"], since_fs), min(span["end_fs"], until_fs)
        busy += max(0, end - start)
    return busy // CYCLE_FS


# A host frame takes 771 cycles from start to start. A stream that is to meet a whole
# host frame starts to arrive 20 cycles after the host frame has started on the line,
# when MAC TX has surely selected it, and while the model master is silent, so that no
# frame of its own changes the order at the egress.
HOST_CYCLES = 771
AFTER_HOST_START_CYCLES = 20


async def master_silent(env, watch, cycles):
    """Wait until the model master will send nothing for `cycles` and has nothing queued."""
    while not (watch.master_clear(margin_words=cycles, after_sync_words=1400)
               and not any(far.tx.busy() or far.pending for far in env.far)):
        await env.wait_cycles(16)


def stream_start(env, port):
    """Far-end time of the first SFD of a stream into `port`, so that it reaches the block
    just after a host frame has started on the other port."""
    host = host_spans(env.far[1 - port])
    if not host:
        return now_fs()
    start = host[-1]["end_fs"] + 6 * CYCLE_FS
    margin = now_fs() + 100 * CYCLE_FS
    target = start + AFTER_HOST_START_CYCLES * CYCLE_FS - env.far[port].to_block_fs()
    while target < margin:
        target += HOST_CYCLES * CYCLE_FS
    return target


def held_peak(forwarded):
    """Most frames of a group that had arrived and not yet left, seen at each departure."""
    arrivals = sorted(item.sent.arrival_fs for item in forwarded)
    peak = 0
    for left, item in enumerate(sorted(forwarded, key=lambda i: i.egress_fs)):
        peak = max(peak, sum(t <= item.egress_fs for t in arrivals) - left)
    return peak


async def burst(env, watch, results, rounds=3):
    """19 minimum frames at line rate into each port while the other port sends a
    maximum-length host frame: every one is held and forwarded in order."""
    load = HostLoad(env, random.Random(77), 20_000)
    cases = Cases(watch)
    # Delay_Req only into port 0, because the model master answers every one it gets
    kinds = [(ptp.SYNC, ptp.FOLLOW_UP, ptp.DELAY_REQ), (ptp.SYNC, ptp.FOLLOW_UP)]
    figures = []

    async def inject():
        line_rate(True)
        load.start()
        await env.wait_cycles(3000)
        for round_ in range(rounds):
            await master_silent(env, watch, 2400)
            target = [stream_start(env, port) for port in range(2)]
            for port in range(2):
                frames = [minimum_frame(cases, port, kinds[port][n % len(kinds[port])])
                          for n in range(19)]
                for n, frame in enumerate(frames):
                    name = f"p{port}:burst{round_}_{n}"
                    cases.names.append(name)
                    wire = eth.add_fcs(frame)
                    watch.name(port, wire, name)
                    env.far[port].pending.append((target[port], frame, ("tcx", name)))
            await env.wait_cycles(3 * 771 + 19 * 42 + 400)
        await load.stop()
        line_rate(False)

    try:
        figures = await window(env, watch, "burst", inject, results)
    finally:
        line_rate(False)
    load.check(env, "burst")
    for port in range(2):
        records = [r for r in watch.sent[port] if r.name and "burst" in r.name]
        for round_ in range(rounds):
            group = [r for r in records if f"burst{round_}_" in r.name]
            if len(group) != 19:
                env.fail(f"burst: round {round_} from port {port} sent {len(group)} frames")
                continue
            span = (group[-1].plane_fs - group[0].plane_fs) // CYCLE_FS
            busy = host_busy(env, 1 - port, group[0].arrival_fs, group[-1].arrival_fs)
            first = group[0].arrival_fs

            def cycle(t):
                return (t - first) // CYCLE_FS

            near = [(cycle(h["start_fs"]), cycle(h["end_fs"]))
                    for h in host_spans(env.far[1 - port])
                    if abs(h["start_fs"] - first) < 2000 * CYCLE_FS]
            out = [item for item in watch.match(port, 0, 1 << 80).forwarded if item.sent in group]
            left = [cycle(item.egress_fs) for item in out if item.sent in (group[0], group[-1])]
            results.setdefault("burst_rounds", []).append(dict(
                port=port, round=round_, span_cycles=span, host_busy_cycles=busy,
                host_frames=near, first_last_left=left, held_peak=held_peak(out)))
            # a frame of the model master may fall between two of the burst
            if span > 18 * 42 + 3 * 45:
                env.fail(f"burst: round {round_} from port {port} took {span} cycles, "
                         "not line rate")
    # the scenario itself: some burst of each direction met a whole host frame
    for port in range(2):
        if not any(r["host_busy_cycles"] > 600 and r["held_peak"] >= 18
                   for r in results.get("burst_rounds", []) if r["port"] == port):
            env.fail(f"burst: no burst into port {port} had 18 frames held behind a host frame")
    return figures


async def overload(env, watch, results, intervals=24):
    """Line-rate frames into both ports for many Sync intervals while the host keeps both
    egress ports busy: each frame is forwarded whole and in order or dropped whole and
    counted in CNT_TC_DROP_SPACE.

    Each stream starts just after a host frame has started on its egress port, so the
    host frame leaves about 17 frames stored, and from then on the stream arrives as
    fast as the egress can send. Port 0 also sends the block's own Delay_Req once per
    Sync interval, ahead of forwarded frames, so the buffer towards port 0 gains a frame
    per interval, holds 32 frames at most and must drop within 24 intervals.
    """
    load = HostLoad(env, random.Random(78), 40_000)
    cases = Cases(watch)
    # Delay_Req only into port 0, because the model master answers every one it gets
    kinds = [(ptp.SYNC, ptp.FOLLOW_UP, ptp.DELAY_REQ, ptp.ANNOUNCE),
             (ptp.SYNC, ptp.FOLLOW_UP, ptp.ANNOUNCE)]
    feeding = [True]

    async def feed(port, start_fs):
        far = env.far[port]
        number = 0
        while now_fs() < start_fs:
            await env.wait_cycles(8)
        while feeding[0]:
            while len(far.tx.frames) < 3:
                kind = kinds[port][number % len(kinds[port])]
                watch.send(port, minimum_frame(cases, port, kind), f"p{port}:overload_{number}")
                number += 1
            await env.wait_cycles(24)

    async def inject():
        line_rate(True)
        load.start()
        await env.wait_cycles(3000)
        await master_silent(env, watch, 1000)
        starts = [stream_start(env, port) for port in range(2)]
        tasks = [cocotb.start_soon(feed(port, starts[port])) for port in range(2)]
        await env.wait_cycles(intervals * tcenv.SYNC_CYCLES)
        feeding[0] = False
        for task in tasks:
            await task
        await load.stop()
        line_rate(False)

    await tcenv.drain_events(env)
    await env.regs.write("IRQ_STATUS", 1 << 8)
    try:
        figures = await window(env, watch, "overload", inject, results, drops_allowed=True)
    finally:
        line_rate(False)
    load.check(env, "overload")
    results["overload_host_frames"] = [len(sent) for sent in load.sent]
    dropped = [figures[f"direction_{d}"]["dropped"] for d in range(2)]
    if not dropped[1]:
        env.fail("overload: nothing dropped towards port 0, whose own Delay_Req must fill "
                 "the buffer")
    irq = await env.regs.field("IRQ_STATUS", "TC_DROP")
    if irq != bool(sum(dropped)):
        env.fail(f"overload: IRQ_STATUS.TC_DROP reads {irq} after {dropped} drops")
    records = await tcenv.drain_events(env)
    results["overload_events"] = [hex(r["code"]) for r in records]
    if tcenv.fault_records(records):
        env.fail(f"overload: fault events {[hex(r['code']) for r in tcenv.fault_records(records)]}")
    return figures


# shortest spacing on the line

GAP_FRAMES = 48


def gap_frame(cases, n):
    """Frame n of the shortest-gap burst: every transport, event and general messages,
    and odd lengths so that the end of packet falls in either lane.

    The odd lengths come from an Ethernet trailer of one byte after the datagram, or of
    three after a Layer 2 message, which tshark leaves alone. It reads four or more
    bytes after a Layer 2 message as a TLV.
    """
    seq = cases.next_seq()
    kind = (ptp.SYNC, ptp.FOLLOW_UP, ptp.SYNC, ptp.SYNC, ptp.DELAY_REQ, ptp.SYNC, ptp.SYNC,
            ptp.FOLLOW_UP)[n % 8]
    payload = message(kind, seq, DOMAIN, correction=seq << 12)
    if n % 8 in (3, 5):
        return udp4(payload) + bytes(n % 8 == 5)
    if n % 8 == 6:
        return udp6(payload + bytes(2)) + bytes(1)
    return l2(payload) + bytes(3 if n % 8 in (1, 7) else 0)


def words_per_frame(wire, preamble=0, idle_words=1):
    """Words from one SFD to the next for a frame (with FCS) sent back to back: /S/, the
    preamble, the SFD, the frame, /T/ /R/ made even, then the idle words."""
    groups = 1 + preamble + 1 + len(wire) + 2
    return (groups + 1) // 2 + idle_words


async def shortest_gap(env, watch, results):
    """A burst into port 0 at the shortest spacing its PCS and MAC RX take: the end of
    packet, one idle ordered set, and the next /S/ followed at once by the SFD, so the
    preamble is the one octet that /S/ stands for. Every frame is forwarded whole and in
    order."""
    tx = env.far[0].tx
    cases = Cases(watch)

    async def inject():
        await master_silent(env, watch, GAP_FRAMES * 42)
        tx.preamble, tx.min_idle_words = 0, 1
        try:
            for n in range(GAP_FRAMES):
                cases.send(0, f"gap_{n}", gap_frame(cases, n))
            while tx.busy():
                await env.wait_cycles(32)
        finally:
            tx.preamble, tx.min_idle_words = 6, None

    try:
        figures = await window(env, watch, "shortest_gap", inject, results)
    finally:
        tx.preamble, tx.min_idle_words = 6, None
    records = [r for r in watch.sent[0] if r.name and ":gap_" in r.name]
    if len(records) != GAP_FRAMES:
        env.fail(f"shortest gap: {len(records)} of {GAP_FRAMES} frames sent")
        return
    first, last = watch.sent[0].index(records[0]), watch.sent[0].index(records[-1])
    spacing = []
    for a, b in zip(watch.sent[0][first:last], watch.sent[0][first + 1:last + 1]):
        words = (b.plane_fs - a.plane_fs) // CYCLE_FS
        spacing.append(words)
        if words != words_per_frame(a.wire):
            env.fail(f"shortest gap: {a.name or a.index} and {b.name or b.index} came "
                     f"{words} words apart, the shortest spacing is {words_per_frame(a.wire)}")
    out = [item for item in watch.match(0, 0, 1 << 80).forwarded if item.sent in records]
    order = [records.index(item.sent) for item in out]
    if order != list(range(GAP_FRAMES)):
        env.fail(f"shortest gap: forwarded {len(out)} of {GAP_FRAMES}, in the order "
                 f"{order[:12]}")
    results["shortest_gap_spacing_words"] = sorted(set(spacing))
    results["shortest_gap_held_peak"] = held_peak(out)
    return figures


async def residence_statistics(env, watch, results):
    """Residence error of every corrected frame of the run, per ingress port."""
    state = await state_of(env)
    if state["stage"] != STAGE_LOCKED or state["recovery"] != 0:
        env.fail(f"not LOCKED on port 0 at the end of the run: {STAGES.get(state['stage'])}")
    figures = watch.residence_statistics(env.fail)
    results["residence_by_ingress_port"] = figures
    env.dut._log.info(f"residence error by ingress port over the run: {figures}")


# the simulation

@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_tc_frames_group(dut):
    """Forwarding rules, corrections, load and a second rollover on one lock in
    transparent mode.

    The master on port 0 announces the block's default dataset and the block's
    clockIdentity is set below the master's, so as a boundary clock the block's own
    dataset would win.
    """
    bench = tcenv.TcBench(dut, seed=20262, transport="l2", master_port=0)
    env = bench.env
    env.master_epoch_fs = near_second(ROLLOVER_MS)
    for far in env.far:
        far.epoch_fs = env.master_epoch_fs
    bench.master.announce_fields = dict(BLOCK_DATASET)
    watch = Watch(env)
    await bench.start()
    await env.regs.write("CLOCK_ID_LO", BLOCK_LOW_ID & 0xFFFFFFFF)
    await env.regs.write("CLOCK_ID_HI", BLOCK_LOW_ID >> 32)
    await env.commit()
    await watch.read_setup()
    host = ([ptp.transport_name(await env.regs.field("PORT_CTRL", "TRANSPORT", port))
             for port in range(2)], await env.regs.field("DS_VARIANCE", "DOMAIN"),
            bench.host_frames)
    results = dict(lock=await bench.lock())
    try:
        await run_scenarios(env, [
            ("test_tc_equal_datasets", lambda: equal_datasets(env, watch, results)),
            ("test_tc_not_forwarded", lambda: rules(env, watch, results, host)),
            ("test_tc_checksum_zero", lambda: checksums(env, watch, results)),
            ("test_tc_correction_sign", lambda: corrections(env, watch, results)),
            ("test_tc_burst", lambda: burst(env, watch, results)),
            ("test_tc_overload", lambda: overload(env, watch, results)),
            ("test_tc_rollover", lambda: rollover(env, watch, results)),
            ("test_tc_shortest_gap", lambda: shortest_gap(env, watch, results)),
            ("test_tc_residence", lambda: residence_statistics(env, watch, results)),
        ])
    finally:
        results["cycles"] = env.cycles()
        results["cycles_per_second"] = env.cycles_per_second()
        write_results("tc_frames", results)


# IPv4 fragments without a lock

def fragment_cases(cases, port):
    """UDP/IPv4 Syncs and a Follow_Up that are fragments, and a whole Follow_Up as reference."""
    seq = cases.next_seq
    fragments = []

    def fragment(name, word, kind=ptp.SYNC, udp_port=eth.UDP_EVENT):
        frame = udp4(message(kind, seq(), 0), port=udp_port, fragment=word)
        cases.send(port, name, frame)
        fragments.append(f"p{port}:{name}")

    fragment("sync_more_fragments", 0x2000)
    fragment("sync_offset", 0x0005)
    fragment("sync_more_fragments_offset", 0x2005)
    fragment("sync_dont_fragment_offset", 0x5FFF)
    fragment("follow_up_more_fragments", 0x2000, ptp.FOLLOW_UP, eth.UDP_GENERAL)
    cases.send(port, "follow_up_whole", udp4(message(ptp.FOLLOW_UP, seq(), 0),
                                             port=eth.UDP_GENERAL))
    return fragments, [f"p{port}:follow_up_whole"]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_tc_ip_fragment(dut):
    """IPv4 fragments to the PTP group in transparent mode, with both links up and the
    model master silent, so that the fragments and one whole Follow_Up per port are the
    only frames on the links."""
    bench = tcenv.TcBench(dut, seed=20263, transport="udp", master_port=0)
    env = bench.env
    bench.master.running = False
    watch = Watch(env)
    await bench.start()
    await watch.read_setup()
    host = ([ptp.transport_name(await env.regs.field("PORT_CTRL", "TRANSPORT", port))
             for port in range(2)], await env.regs.field("DS_VARIANCE", "DOMAIN"),
            bench.host_frames)

    # both links up
    for port in range(2):
        env.connect(port)
    start = env.cycles()
    while not all([await env.regs.field("PORT_STATUS", "LINK_UP", port) for port in range(2)]):
        if env.cycles() - start > 200_000:
            raise AssertionError("the links did not come up within 200,000 cycles")
        await env.wait_cycles(1024)
    results = dict(link_up_cycles=env.cycles() - start)

    # fragments from both partners
    cases = Cases(watch)
    names = dict(fragments=[], whole=[])

    async def inject():
        for port in range(2):
            fragments, whole = fragment_cases(cases, port)
            names["fragments"] += fragments
            names["whole"] += whole

    figures = await window(env, watch, "fragments", inject, results, host=host)
    expect(env, watch, "fragments", names["fragments"], False)
    expect(env, watch, "fragments", names["whole"], True)
    left = {frame for far in env.far for _, frame in far.frames_in}
    for name in names["fragments"]:
        record = watch.by_name(name)
        if record is not None and record.frame in left:
            env.fail(f"fragments: {name} left the block")
    for direction in range(2):
        counters = figures[f"direction_{direction}"]["counters"]
        moved = {name: value for name, value in counters.items()
                 if value != (1 if name == tc.FWD else 0)}
        if moved:
            env.fail(f"fragments: direction {direction} counters moved by {moved}, only "
                     f"{tc.FWD} by 1 for the whole Follow_Up expected")
    results["cycles"] = env.cycles()
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("tc_fragment", results)
    assert not env.failures, "; ".join(env.failures[:10])

"""Both links in transparent mode: what the far ends send and which frames leave the block."""

import struct
from collections import deque
from dataclasses import dataclass, field

from sqmodel import eth, tc
from sqmodel.link import CYCLE_FS, FS_PER_NS, LANE_FS, MasterEnd
from sqmodel.timefmt import FRAC
from sqmodel.tshark import tshark_decode
from env import now_fs

HOST_ETHERTYPE = 0x88B5
# Error of a residence against the simulation times, which are the master's: the RX
# timestamp (DDMTD steps and link noise) and the rate error of a locked clock, up to
# 3.05 ppm of the residence. Each message must be within the tolerance, and the errors
# of each ingress port must meet the mean and RMS bounds.
RESIDENCE_TOLERANCE_PS = 250
RESIDENCE_MEAN_BOUND_PS = 50
RESIDENCE_RMS_BOUND_PS = 60
RATE_ERROR_PPM = 3.05


@dataclass
class Sent:
    """One frame a far end put on its line."""

    port: int
    index: int
    wire: bytes
    plane_fs: int
    arrival_fs: int
    name: str = None
    clean: bool = True
    ingress: tc.Ingress = None

    @property
    def frame(self):
        """What MAC RX delivers: everything before the FCS."""
        return self.wire[:-4]


@dataclass
class Forwarded:
    """One frame that left the block, matched to what it was sent as."""

    sent: Sent
    egress_fs: int
    frame: bytes
    residence: int = None
    saturated: bool = False


@dataclass
class Window:
    """What one direction did between two quiet points."""

    direction: int
    expected: list = field(default_factory=list)
    forwarded: list = field(default_factory=list)
    dropped: list = field(default_factory=list)
    unmatched: list = field(default_factory=list)


def subns_of_fs(fs):
    return fs * FRAC / FS_PER_NS


def masked(frame, ingress):
    """The frame with the fields a correction may change set to zero."""
    if not ingress.correct:
        return bytes(frame)
    out = bytearray(frame)
    at = tc.PTP_OFFSET[ingress.transport] + tc.CORRECTION_OFFSET
    out[at:at + 8] = bytes(8)
    if ingress.transport in tc.CHECKSUM_OFFSET:
        at = tc.CHECKSUM_OFFSET[ingress.transport]
        out[at:at + 2] = bytes(2)
    return bytes(out)


def is_host_test_frame(frame):
    return len(frame) >= 14 and struct.unpack_from(">H", frame, 12)[0] == HOST_ETHERTYPE \
        and frame[:5] == bytes([0x02, 0xAA, 0xBB, 0xCC, 0xDD])


class Watch:
    """Records the traffic of both far ends from its creation on."""

    def __init__(self, env, max_frame_len=1522):
        self.env = env
        self.max_frame_len = max_frame_len
        self.sent = [[] for _ in env.far]
        self.loading = [deque() for _ in env.far]
        self.names = {}
        self.block_macs = set()
        self.tx_delay = [0] * len(env.far)
        self.rx_delay = [0] * len(env.far)
        # residence error in ps of every corrected frame checked, by ingress port
        self.residence_errors = [[] for _ in env.far]
        for port, far in enumerate(env.far):
            self._hook(port, far)

    async def read_setup(self):
        """The block's MAC addresses and the port delays in force, as programmed."""
        regs = self.env.regs
        for port in range(len(self.env.far)):
            mac = (await regs.read("MAC_HI", port) & 0xFFFF) << 32 | await regs.read("MAC_LO", port)
            self.block_macs.add(mac.to_bytes(6, "big"))
            self.tx_delay[port] = await regs.read("TX_DELAY_LOCAL", port)
            self.rx_delay[port] = await regs.read("RX_DELAY_LOCAL", port)
        self.max_frame_len = await regs.field("MAX_FRAME_LEN", "BYTES")

    def _hook(self, port, far):
        load = far.tx._load
        on_sfd = far.on_sfd

        def loaded(frame, tag):
            self.loading[port].append(bytes(frame))
            load(frame, tag)

        def sfd(m, lane, tag):
            if self.loading[port]:
                wire = self.loading[port].popleft()
                plane = far.word_time_fs(m) + lane * LANE_FS
                record = Sent(port, len(self.sent[port]), wire, plane, plane + far.to_block_fs())
                record.clean = tc.rx_clean(len(wire), eth.fcs_ok(wire),
                                           max_frame_len=self.max_frame_len)
                record.ingress = tc.classify(record.frame, record.clean)
                names = self.names.get((port, wire))
                record.name = names.popleft() if names else None
                self.sent[port].append(record)
            on_sfd(m, lane, tag)

        far.tx._load = loaded
        far.on_sfd = sfd

    # sending

    def send(self, port, frame, name, fcs=True):
        """Queue `frame` (no FCS, padded on the line) on the far end of `port`."""
        wire = eth.add_fcs(frame) if fcs else frame
        self.name(port, wire, name)
        self.env.far[port].tx.queue(wire, ("tcx", name))
        return wire

    def name(self, port, wire, name):
        """The frame `wire` (with FCS) that port's far end sends next is called `name`."""
        self.names.setdefault((port, wire), deque()).append(name)

    def by_name(self, name):
        for records in self.sent:
            for record in records:
                if record.name == name:
                    return record
        return None

    # quiet points

    def last_activity_fs(self):
        times = [records[-1].plane_fs for records in self.sent if records]
        times += [far.frames_in[-1][0] for far in self.env.far if far.frames_in]
        return max(times, default=0)

    def master_clear(self, margin_words=400, after_sync_words=1600):
        """No running model master is about to send, or still in its Sync exchange."""
        for far in self.env.far:
            if not isinstance(far, MasterEnd) or not far.running or far.next_sync is None:
                continue
            now = far.next_word or 0
            to_sync = far.next_sync - now
            since_sync = far.sync_interval - to_sync
            if to_sync < margin_words or since_sync < after_sync_words:
                return False
            if abs(far.next_announce - now) < margin_words or \
                    far.announce_interval - (far.next_announce - now) < margin_words:
                return False
        return True

    async def quiet(self, idle_cycles=1200, limit_cycles=40_000):
        """Wait for a point at which no frame is on either link or inside the block."""
        env = self.env
        start = env.cycles()
        while env.cycles() - start < limit_cycles:
            busy = any(far.tx.busy() or far.pending for far in env.far)
            idle = now_fs() - self.last_activity_fs() > idle_cycles * CYCLE_FS
            if not busy and idle and self.master_clear():
                return now_fs()
            await env.wait_cycles(64)
        raise AssertionError(f"no quiet point on the links within {limit_cycles} cycles")

    # counters

    async def counters(self):
        regs = self.env.regs
        values = []
        for direction in range(2):
            values.append({name: await regs.read(f"{name}_{direction}") for name in tc.COUNTERS})
            low = await regs.read(f"TC_RESIDENCE_LO_{direction}")
            high = await regs.read(f"TC_RESIDENCE_HI_{direction}")
            value = struct.pack(">Q", high << 32 | low)
            values[direction]["TC_RESIDENCE"] = struct.unpack(">q", value)[0]
        return values

    # matching

    def expected_residence_fs(self, record, egress_port, egress_fs):
        """(t_egress + TX_DELAY_LOCAL[e]) - (t_ingress - RX_DELAY_LOCAL[i]) in simulation time."""
        tx = self.tx_delay[egress_port] * FS_PER_NS / FRAC
        rx = self.rx_delay[record.port] * FS_PER_NS / FRAC
        return (egress_fs + tx) - (record.arrival_fs - rx)

    def tolerance_subns(self, residence_fs):
        ps = RESIDENCE_TOLERANCE_PS + RATE_ERROR_PPM * 1e-6 * residence_fs / 1000
        return ps * FRAC / 1000

    def is_forwarded_candidate(self, frame):
        return bytes(frame[6:12]) not in self.block_macs and not is_host_test_frame(frame)

    def match(self, direction, since_fs, until_fs):
        """Match the frames that left port 1 - d against those port d received."""
        egress = 1 - direction
        window = Window(direction)
        window.expected = [r for r in self.sent[direction]
                           if since_fs <= r.plane_fs < until_fs and r.ingress.forward]
        observed = [(t, f) for t, f in self.env.far[egress].frames_in
                    if since_fs <= t < until_fs and self.is_forwarded_candidate(f)]
        position = 0
        for egress_fs, frame in observed:
            hit = None
            for k in range(position, len(window.expected)):
                record = window.expected[k]
                if len(record.frame) == len(frame) and \
                        masked(record.frame, record.ingress) == masked(frame, record.ingress):
                    hit = k
                    break
            if hit is None:
                window.unmatched.append((egress_fs, frame))
                continue
            window.dropped += window.expected[position:hit]
            position = hit + 1
            window.forwarded.append(Forwarded(window.expected[hit], egress_fs, bytes(frame)))
        window.dropped += window.expected[position:]
        return window

    def check_forwarded(self, window, fail):
        """Byte-for-byte check of every matched frame, with its correction."""
        egress = 1 - window.direction
        for item in window.forwarded:
            record = item.sent
            ingress = record.ingress
            what = f"{record.name or 'frame'} (port {record.port} #{record.index})"
            if not ingress.correct:
                if item.frame != record.frame:
                    fail(f"{what} left changed: {diff(record.frame, item.frame)}")
                continue
            old = tc.read_correction(record.frame, ingress.transport)
            new = tc.read_correction(item.frame, ingress.transport)
            true_fs = self.expected_residence_fs(record, egress, item.egress_fs)
            true = subns_of_fs(true_fs)
            tolerance = self.tolerance_subns(true_fs)
            if old + true - tolerance > tc.CORRECTION_MAX:
                item.saturated = True
                if new != tc.CORRECTION_MAX:
                    fail(f"{what}: correctionField {new:#x}, it must saturate at "
                         f"0x7FFF_FFFF_FFFF_FFFF from {old:#x} plus {true / FRAC:.3f} ns")
                amount = round(true)
            else:
                amount = new - old
                self.residence_errors[record.port].append((amount - true) * 1000 / FRAC)
                if abs(amount - true) > tolerance:
                    fail(f"{what}: residence {amount / FRAC:.4f} ns added, the SFDs are "
                         f"{true / FRAC:.4f} ns apart with the port delays (tolerance "
                         f"{tolerance / FRAC * 1000:.0f} ps)")
            item.residence = amount
            expected = tc.egress_frame(record.frame, amount)
            if item.frame != expected:
                fail(f"{what} is not the model's frame for the residence it carries: "
                     f"{diff(expected, item.frame)}")
            if ingress.transport in tc.CHECKSUM_OFFSET:
                field_value = struct.unpack_from(">H", item.frame,
                                                 tc.CHECKSUM_OFFSET[ingress.transport])[0]
                incoming = struct.unpack_from(">H", record.frame,
                                              tc.CHECKSUM_OFFSET[ingress.transport])[0]
                if incoming and field_value != tc.udp_checksum(item.frame, ingress.transport):
                    fail(f"{what}: UDP checksum {field_value:#06x}, the datagram needs "
                         f"{tc.udp_checksum(item.frame, ingress.transport):#06x}")

    def residence_statistics(self, fail, least=16):
        """Mean, RMS and largest residence error of each ingress port over every corrected
        frame checked so far, against the bounds."""
        figures = []
        for port, errors in enumerate(self.residence_errors):
            if len(errors) < least:
                fail(f"{len(errors)} corrected frames from port {port}, too few for the "
                     f"residence statistics")
                figures.append(dict(frames=len(errors)))
                continue
            mean = sum(errors) / len(errors)
            rms = (sum(e * e for e in errors) / len(errors)) ** 0.5
            figures.append(dict(frames=len(errors), mean_ps=round(mean, 1), rms_ps=round(rms, 1),
                                max_ps=round(max(abs(e) for e in errors), 1)))
            if abs(mean) > RESIDENCE_MEAN_BOUND_PS or rms > RESIDENCE_RMS_BOUND_PS:
                fail(f"residence error of {len(errors)} corrected frames from port {port}: "
                     f"mean {mean:.1f} ps, RMS {rms:.1f} ps, bounds {RESIDENCE_MEAN_BOUND_PS} "
                     f"and {RESIDENCE_RMS_BOUND_PS} ps")
        return figures

    # tshark

    def decode(self, path, frames):
        """tshark layers of `frames`, written as one capture."""
        pcap = eth.PcapWriter(path)
        for n, frame in enumerate(frames):
            pcap.write(n * 1000, frame)
        pcap.close()
        return tshark_decode(path)


def diff(expected, got):
    if len(expected) != len(got):
        return f"{len(got)} bytes, expected {len(expected)}"
    at = next(i for i, (a, b) in enumerate(zip(expected, got)) if a != b)
    return f"first difference at byte {at}: {got[at:at + 8].hex()} for {expected[at:at + 8].hex()}"

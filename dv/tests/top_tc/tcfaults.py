"""Test traffic, timing and forwarding checks for the transparent clock fault scenarios."""

import struct
from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge

from sqmodel import eth, ptp, tc
from sqmodel.link import CYCLE_FS, FS_PER_NS, LANE_FS
from sqmodel.timefmt import FRAC, NS_PER_SEC
from sqmodel.tshark import frame_flags, ptp_fields, tshark_decode, write_pcap

# Test traffic runs in a domain of its own, so the block's own time transfer
# ignores it and only the forwarding sees it.
TEST_DOMAIN = 24
TEST_IDENTITY = 0x0050C2FFFE7A0001
TEST_MAC = bytes.fromhex("0050c27a0001")
TEST_IP = bytes([192, 168, 7, 1])
TEST_IP6 = bytes.fromhex("fe80000000000000025050fffe7a0001")

# A corrected frame may differ from the model residence by the RX timestamp
# error of the ingress port (DDMTD step and link noise). The model counts the
# wait on the block's own clk_ref edges, so the rate error does not enter.
# These tests look for a residence taken across a step, which is off by the
# step (512 ns or more), and leave the accuracy bound to the tracking tests.
RESIDENCE_TOLERANCE_PS = 250

# From MAC TX: the first preamble word follows the selection cycle, the SFD is
# the fourth word and the PCS adds SQ_PCS_TX_LATENCY (4) cycles, so the SerDes
# samples the SFD 8 cycles after the selection. We allow 12.
SELECT_TO_SFD_MAX = 12

COUNTER_NAMES = tc.COUNTERS
DROP_NAMES = (tc.DROP_SPACE, tc.DROP_TS, tc.DROP_AGE, tc.DROP_FLUSH)


def now_fs():
    return int(get_sim_time("step"))


# frames

def test_message(msg_type, seq, correction=0, extra=0, domain=TEST_DOMAIN):
    msg = ptp.Message(msg_type, seq & 0xFFFF, TEST_IDENTITY, port_number=2, domain=domain,
                      correction=correction, timestamp=(0x12, 345_678_901), log_interval=0x7F,
                      extra=bytes((seq + n) & 0xFF for n in range(extra)))
    return msg.pack()


def test_frame(transport, msg_type, seq, correction=0, extra=0, udp_checksum=True):
    """One forwardable frame of the test domain, without FCS and padded to 60 bytes.

    `extra` bytes follow the message, to make long frames. Over UDP/IPv4 the
    checksum is computed unless `udp_checksum` is false, over UDP/IPv6 always.
    """
    message = test_message(msg_type, seq, correction, extra)
    frame = eth.ptp_frame(TEST_MAC, message, msg_type in ptp.EVENT_TYPES, transport,
                          src_ip=TEST_IP, src_ip6=TEST_IP6)
    if transport == "udp" and udp_checksum:
        frame = tc.with_udp_checksum(frame, tc.UDP4)
    return frame + bytes(max(0, eth.MIN_FRAME - len(frame)))


def masked(frame, kind):
    """The frame with the bytes a correction may change set to zero."""
    out = bytearray(frame)
    if kind.forward and kind.correct:
        offset = tc.PTP_OFFSET[kind.transport] + tc.CORRECTION_OFFSET
        out[offset:offset + 8] = bytes(8)
        if kind.transport in tc.CHECKSUM_OFFSET:
            offset = tc.CHECKSUM_OFFSET[kind.transport]
            out[offset:offset + 2] = bytes(2)
    return bytes(out)


def identity_of(frame, kind):
    header = tc.PTP_OFFSET[kind.transport]
    return struct.unpack_from(">Q", frame, header + 20)[0]


def describe(frame):
    kind = tc.classify(frame)
    if not kind.forward:
        return f"{len(frame)}-byte frame {frame[:16].hex()}"
    header = tc.PTP_OFFSET[kind.transport]
    seq = struct.unpack_from(">H", frame, header + 30)[0]
    return (f"{tc.NAMES[kind.transport]} type {kind.msg_type} domain {frame[header + 4]} seq {seq} "
            f"({len(frame)} bytes)")


# what the far ends send

@dataclass
class Sent:
    port: int
    frame: bytes
    fcs_ok: bool
    tag: object
    plane_fs: int
    arrival_fs: int
    end_fs: int
    cut: bool = False


class Tap:
    """Every frame a far end starts on its line, with the time its SFD reaches the block."""

    def __init__(self, far):
        self.far = far
        self.sent = []
        loading = {}
        tx = far.tx
        load = tx._load

        def _load(frame, tag):
            loading["frame"] = frame
            load(frame, tag)

        tx._load = _load
        on_sfd = far.on_sfd

        def _on_sfd(m, lane, tag):
            frame = loading.get("frame", b"")
            plane = far.word_time_fs(m) + lane * LANE_FS
            arrival = plane + far.to_block_fs()
            self.sent.append(Sent(far.port, bytes(frame[:-4]), eth.fcs_ok(frame), tag, plane,
                                  arrival, arrival + len(frame) * 8 * FS_PER_NS))
            on_sfd(m, lane, tag)

        far.on_sfd = _on_sfd

    def cut(self, start_fs, end_fs):
        """Mark the frames on the line between start_fs and end_fs as cut short."""
        for sent in self.sent:
            if sent.arrival_fs - 8 * 8 * FS_PER_NS < end_fs and sent.end_fs > start_fs:
                sent.cut = True

    def between(self, since_fs, until_fs):
        return [s for s in self.sent if since_fs <= s.arrival_fs < until_fs]


def queue_at(far, frame, arrival_fs, tag=None):
    """Queue `frame` on an idle far end so that its SFD reaches the block just after arrival_fs.

    The far end starts a frame with /S/ in the first word at or after its release time
    and the SFD sits in lane 1 of the fourth word.
    """
    release = arrival_fs - far.to_block_fs() - 3 * CYCLE_FS - LANE_FS
    far.pending.append((release, frame, tag))


# the block's time base

def edge_index(clock, t_fs):
    """Absolute number of the last clk_ref edge at or before t_fs."""
    return clock.base() + bisect_right(clock.edges, t_fs) - 1


def first_edge_at(clock, t_fs):
    """Absolute number of the first clk_ref edge at or after t_fs."""
    return clock.base() + bisect_left(clock.edges, t_fs)


def block_time(clock, t_fs):
    """Local time (16 ns per clk_ref edge, arbitrary origin) at t_fs, in fs, exact."""
    edges = clock.edges
    n = bisect_right(edges, t_fs) - 1
    if n < 0 or n + 1 >= len(edges):
        raise KeyError(f"no clk_ref edges around {t_fs} fs")
    return (clock.base() + n) * CYCLE_FS + Fraction((t_fs - edges[n]) * CYCLE_FS,
                                                    edges[n + 1] - edges[n])


def model_residence(clock, arrival_fs, egress_sfd_fs, rx_delay, tx_delay):
    """Residence in 2^-16 ns from the SFD at the ingress SerDes port to the egress SFD.

    The egress time is that of the clk_ref edge at which the SerDes samples the SFD
    word, plus 8 ns for lane 1, as a TX timestamp. Both ends are counted on the local
    clock, so a step of the time of day between them does not enter.
    """
    egress = block_time(clock, egress_sfd_fs - LANE_FS) + LANE_FS
    ingress = block_time(clock, arrival_fs)
    return (egress - ingress) * FRAC / FS_PER_NS + rx_delay + tx_delay


# forwarding checks

@dataclass
class Hop:
    """One received frame that passes the forwarding rules, and what became of it.

    A frame that arrived too close to a mode commit to know its mode is not `certain`:
    it may or may not be forwarded, but a forwarded copy is checked all the same.
    """
    sent: Sent
    kind: tc.Ingress
    certain: bool = True
    egress_fs: int = None
    egress: bytes = None
    amount: int = None
    model: float = None

    @property
    def forwarded(self):
        return self.egress is not None


@dataclass
class Flow:
    direction: int
    hops: list = field(default_factory=list)
    maybe: list = field(default_factory=list)
    own: list = field(default_factory=list)
    unexpected: list = field(default_factory=list)
    worst_ps: float = 0.0
    errors_ps: list = field(default_factory=list)

    def forwarded(self):
        return [h for h in self.hops if h.forwarded]

    def dropped(self):
        return [h for h in self.hops if not h.forwarded]

    def hop(self, frame):
        return next((h for h in self.hops + self.maybe if h.sent.frame == frame), None)


def follow(env, taps, direction, since_fs, until_fs, delays, block_identity, transparent=None,
           tolerance_ps=RESIDENCE_TOLERANCE_PS):
    """Match what left port 1 - d with what came into port d between the two times.

    Every forwarded frame must be a whole received frame of its direction, in arrival
    order, with exactly the model's bytes for its observed residence, and that residence
    must be the model's. A frame that left and is neither forwarded nor the block's own
    fails. `transparent(sent)` gives the mode at the frame's first word, None when it
    cannot be told (always transparent if not given). Frames that arrive from until_fs
    on are not listed, but forwarded copies of them are not reported either.
    """
    ingress, egress = direction, 1 - direction
    flow = Flow(direction)
    waiting = {}
    listed = []
    for sent in taps[ingress].sent:
        if sent.arrival_fs < since_fs:
            continue
        clean = sent.fcs_ok and not sent.cut and \
            tc.rx_clean(len(sent.frame) + 4, max_frame_len=1522)
        mode = True if transparent is None else transparent(sent)
        kind = tc.classify(sent.frame, clean=clean, transparent=mode is not False)
        if not kind.forward:
            continue
        hop = Hop(sent, kind, certain=mode is not None)
        if sent.arrival_fs < until_fs:
            (flow.hops if hop.certain else flow.maybe).append(hop)
            listed.append(hop)
        waiting.setdefault(masked(sent.frame, kind), []).append(hop)
    order = {id(h): n for n, h in enumerate(listed)}
    last = -1
    rx_delay, tx_delay = delays[ingress][1], delays[egress][0]
    for sfd_fs, frame in env.far[egress].frames_in:
        if sfd_fs < since_fs:
            continue
        kind = tc.classify(frame)
        candidates = waiting.get(masked(frame, kind)) if kind.forward else None
        candidates = [h for h in candidates or [] if h.sent.arrival_fs < sfd_fs]
        if not candidates:
            if kind.forward and identity_of(frame, kind) == block_identity:
                flow.own.append((sfd_fs, frame))
            elif kind.forward or not is_block_frame(frame):
                flow.unexpected.append((sfd_fs, frame))
            continue
        hop = candidates[0]
        waiting[masked(frame, kind)].remove(hop)
        if id(hop) not in order:
            continue
        hop.egress_fs, hop.egress = sfd_fs, bytes(frame)
        if order[id(hop)] < last:
            env.fail(f"direction {direction}: {describe(frame)} left out of arrival order")
        last = max(last, order[id(hop)])
        if not kind.correct:
            if frame != hop.sent.frame:
                env.fail(f"direction {direction}: {describe(frame)} changed on its way")
            continue
        old = tc.read_correction(hop.sent.frame, kind.transport)
        new = tc.read_correction(frame, kind.transport)
        hop.amount = new - old
        hop.model = float(model_residence(env.clock, hop.sent.arrival_fs, sfd_fs, rx_delay,
                                          tx_delay))
        expected = tc.corrected(hop.sent.frame, kind.transport, hop.amount)
        if expected != frame:
            at = next(n for n, (a, b) in enumerate(zip(expected, frame)) if a != b)
            env.fail(f"direction {direction}: {describe(frame)} differs from the model at byte "
                     f"{at}: {frame[at:at + 4].hex()} for {expected[at:at + 4].hex()}")
        if old == tc.CORRECTION_MAX or new == tc.CORRECTION_MAX:
            continue
        error_ps = (hop.amount - hop.model) * 1000 / FRAC
        flow.worst_ps = max(flow.worst_ps, abs(error_ps))
        flow.errors_ps.append(error_ps)
        if abs(error_ps) > tolerance_ps:
            env.fail(f"direction {direction}: {describe(frame)} residence "
                     f"{hop.amount / FRAC:.4f} ns, the model gives {hop.model / FRAC:.4f} ns")
    for sfd_fs, frame in flow.unexpected[:4]:
        env.fail(f"port {egress} sent {describe(frame)} at {sfd_fs} fs, which is neither the "
                 f"block's own nor a received frame")
    return flow


def same_message(a, b):
    """Whether two frames carry the same message, whatever their correction and length."""
    kind = tc.classify(b)
    size = min(len(a), len(b), 64)
    return masked(a, kind)[:size] == masked(b, kind)[:size]


def is_block_frame(frame):
    """Frames the block makes itself that are not PTP: ESMC PDUs and host traffic."""
    return frame[12:14] in (b"\x88\x09", b"\x88\xb5")


def tshark_check(env, path, frames, what):
    """Decode the frames with tshark, checksums validated; PTP fields as the bytes hold."""
    if not frames:
        return 0
    write_pcap(path, frames)
    packets = tshark_decode(path)
    if len(packets) != len(frames):
        env.fail(f"{what}: tshark read {len(packets)} packets of {len(frames)}")
    for n, (layers, frame) in enumerate(zip(packets, frames)):
        flags = frame_flags(layers)
        if flags:
            env.fail(f"{what}: tshark flags packet {n} ({describe(frame)}): {flags}")
        kind = tc.classify(frame)
        if not kind.forward:
            continue
        fields = ptp_fields(layers)
        header = tc.PTP_OFFSET[kind.transport]
        want = {"ptp.v2.messagetype": kind.msg_type, "ptp.v2.domainnumber": frame[header + 4],
                "ptp.v2.sequenceid": struct.unpack_from(">H", frame, header + 30)[0]}
        for key, value in want.items():
            if key not in fields or int(fields[key], 0) != value:
                env.fail(f"{what}: packet {n} tshark {key} = {fields.get(key)}, bytes {value}")
        if kind.transport in tc.CHECKSUM_OFFSET:
            udp = layers.get("udp", {})
            checksum = struct.unpack_from(">H", frame, tc.CHECKSUM_OFFSET[kind.transport])[0]
            status = udp.get("udp.checksum.status")
            if checksum and status != "1":
                env.fail(f"{what}: packet {n} ({describe(frame)}) UDP checksum status {status}")
    return len(packets)


# counters

async def read_counters(env):
    regs = env.regs
    return [{name: await regs.read(f"{name}_{d}") for name in COUNTER_NAMES} for d in range(2)]


def deltas(before, after):
    return [{name: after[d][name] - before[d][name] for name in COUNTER_NAMES} for d in range(2)]


def drops(delta):
    return sum(delta[name] for name in DROP_NAMES)


async def drop_flag(env, clear=False):
    """IRQ_STATUS.TC_DROP, cleared after the read with `clear`."""
    regs = env.regs
    value = await regs.field("IRQ_STATUS", "TC_DROP")
    if clear:
        await regs.write("IRQ_STATUS", regs.map.compose("IRQ_STATUS", TC_DROP=1))
    return value


# cycle-exact register access

async def reach_cycle(env, cycle):
    """Return at the clk_ref edge that starts cycle `cycle`."""
    if cycle - env.cycles() > 64:
        await env.wait_cycles(cycle - env.cycles() - 32)
    while env.cycles() < cycle:
        await RisingEdge(env.dut.clk_ref)
    if env.cycles() != cycle:
        raise AssertionError(f"cycle {cycle} already past (now {env.cycles()})")


class Timed:
    """APB transfers whose setup or access cycle is chosen, the lead learnt at the first."""

    def __init__(self, env):
        self.env = env
        self.lead = None

    async def _lead(self):
        if self.lead is None:
            start = self.env.cycles()
            await self.env.regs.read("ID")
            self.lead = self.env.apb.access_cycle - start
        return self.lead

    async def write(self, register, value, access_cycle, port=None):
        lead = await self._lead()
        await reach_cycle(self.env, access_cycle - lead)
        await self.env.regs.write(register, value, port)
        return self.env.apb.access_cycle

    async def read(self, register, setup_cycle, port=None):
        lead = await self._lead()
        await reach_cycle(self.env, setup_cycle + 1 - lead)
        value = await self.env.regs.read(register, port)
        return self.env.apb.setup_cycle, value


# steps of the time of day

class Stepper:
    """Host steps of the time of day, with the master moved by the same amount as each
    lands, so the time transfer sees no offset.

    The step lands `landing` cycles after the access cycle of the TOD_CMD write (33 + R
    by the time of day description, 47 in the test build). `calibrate` measures it.
    """

    def __init__(self, env, master, amount_ns=512, landing=47):
        self.env = env
        self.master = master
        self.amount_ns = amount_ns
        self.landing = landing
        self.timed = Timed(env)
        self.steps = []
        self.operand_written = False

    async def _operand(self):
        if not self.operand_written:
            await self.env.regs.write("TOD_STEP_LO", self.amount_ns & 0xFFFFFFFF)
            await self.env.regs.write("TOD_STEP_HI", (self.amount_ns >> 32) & 0xFFFFFFFF)
            self.operand_written = True

    async def _shift_master(self, cycle):
        if cycle > self.env.cycles():
            await reach_cycle(self.env, cycle)
        self.master.epoch_fs += self.amount_ns * FS_PER_NS
        self.env.master_epoch_fs += self.amount_ns * FS_PER_NS

    async def step(self, access_cycle):
        """Request a step in `access_cycle`. Returns the cycle it lands in."""
        await self._operand()
        env = self.env
        got = await self.timed.write("TOD_CMD", env.regs.map.compose("TOD_CMD", STEP=1),
                                     access_cycle)
        landing = got + self.landing
        cocotb.start_soon(self._shift_master(landing))
        self.steps.append((got, landing))
        return landing

    async def _stepped(self, setup, base):
        """Whether the snapshot of `setup` holds one more step than the count from base."""
        cycle0, ns0, steps0 = base
        _, value = await self.timed.read("TOD_NS", setup)
        plain = (ns0 + 16 * (setup - cycle0) + steps0 * self.amount_ns) % NS_PER_SEC
        if value == plain:
            return False
        if value == (plain + self.amount_ns) % NS_PER_SEC:
            return True
        raise AssertionError(f"TOD_NS {value} at setup cycle {setup}, expected {plain} or "
                             f"{plain} + {self.amount_ns}")

    async def calibrate(self, start_cycle, low=30, high=70):
        """Find the landing delay by bisection, one step per probe.

        Returns the delay and the probes, (cycles after the request, stepped). The
        master follows each probe step at the latest landing still possible.
        """
        env = self.env
        await self._operand()
        command = env.regs.map.compose("TOD_CMD", STEP=1)
        cycle = start_cycle
        probes = []
        while high - low > 1:
            middle = (low + high) // 2
            setup, ns = await self.timed.read("TOD_NS", cycle)
            access = await self.timed.write("TOD_CMD", command, setup + 8)
            stepped = await self._stepped(access + middle, (setup, ns, 0))
            probes.append((middle, stepped))
            if stepped:
                high = middle
            else:
                low = middle
            if env.cycles() < access + high + 2:
                await reach_cycle(env, access + high + 2)
            self.master.epoch_fs += self.amount_ns * FS_PER_NS
            env.master_epoch_fs += self.amount_ns * FS_PER_NS
            self.steps.append((access, None))
            cycle = env.cycles() + 80
        if not any(stepped for _, stepped in probes):
            raise AssertionError(f"no host step seen within {high} cycles of its request: {probes}")
        self.landing = high
        return high, probes

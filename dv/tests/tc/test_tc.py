"""Transparent clock tests on sq_tc, both directions, with a MAC TX stand-in per port."""

import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

PERIOD_NS = 16
FRAC = 1 << 16
NS_PER_SEC = 1_000_000_000
SUBNS_PER_SEC = NS_PER_SEC * FRAC
SUBNS_PER_CYCLE = PERIOD_NS * FRAC
SEC_MASK = (1 << 48) - 1
TS_W = 94
CORRECTION_MAX = (1 << 63) - 1
CORRECTION_MIN = -(1 << 63)
STATUS_CRC = 1

# MAC TX pulls frame word k at selection + 4 + k and is idle again 9 cycles
# after the last pull (FCS and gap).
MAC_FIRST_PULL = 4
MAC_TAIL = 8
HOST_FRAME_CYCLES = 771
RX_GAP = 10

L2_DST = bytes.fromhex("011b19000000")
IPV4_DST_MAC = bytes.fromhex("01005e000181")
IPV6_DST_MAC = bytes.fromhex("333300000181")
PDELAY_L2_DST = bytes.fromhex("0180c200000e")
IPV4_DST = bytes([224, 0, 1, 129])
IPV4_PDELAY_DST = bytes([224, 0, 0, 107])
IPV4_SRC = bytes([192, 168, 1, 10])
IPV6_SRC = bytes.fromhex("fe800000000000000000000000000001")

PTP_AT = {"l2": 14, "ipv4": 42, "ipv6": 62}
FORWARDED_FROM = {"l2": 48, "ipv4": 76, "ipv6": 96}
CORRECTED_FROM = {"l2": 58, "ipv4": 86, "ipv6": 106}
CHECKSUM_AT = {"ipv4": 40, "ipv6": 60}

SYNC, DELAY_REQ, PDELAY_REQ, FOLLOW_UP, DELAY_RESP, ANNOUNCE = 0, 1, 2, 8, 9, 11


def ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def udp_checksum(frame, transport):
    """UDP checksum of `frame` from scratch, its checksum field taken as zero."""
    if transport == "ipv4":
        udp_at, src, dst = 34, frame[26:30], frame[30:34]
        length = struct.unpack_from(">H", frame, udp_at + 4)[0]
        pseudo = src + dst + struct.pack(">BBH", 0, 17, length)
    else:
        udp_at, src, dst = 54, frame[22:38], frame[38:54]
        length = struct.unpack_from(">H", frame, udp_at + 4)[0]
        pseudo = src + dst + struct.pack(">IxxxB", length, 17)
    datagram = bytearray(frame[udp_at:udp_at + length])
    datagram[6:8] = b"\x00\x00"
    return ((~ones_sum(pseudo + bytes(datagram))) & 0xFFFF) or 0xFFFF


def incremental_checksum(old_checksum, old_words, new_words):
    """RFC 1624 equation 3, HC' = ~(~HC + ~m + m')."""
    total = (~old_checksum) & 0xFFFF
    for old, new in zip(old_words, new_words):
        total += ((~old) & 0xFFFF) + new
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ((~total) & 0xFFFF) or 0xFFFF


def words16(value):
    return [(value >> shift) & 0xFFFF for shift in (48, 32, 16, 0)]


def pack_ts(subns):
    sec = (subns // SUBNS_PER_SEC) & SEC_MASK
    ns = (subns // FRAC) % NS_PER_SEC
    return (sec << 46) | (ns << 16) | (subns % FRAC)


class Frame:
    """One frame offered on an RX bus, with what the specification says of it."""

    def __init__(self, data, transport=None, msg_type=None, forwardable=False, status=0,
                 ts_valid=1, gap=RX_GAP, start_at=0, stale_epoch=False):
        self.data = bytes(data)
        self.transport = transport
        self.msg_type = msg_type
        self.forwardable = forwardable and status == 0
        self.event = (self.forwardable and msg_type in (SYNC, DELAY_REQ)
                      and len(self.data) >= CORRECTED_FROM[transport])
        self.status = status
        self.ts_valid = ts_valid
        # a timestamp taken before a step that lands ahead of the first word
        self.stale_epoch = stale_epoch
        self.ts_usable = ts_valid and not stale_epoch
        self.gap = gap
        self.start_at = start_at
        self.port = None
        self.ident = None
        self.arrival = None
        self.ingress_subns = None
        self.force_zero_checksum = False
        self.saturated = False
        self.ingress_ahead = False
        self.outcome = None


def ptp_message(rng, msg_type, correction, sequence, version=2):
    header = bytearray(34)
    header[0] = msg_type & 0xF
    header[1] = version
    struct.pack_into(">H", header, 2, 44)
    header[4] = rng.randrange(4)
    struct.pack_into(">q", header, 8, correction)
    header[20:30] = bytes(rng.randrange(256) for _ in range(10))
    struct.pack_into(">H", header, 30, sequence)
    return bytes(header) + bytes(rng.randrange(256) for _ in range(10))


def build(rng, port, ident, transport, msg_type, correction=0, zero_checksum=False, length=None,
          version=2, dst=None, extra=0, fragment=0x4000, **kwargs):
    """A PTP frame; `extra` bytes of payload follow the message inside the UDP datagram.
    `fragment` is the IPv4 flags and fragment offset word."""
    src_mac = bytes([0x02, 0x00, 0x00, port, ident >> 8, ident & 0xFF])
    message = ptp_message(rng, msg_type, correction, ident, version) + bytes(
        rng.randrange(256) for _ in range(extra))
    forwardable = version == 2 and dst is None
    # only a whole datagram is forwarded, more-fragments clear and offset 0
    if transport == "ipv4" and fragment & 0x3FFF:
        forwardable = False
    if transport == "l2":
        frame = (dst or L2_DST) + src_mac + struct.pack(">H", 0x88F7) + message
    elif transport == "ipv4":
        port_number = 319 if msg_type < 8 else 320
        udp = bytearray(struct.pack(">HHHH", port_number, port_number, 8 + len(message), 0)
                        + message)
        ip = bytearray(struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + len(udp), ident, fragment, 1, 17, 0,
                                   IPV4_SRC, dst or IPV4_DST))
        frame = bytearray(IPV4_DST_MAC + src_mac + struct.pack(">H", 0x0800) + ip + udp)
        if not zero_checksum:
            struct.pack_into(">H", frame, 40, udp_checksum(frame, "ipv4"))
    else:
        port_number = 319 if msg_type < 8 else 320
        udp = bytearray(struct.pack(">HHHH", port_number, port_number, 8 + len(message), 0)
                        + message)
        ip6_dst = bytes([0xFF, rng.choice([0x2, 0x4, 0xE])]) + bytes(12) + bytes([0x01, 0x81])
        ip = struct.pack(">IHBB16s16s", 6 << 28, len(udp), 17, 1, IPV6_SRC, ip6_dst)
        frame = bytearray(IPV6_DST_MAC + src_mac + struct.pack(">H", 0x86DD) + ip + udp)
        if not zero_checksum:
            struct.pack_into(">H", frame, 60, udp_checksum(frame, "ipv6"))
    frame = bytes(frame)
    if length is not None:
        frame = frame[:length]
    if len(frame) < 60:
        frame = frame + bytes(60 - len(frame))
    forwardable = forwardable and len(frame) >= FORWARDED_FROM[transport]
    return Frame(frame, transport, msg_type, forwardable, **kwargs)


def expected_output(frame, egress_subns, tx_delay, rx_delay):
    """Bytes the egress must send for `frame` selected with t_egress, and the residence."""
    out = bytearray(frame.data)
    if not frame.event:
        return bytes(out), None
    residence = (egress_subns + tx_delay) - (frame.ingress_subns - rx_delay)
    at = PTP_AT[frame.transport] + 8
    old = struct.unpack_from(">q", out, at)[0]
    if old == CORRECTION_MAX:
        new = old
    else:
        new = max(CORRECTION_MIN, min(CORRECTION_MAX, old + residence))
    frame.saturated = new == CORRECTION_MAX
    struct.pack_into(">q", out, at, new)
    if frame.transport in CHECKSUM_AT:
        checksum_at = CHECKSUM_AT[frame.transport]
        old_checksum = struct.unpack_from(">H", frame.data, checksum_at)[0]
        if old_checksum != 0:
            full = udp_checksum(out, frame.transport)
            incremental = incremental_checksum(old_checksum, words16(old & ((1 << 64) - 1)),
                                               words16(new & ((1 << 64) - 1)))
            assert full == incremental, "the two checksum computations of the test disagree"
            struct.pack_into(">H", out, checksum_at, full)
    return bytes(out), residence


class MacTx:
    """MAC TX of one port as the forwarded source sees it."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.state = "idle"
        self.count = 0
        self.busy_until = 0
        self.busy_rate = 0.0
        self.words = []
        self.select_cycle = None
        self.egress_subns = None
        self.selections = {}

    def step(self, cycle, valid, data, first, last, keep):
        """Return (fwd_select, egress timestamp, ready) of this cycle."""
        bench = self.bench
        if self.state == "idle":
            if cycle < self.busy_until:
                return 0, 0, 0
            if self.busy_rate and bench.rng.random() < self.busy_rate:
                self.busy_until = cycle + bench.rng.randint(40, HOST_FRAME_CYCLES)
                return 0, 0, 0
            if not valid:
                return 0, 0, 0
            if not first:
                bench.error(f"port {self.port}: offered word without first at cycle {cycle}")
            self.state = "preamble"
            self.count = 0
            self.words = []
            self.select_cycle = cycle
            self.egress_subns = bench.egress_time(self.port, cycle)
            return 1, pack_ts(self.egress_subns), 0
        if self.state == "preamble":
            self.count += 1
            if self.count == MAC_FIRST_PULL - 1:
                self.state = "data"
            return 0, 0, 0
        if self.state == "data":
            if not valid:
                bench.error(f"port {self.port}: valid fell inside a frame at word "
                            f"{len(self.words)}, cycle {cycle}")
                self.state = "tail"
                self.count = MAC_TAIL
                return 0, 0, 1
            if first != (len(self.words) == 0):
                bench.error(f"port {self.port}: first wrong at word {len(self.words)}")
            self.words.append((data, keep))
            if last:
                bench.deliver(self.port, self.words, self.select_cycle, self.egress_subns)
                self.state = "tail"
                self.count = MAC_TAIL
            return 0, 0, 1
        self.count -= 1
        if self.count == 0:
            self.state = "idle"
        return 0, 0, 0


class Bench:
    def __init__(self, dut, seed, second_wrap_cycles=3000, increment=SUBNS_PER_CYCLE, t0=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.schedule = {}
        # time of day in 2^-16 ns, crossing a second after second_wrap_cycles
        sec = 0x123456789ABC
        self.t0 = (sec * SUBNS_PER_SEC + (NS_PER_SEC - second_wrap_cycles * PERIOD_NS) * FRAC
                   + self.rng.randrange(FRAC)) if t0 is None else t0
        self.increment = increment
        self.transparent = 1
        self.link = [1, 1]
        self.epoch = 0
        self.max_residence = 1_000_000
        self.tx_delay = [self.rng.randrange(1 << 32) for _ in range(2)]
        self.rx_delay = [self.rng.randrange(1 << 32) for _ in range(2)]
        self.clear = 0
        self.rst = 0
        self.rx_queue = [[], []]
        self.rx_current = [None, None]
        self.rx_gap = [0, 0]
        self.next_ident = 1
        self.frames = {}
        self.pending = [[], []]
        self.forwarded = [[], []]
        self.residences = [[], []]
        self.macs = [MacTx(self, 0), MacTx(self, 1)]
        self.valid_log = {}
        self.egress_ts = 0
        self.evt_drop_cycles = 0

    def error(self, text):
        self.errors.append(text)
        self.dut._log.error(text)

    def tod(self, cycle):
        return self.t0 + cycle * self.increment

    def egress_time(self, port, cycle):
        base = self.tod(cycle) + (MAC_FIRST_PULL + 4) * SUBNS_PER_CYCLE + 8 * FRAC
        frame = self.next_pending(1 - port)
        if frame is not None and frame.force_zero_checksum:
            return self.zero_checksum_time(frame, base, port)
        return base + self.rng.randrange(FRAC)

    def zero_checksum_time(self, frame, base, port):
        """An egress time that makes the updated UDP checksum come out as zero."""
        for offset in range(FRAC + 1):
            out, _ = expected_output(frame, base + offset, self.tx_delay[port],
                                     self.rx_delay[1 - port])
            at = CHECKSUM_AT[frame.transport]
            cleared = bytearray(out)
            cleared[at:at + 2] = b"\x00\x00"
            if udp_checksum(bytes(cleared), frame.transport) == 0xFFFF:
                frame.zero_checksum_hit = True
                return base + offset
        raise AssertionError("no egress time gives a zero checksum")

    def next_pending(self, direction):
        for frame in self.pending[direction]:
            # event frames without an RX timestamp never leave
            if frame.outcome is None and not (frame.event and not frame.ts_usable):
                return frame
        return None

    def add(self, port, frame):
        frame.port = port
        frame.ident = self.next_ident
        self.next_ident += 1
        self.rx_queue[port].append(frame)
        return frame

    def frame(self, port, transport, msg_type, **kwargs):
        ident = self.next_ident
        build_args = {k: kwargs.pop(k) for k in list(kwargs)
                      if k in ("correction", "zero_checksum", "length", "version", "dst", "extra",
                               "fragment")}
        frame = build(self.rng, port, ident, transport, msg_type, **build_args, **kwargs)
        self.add(port, frame)
        self.frames[(port, ident)] = frame
        return frame

    def at(self, cycle, action):
        self.schedule.setdefault(cycle, []).append(action)

    # frames leaving
    def deliver(self, port, words, select_cycle, egress_subns):
        data = bytearray()
        for index, (word, keep) in enumerate(words):
            data.append(word & 0xFF)
            if keep == 3:
                data.append(word >> 8)
            elif keep != 1 or index != len(words) - 1:
                self.error(f"port {port}: keep {keep} on word {index} of {len(words)}")
        data = bytes(data)
        direction = 1 - port
        key = (data[9], (data[10] << 8) | data[11]) if len(data) >= 12 else None
        frame = self.frames.get(key)
        if frame is None or frame.port != direction:
            self.error(f"port {port}: unknown frame {data[:16].hex()}")
            return
        pending = [f for f in self.pending[direction] if f.outcome is None]
        if not pending or pending[0] is not frame:
            # the frames ahead of it were dropped
            while pending and pending[0] is not frame:
                pending[0].outcome = "dropped"
                pending.pop(0)
            if not pending:
                self.error(f"port {port}: frame {frame.ident} out of order or twice")
                return
        expected, residence = expected_output(frame, egress_subns, self.tx_delay[port],
                                              self.rx_delay[direction])
        if data != expected:
            diff = [i for i in range(max(len(data), len(expected)))
                    if i >= len(data) or i >= len(expected) or data[i] != expected[i]]
            self.error(f"port {port}: frame {frame.ident} ({frame.transport}, type "
                      f"{frame.msg_type}) differs at bytes {diff[:8]}: got "
                      f"{data.hex()} expected {expected.hex()}")
        frame.outcome = "forwarded"
        frame.select_cycle = select_cycle
        self.forwarded[direction].append(frame)
        if residence is not None:
            self.residences[direction].append(residence)

    # one clock cycle
    def drive_rx(self, port):
        current = self.rx_current[port]
        if current is None:
            if self.rx_gap[port] > 0:
                self.rx_gap[port] -= 1
                return (0, 0, 0, 0, 0, 0, 0, 0, 0)
            queue = self.rx_queue[port]
            if not queue or queue[0].start_at > self.cycle:
                return (0, 0, 0, 0, 0, 0, 0, 0, 0)
            frame = queue.pop(0)
            frame.arrival = self.cycle
            frame.ingress_subns = self.tod(self.cycle) - self.rng.randrange(200 * FRAC, 600 * FRAC)
            if frame.ingress_ahead:
                # an RX timestamp after the egress time gives a negative residence
                frame.ingress_subns += 300_000 * FRAC
            frame.mode_at_start = self.transparent
            frame.link_at_start = self.link[1 - port]
            if frame.forwardable:
                self.pending[port].append(frame)
            current = self.rx_current[port] = [frame, 0]
        frame, index = current
        data = frame.data
        low = data[2 * index]
        two = 2 * index + 1 < len(data)
        word = low | ((data[2 * index + 1] << 8) if two else 0)
        last = 2 * index + 2 >= len(data)
        first = index == 0
        current[1] += 1
        if last:
            self.rx_current[port] = None
            self.rx_gap[port] = frame.gap
        return (1, int(first), int(last), word, 3 if two else 1,
                frame.status if last else 0,
                pack_ts(frame.ingress_subns) if first else 0,
                frame.ts_valid if first else 0,
                (self.epoch - (1 if frame.stale_epoch else 0)) % 16 if first else 0)

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        for action in self.schedule.pop(self.cycle, []):
            action()
        buses = [self.drive_rx(p) for p in range(2)]
        dut.s_rx_valid.value = buses[0][0] | (buses[1][0] << 1)
        dut.s_rx_first.value = buses[0][1] | (buses[1][1] << 1)
        dut.s_rx_last.value = buses[0][2] | (buses[1][2] << 1)
        dut.s_rx_data.value = buses[0][3] | (buses[1][3] << 16)
        dut.s_rx_keep.value = buses[0][4] | (buses[1][4] << 2)
        dut.s_rx_status.value = buses[0][5] | (buses[1][5] << 4)
        dut.s_rx_ts.value = buses[0][6] | (buses[1][6] << TS_W)
        dut.s_rx_ts_valid.value = buses[0][7] | (buses[1][7] << 1)
        dut.s_rx_ts_epoch.value = buses[0][8] | (buses[1][8] << 4)
        dut.cfg_transparent.value = self.transparent
        dut.cfg_max_residence.value = self.max_residence
        dut.cfg_tx_delay.value = self.tx_delay[0] | (self.tx_delay[1] << 32)
        dut.cfg_rx_delay.value = self.rx_delay[0] | (self.rx_delay[1] << 32)
        dut.tod_epoch.value = self.epoch
        dut.link_up.value = self.link[0] | (self.link[1] << 1)
        dut.cnt_clear.value = self.clear
        dut.rst.value = self.rst
        dut.fwd_select.value = 0
        dut.m_fwd_ready.value = 0
        await Timer(1, "ns")
        valid = int(dut.m_fwd_valid.value)
        data = int(dut.m_fwd_data.value)
        first = int(dut.m_fwd_first.value)
        last = int(dut.m_fwd_last.value)
        keep = int(dut.m_fwd_keep.value)
        self.valid_log[self.cycle] = valid
        self.evt_drop_cycles += int(dut.evt_drop.value)
        select = ready = 0
        # MAC TX registers the egress time at selection, so it reaches the
        # unit in the cycle after fwd_select and holds until the next one.
        dut.fwd_egress_ts.value = self.egress_ts
        for port in range(2):
            s, t, r = self.macs[port].step(self.cycle, (valid >> port) & 1,
                                           (data >> (16 * port)) & 0xFFFF, (first >> port) & 1,
                                           (last >> port) & 1, (keep >> (2 * port)) & 3)
            select |= s << port
            ready |= r << port
            if s:
                mask = ((1 << TS_W) - 1) << (TS_W * port)
                self.egress_ts = (self.egress_ts & ~mask) | (t << (TS_W * port))
        dut.fwd_select.value = select
        dut.m_fwd_ready.value = ready
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def skip(self, cycles):
        """Let `cycles` cycles pass with both RX buses idle and no selection.

        Nothing is sampled in these cycles, so a wait of a second of clk_ref
        runs in the simulator alone.
        """
        dut = self.dut
        self.expect(self.rx_current == [None, None]
                    and all(m.state == "idle" and m.busy_until >= self.cycle + cycles
                            for m in self.macs), "skip with a frame on a bus")
        await FallingEdge(dut.clk)
        for name in ("s_rx_valid", "s_rx_first", "s_rx_last", "fwd_select", "m_fwd_ready",
                     "cnt_clear"):
            getattr(dut, name).value = 0
        dut.fwd_egress_ts.value = self.egress_ts
        await Timer(cycles * PERIOD_NS - 4, "ns")
        self.cycle += cycles

    async def run_to(self, cycle):
        while self.cycle < cycle:
            await self.tick()

    def idle(self):
        return (not any(self.rx_queue) and self.rx_current == [None, None]
                and all(m.state == "idle" and m.busy_until <= self.cycle for m in self.macs))

    async def drain(self, limit=200_000):
        quiet = 0
        start = self.cycle
        while quiet < 300:
            await self.tick()
            quiet = quiet + 1 if self.idle() else 0
            if self.cycle - start > limit:
                self.error("the unit did not drain")
                break
        for direction in range(2):
            for frame in self.pending[direction]:
                if frame.outcome is None:
                    frame.outcome = "dropped"

    async def start(self):
        dut = self.dut
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        dut.rst.value = 1
        for name in ("s_rx_valid", "s_rx_first", "s_rx_last", "s_rx_data", "s_rx_keep",
                     "s_rx_status", "s_rx_ts", "s_rx_ts_valid", "s_rx_ts_epoch", "fwd_select", "fwd_egress_ts",
                     "m_fwd_ready", "cnt_clear", "tod_epoch"):
            getattr(dut, name).value = 0
        dut.cfg_transparent.value = 1
        dut.link_up.value = 3
        dut.cfg_max_residence.value = self.max_residence
        dut.cfg_tx_delay.value = 0
        dut.cfg_rx_delay.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    def counters(self, direction):
        def read(name):
            return (int(getattr(self.dut, name).value) >> (32 * direction)) & 0xFFFFFFFF
        return dict(fwd=read("cnt_fwd"), corrected=read("cnt_corrected"),
                    space=read("cnt_drop_space"), ts=read("cnt_drop_ts"),
                    age=read("cnt_drop_age"), flush=read("cnt_drop_flush"))

    def residence_register(self, direction):
        value = (int(self.dut.sts_residence.value) >> (64 * direction)) & ((1 << 64) - 1)
        return value - (1 << 64) if value >> 63 else value

    def expect(self, condition, text):
        if not condition:
            self.error(text)

    def expect_counters(self, direction, **expected):
        got = self.counters(direction)
        for name, value in expected.items():
            self.expect(got[name] == value,
                        f"direction {direction}: counter {name} is {got[name]}, expected {value}")

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


CORRECTIONS = (0, 1 << 16, -(5000 << 16), CORRECTION_MAX, CORRECTION_MAX - 1000,
               CORRECTION_MAX - (1 << 40), CORRECTION_MIN + 12345, 0x0123456789ABCDEF)


def random_frame(bench, port):
    rng = bench.rng
    transport = rng.choice(["l2", "ipv4", "ipv6"])
    pick = rng.random()
    gap = rng.randint(RX_GAP, 120)
    correction = rng.choice(CORRECTIONS + (rng.randrange(-(1 << 63), 1 << 63),
                                           rng.randrange(1 << 40)))
    if pick < 0.55:
        msg_type = rng.choice([SYNC, SYNC, DELAY_REQ])
        return bench.frame(port, transport, msg_type, correction=correction, gap=gap,
                           ts_valid=int(rng.random() > 0.05),
                           zero_checksum=transport != "l2" and rng.random() < 0.1,
                           extra=rng.choice([0, 0, 0, 1, 7]))
    if pick < 0.8:
        msg_type = rng.choice([FOLLOW_UP, DELAY_RESP, ANNOUNCE, PDELAY_REQ])
        return bench.frame(port, transport, msg_type, correction=correction, gap=gap,
                           ts_valid=int(rng.random() > 0.1), extra=rng.choice([0, 0, 20, 21, 300, 301]))
    # frames that are never forwarded
    kind = rng.randrange(5)
    if kind == 0:
        return bench.frame(port, "l2", SYNC, dst=bytes.fromhex("0200000000aa"), gap=gap)
    if kind == 1:
        return bench.frame(port, "l2", PDELAY_REQ, dst=PDELAY_L2_DST, gap=gap)
    if kind == 2:
        return bench.frame(port, transport, SYNC, version=1, gap=gap)
    if kind == 3:
        return bench.frame(port, transport, SYNC, status=STATUS_CRC, gap=gap)
    return bench.frame(port, "ipv4", SYNC, length=70, gap=gap)


def event_checks(bench):
    for direction in range(2):
        forwarded = bench.forwarded[direction]
        dropped = [f for f in bench.pending[direction] if f.outcome == "dropped"]
        events = [f for f in forwarded if f.event]
        bench.expect_counters(direction, fwd=len(forwarded), corrected=len(events))
        if bench.residences[direction]:
            bench.expect(bench.residence_register(direction) == bench.residences[direction][-1],
                         f"direction {direction}: TC_RESIDENCE is not the last residence added")
        else:
            bench.expect(bench.residence_register(direction) == 0,
                         f"direction {direction}: TC_RESIDENCE moved without a correction")
        yield direction, forwarded, dropped


@cocotb.test()
async def forwarding_both_directions(dut):
    """Mixed frames both ways, MAC TX busy at random, every frame checked byte for byte."""
    bench = Bench(dut, 1588, second_wrap_cycles=2500)
    await bench.start()
    for mac in bench.macs:
        mac.busy_rate = 0.001
    for _ in range(70):
        for port in range(2):
            random_frame(bench, port)
    # a checksum whose update comes out zero leaves as 0xFFFF
    for port, transport in ((0, "ipv4"), (1, "ipv6")):
        frame = bench.frame(port, transport, SYNC, correction=bench.rng.randrange(1 << 40))
        frame.force_zero_checksum = True
    # negative residences, added to the largest correctionField and to a small one
    for port in range(2):
        for correction in (CORRECTION_MAX, 12345):
            frame = bench.frame(port, "l2", SYNC, correction=correction)
            frame.ingress_ahead = True
    # an IPv4 Delay_Req too short to be corrected is forwarded unchanged
    bench.frame(0, "ipv4", DELAY_REQ, correction=77, length=80)
    await bench.drain()
    for direction, forwarded, dropped in event_checks(bench):
        invalid = [f for f in bench.pending[direction] if f.event and not f.ts_usable]
        bench.expect(dropped == invalid, f"direction {direction}: dropped "
                     f"{[f.ident for f in dropped]}, expected the event frames without timestamp "
                     f"{[f.ident for f in invalid]}")
        bench.expect_counters(direction, space=0, ts=len(invalid), age=0, flush=0)
        bench.expect(len(forwarded) > 50, f"direction {direction}: only {len(forwarded)} forwarded")
        for frame in bench.pending[direction]:
            if getattr(frame, "force_zero_checksum", False):
                bench.expect(frame.outcome == "forwarded"
                             and getattr(frame, "zero_checksum_hit", False),
                             "the zero checksum frame was not sent")
    bench.expect(bench.evt_drop_cycles > 0, "evt_drop never pulsed")
    for direction in range(2):
        sent = bench.forwarded[direction]
        dut._log.info("direction %d: %d forwarded, %d corrected (%d UDP), %d saturated, "
                      "%d dropped", direction, len(sent), sum(f.event for f in sent),
                      sum(f.event and f.transport != "l2" for f in sent),
                      sum(f.event and f.saturated for f in sent),
                      sum(f.outcome == "dropped" for f in bench.pending[direction]))
    bench.finish()


@cocotb.test()
async def ipv4_fragments_keep_host_decision(dut):
    """Syncs over UDP/IPv4 to the PTP group with the more-fragments flag set or
    a nonzero fragment offset, on both ports, between whole datagrams with DF
    set and clear. The fragments are not forwarded and move no counter, and
    every whole datagram is forwarded and corrected."""
    bench = Bench(dut, 1589, second_wrap_cycles=2500)
    await bench.start()
    fragments = []
    for port in range(2):
        for fragment in (0x2000, 0x6000, 0x0001, 0x1FFF, 0x2123, 0x00FF):
            fragments.append(bench.frame(port, "ipv4", SYNC, fragment=fragment))
            bench.frame(port, "ipv4", SYNC, fragment=0x4000 if fragment & 1 else 0x0000)
    await bench.drain()
    for direction, forwarded, dropped in event_checks(bench):
        bench.expect(not dropped, f"direction {direction}: dropped {[f.ident for f in dropped]}")
        bench.expect_counters(direction, space=0, ts=0, age=0, flush=0)
        bench.expect(len(forwarded) == 6 and all(f.event for f in forwarded),
                     f"direction {direction}: forwarded {[f.ident for f in forwarded]}")
    bench.expect(all(f.outcome is None for f in fragments),
                 f"fragments with an outcome {[(f.ident, f.outcome) for f in fragments if f.outcome]}")
    bench.finish()


@cocotb.test()
async def burst_behind_host_frame(dut):
    """19 minimum frames arrive while a maximum host frame holds the egress, all leave in order."""
    bench = Bench(dut, 2019)
    await bench.start()
    await bench.run(20)
    start = bench.cycle + 2
    bench.macs[1].busy_until = start + HOST_FRAME_CYCLES
    for index in range(19):
        bench.frame(0, "l2", SYNC if index % 2 == 0 else FOLLOW_UP, correction=index << 16,
                    gap=12, start_at=start + 1)
    await bench.drain()
    for direction, forwarded, dropped in event_checks(bench):
        if direction == 0:
            bench.expect(len(forwarded) == 19 and not dropped,
                         f"{len(forwarded)} of the 19 frames forwarded")
            bench.expect(forwarded[0].select_cycle == start + HOST_FRAME_CYCLES,
                         "the first frame did not leave as soon as the egress was free")
            # a minimum frame holds MAC TX for 42 cycles, and the next follows at once
            spacing = [b.select_cycle - a.select_cycle for a, b in zip(forwarded, forwarded[1:])]
            bench.expect(spacing == [42] * 18, f"held frames left at spacings {spacing}")
        bench.expect_counters(direction, space=0, ts=0, age=0, flush=0)
    bench.finish()


@cocotb.test()
async def age_limit(dut):
    """A frame leaves at exactly the maximum residence and is dropped one cycle past it."""
    bench = Bench(dut, 31)
    bench.max_residence = 1600
    await bench.start()
    await bench.run(20)

    # waits 100 cycles, 1600 ns, which is not above the limit
    first = bench.frame(0, "l2", FOLLOW_UP, start_at=bench.cycle + 2)
    bench.macs[1].busy_until = bench.cycle + 2 + 100
    await bench.run(200)
    bench.expect(first.outcome == "forwarded" and first.select_cycle == first.arrival + 100,
                 f"frame at the limit: {first.outcome}, selected "
                 f"{getattr(first, 'select_cycle', None)} for arrival {first.arrival}")

    # waits 101 cycles
    second = bench.frame(0, "ipv4", SYNC, start_at=bench.cycle + 2)
    bench.macs[1].busy_until = bench.cycle + 2 + 101
    await bench.run(200)
    bench.expect(second.outcome is None, "frame past the limit was forwarded")
    bench.expect(bench.valid_log[second.arrival + 100] & 2,
                 "frame not offered in its last cycle within the limit")
    bench.expect(not bench.valid_log[second.arrival + 101] & 2, "frame offered past the limit")
    bench.expect_counters(0, fwd=1, corrected=0, age=1, ts=0)

    # a burst behind a host frame: frames that would wait too long are dropped
    bench.max_residence = 3200
    start = bench.cycle + 2
    bench.macs[1].busy_until = start + HOST_FRAME_CYCLES
    burst = [bench.frame(0, "l2", SYNC if index % 3 else FOLLOW_UP, gap=12, start_at=start)
             for index in range(19)]
    await bench.drain()
    sent = [f for f in burst if f.outcome == "forwarded"]
    for frame in sent:
        bench.expect((frame.select_cycle - frame.arrival) * 16 <= 3200,
                     f"frame {frame.ident} left after {frame.select_cycle - frame.arrival} cycles")
    bench.expect(0 < len(sent) < 19, f"{len(sent)} of the burst forwarded")
    counts = bench.counters(0)
    bench.expect(counts["age"] == 1 + 19 - len(sent), f"drop_age {counts['age']}")
    bench.expect(counts["fwd"] == 1 + len(sent), f"fwd {counts['fwd']}")

    # limits above 999,999,999 ns act as 999,999,999
    bench.max_residence = (1 << 30) - 1
    late = bench.frame(0, "ipv6", SYNC, start_at=bench.cycle + 2)
    bench.macs[1].busy_until = bench.cycle + 2 + HOST_FRAME_CYCLES
    await bench.drain()
    bench.expect(late.outcome == "forwarded", "frame dropped under the largest limit")
    bench.expect_counters(0, ts=0, space=0, flush=0)
    bench.finish()


@cocotb.test()
async def timestamps_and_steps(dut):
    """Invalid RX timestamps and steps drop event frames only, up to the selection cycle."""
    bench = Bench(dut, 7)
    await bench.start()
    await bench.run(20)

    # invalid RX timestamps
    no_ts_sync = bench.frame(0, "l2", SYNC, ts_valid=0)
    no_ts_follow = bench.frame(0, "ipv4", FOLLOW_UP, ts_valid=0)
    await bench.drain()
    bench.expect(no_ts_sync.outcome == "dropped" and no_ts_follow.outcome == "forwarded",
                 "invalid timestamp outcomes")
    bench.expect_counters(0, fwd=1, ts=1)

    # a step while frames wait, and one while a frame is written
    start = bench.cycle + 2
    bench.macs[1].busy_until = start + 2000
    waiting = [bench.frame(0, "l2", SYNC, start_at=start),
               bench.frame(0, "l2", FOLLOW_UP),
               bench.frame(0, "ipv4", DELAY_REQ),
               bench.frame(0, "ipv6", SYNC)]
    await bench.run_to(start + 200)
    while waiting[3].arrival is None or bench.cycle < waiting[3].arrival + 20:
        await bench.tick()
    bench.epoch = (bench.epoch + 1) % 16
    after = bench.frame(0, "ipv6", SYNC, start_at=bench.cycle + 60)
    await bench.drain()
    outcomes = [f.outcome for f in waiting + [after]]
    bench.expect(outcomes == ["dropped", "forwarded", "dropped", "dropped", "forwarded"],
                 f"outcomes around a step: {outcomes}")
    bench.expect_counters(0, fwd=3, corrected=1, ts=4)

    # a step in the selection cycle, then one just after a selection
    start = bench.cycle + 2
    hit = bench.frame(0, "ipv4", SYNC, start_at=start)
    free = start + 300
    bench.macs[1].busy_until = free
    bench.at(free, lambda: setattr(bench, "epoch", (bench.epoch + 1) % 16))
    await bench.run_to(free + 20)
    bench.expect(bench.valid_log[free - 1] & 2, "frame not offered before the step")
    bench.expect(not bench.valid_log[free] & 2, "event frame offered in a step cycle")
    missed = bench.frame(0, "l2", SYNC)
    start = bench.cycle + 200
    bench.macs[1].busy_until = start
    bench.at(start + 1, lambda: setattr(bench, "epoch", (bench.epoch + 1) % 16))
    await bench.drain()
    bench.expect(hit.outcome == "dropped", "event frame sent after a step in its selection cycle")
    bench.expect(missed.outcome == "forwarded" and missed.select_cycle == start,
                 "event frame lost to a step after its selection")
    bench.expect_counters(0, fwd=4, corrected=2, ts=5, age=0, space=0, flush=0)
    bench.expect_counters(1, fwd=0, ts=0)

    # a step between the capture of the timestamp and the first word
    stale_sync = bench.frame(0, "ipv6", SYNC, stale_epoch=True)
    stale_follow = bench.frame(0, "l2", FOLLOW_UP, stale_epoch=True)
    await bench.drain()
    bench.expect(stale_sync.outcome == "dropped" and stale_follow.outcome == "forwarded",
                 "outcomes of timestamps older than the epoch at the first word")
    bench.expect_counters(0, fwd=5, corrected=2, ts=6, age=0, space=0, flush=0)
    bench.finish()


@cocotb.test()
async def flushes(dut):
    """Link down and boundary mode drop what waits, a selected frame completes."""
    bench = Bench(dut, 99)
    await bench.start()
    await bench.run(20)

    # link down with five frames stored and one being written, counters cleared in that cycle
    start = bench.cycle + 2
    bench.macs[1].busy_until = start + 5000
    stored = [bench.frame(0, t, m, start_at=start) for t, m in
              (("l2", SYNC), ("ipv4", FOLLOW_UP), ("ipv6", DELAY_REQ), ("l2", ANNOUNCE),
               ("ipv4", SYNC))]
    writing = bench.frame(0, "l2", FOLLOW_UP, extra=400)
    while writing.arrival is None or bench.cycle < writing.arrival + 50:
        await bench.tick()
    fall = bench.cycle
    bench.at(fall, lambda: setattr(bench, "link", [1, 0]))
    bench.at(fall, lambda: setattr(bench, "clear", 1))
    bench.at(fall + 1, lambda: setattr(bench, "clear", 0))
    await bench.run(300)
    bench.expect(not bench.valid_log[fall] & 2, "offered in the flush cycle")
    bench.expect_counters(0, flush=6, fwd=0)
    # frames while the link is down are not stored and are counted
    down = [bench.frame(0, "l2", SYNC), bench.frame(0, "ipv4", FOLLOW_UP),
            bench.frame(0, "l2", SYNC, dst=PDELAY_L2_DST)]
    await bench.run(400)
    bench.expect(not any(bench.valid_log[c] & 2 for c in range(fall, bench.cycle)),
                 "offered while the egress link was down")
    bench.expect_counters(0, flush=8, fwd=0)
    bench.link = [1, 1]
    bench.macs[1].busy_until = 0
    back = [bench.frame(0, "ipv6", SYNC, start_at=bench.cycle + 2), bench.frame(0, "l2", FOLLOW_UP)]
    await bench.drain()
    bench.expect(all(f.outcome == "dropped" for f in stored + [writing] + down[:2]),
                 "a flushed frame was sent")
    bench.expect(all(f.outcome == "forwarded" for f in back), "frames after the link came back")
    bench.expect_counters(0, flush=8, fwd=2, corrected=1, space=0, ts=0, age=0)

    # the link falls under a selected frame, which completes
    long_frame = bench.frame(0, "l2", FOLLOW_UP, extra=600, start_at=bench.cycle + 2)
    behind = [bench.frame(0, "l2", SYNC), bench.frame(0, "ipv4", SYNC),
              bench.frame(0, "l2", FOLLOW_UP)]
    while long_frame.arrival is None or bench.cycle < long_frame.arrival + 500:
        await bench.tick()
    bench.expect(bench.macs[1].state == "data", "long frame not in its data phase")
    bench.link = [1, 0]
    await bench.drain()
    bench.expect(long_frame.outcome == "forwarded", "selected frame did not complete")
    bench.expect(all(f.outcome == "dropped" for f in behind), "frames behind were sent")
    bench.expect_counters(0, flush=11, fwd=3)
    bench.link = [1, 1]
    await bench.run(20)

    # boundary mode committed with frames waiting in both directions
    start = bench.cycle + 2
    for mac in bench.macs:
        mac.busy_until = start + 3000
    waiting = [bench.frame(p, "l2", SYNC, start_at=start) for p in (0, 1)]
    waiting += [bench.frame(p, "ipv4", FOLLOW_UP) for p in (0, 1)]
    await bench.run(300)
    off = bench.cycle
    bench.at(off, lambda: setattr(bench, "transparent", 0))
    await bench.run(50)
    ignored = [bench.frame(p, "l2", SYNC) for p in (0, 1)]
    await bench.run(200)
    bench.transparent = 1
    for mac in bench.macs:
        mac.busy_until = 0
    again = [bench.frame(p, "ipv6", DELAY_REQ, start_at=bench.cycle + 2) for p in (0, 1)]
    await bench.drain()
    bench.expect(not bench.valid_log[off], "offered in the mode change cycle")
    bench.expect(all(f.outcome == "dropped" for f in waiting + ignored),
                 "frames sent across the mode change")
    bench.expect(all(f.outcome == "forwarded" for f in again),
                 "frames after transparent mode returned")
    bench.expect_counters(0, flush=13, fwd=4)
    bench.expect_counters(1, flush=2, fwd=1)
    bench.finish()


@cocotb.test()
async def buffer_limits(dut):
    """At most 32 frames wait, the buffer fills to its last word, and nothing leaves in part."""
    bench = Bench(dut, 4242)
    await bench.start()
    await bench.run(20)

    # 34 minimum frames behind a busy egress. 32 of them take the 32 slots and,
    # with their header words, the 1,024 buffer words
    start = bench.cycle + 2
    bench.macs[0].busy_until = start + 3000
    frames = [bench.frame(1, "l2", FOLLOW_UP if index % 2 else SYNC, gap=12, start_at=start)
              for index in range(34)]
    await bench.drain()
    outcomes = [f.outcome for f in frames]
    bench.expect(outcomes == ["forwarded"] * 32 + ["dropped"] * 2,
                 f"slot limit outcomes: {outcomes}")
    bench.expect_counters(1, fwd=32, corrected=16, space=2, ts=0, age=0, flush=0)

    # two frames of 494 words and one of 30, each with its two header words, fill the
    # buffer exactly, and the next does not fit
    start = bench.cycle + 2
    bench.macs[0].busy_until = start + 3000
    fill = [bench.frame(1, "l2", FOLLOW_UP, extra=988 - 58, start_at=start),
            bench.frame(1, "ipv4", FOLLOW_UP, extra=988 - 86),
            bench.frame(1, "l2", SYNC)]
    over = bench.frame(1, "l2", SYNC)
    later = bench.frame(1, "ipv4", SYNC, start_at=start + 5000)
    await bench.drain()
    bench.expect([f.outcome for f in fill] == ["forwarded"] * 3,
                 f"frames that fit: {[(f.outcome, len(f.data)) for f in fill + [over, later]]}")
    bench.expect(over.outcome == "dropped", "frame sent from a full buffer")
    bench.expect(later.outcome == "forwarded", "frame after the buffer drained was lost")
    bench.expect_counters(1, fwd=36, corrected=18, space=3, ts=0, age=0, flush=0)
    bench.expect_counters(0, fwd=0, space=0)
    bench.finish()


@cocotb.test()
async def mirrored_directions(dut):
    """An age drop and a link flush from port 1, and the slot limit from port 0."""
    bench = Bench(dut, 5151)
    bench.max_residence = 1600
    await bench.start()
    await bench.run(20)

    # waits 101 cycles behind a busy port 0
    old = bench.frame(1, "ipv4", SYNC, start_at=bench.cycle + 2)
    bench.macs[0].busy_until = bench.cycle + 2 + 101
    await bench.run(200)
    bench.expect(old.outcome is None, "frame past the limit was forwarded")
    bench.expect_counters(1, fwd=0, age=1, ts=0, space=0, flush=0)
    bench.max_residence = 1_000_000

    # port 0 loses its link with two frames from port 1 waiting
    start = bench.cycle + 2
    bench.macs[0].busy_until = start + 3000
    waiting = [bench.frame(1, "l2", SYNC, start_at=start), bench.frame(1, "ipv6", FOLLOW_UP)]
    await bench.run(300)
    bench.link = [0, 1]
    await bench.run(50)
    bench.link = [1, 1]
    bench.macs[0].busy_until = 0
    await bench.drain()
    bench.expect(all(f.outcome == "dropped" for f in waiting), "a flushed frame was sent")
    bench.expect_counters(1, fwd=0, age=1, flush=2)

    # 33 minimum frames from port 0 behind a busy port 1
    start = bench.cycle + 2
    bench.macs[1].busy_until = start + 3000
    frames = [bench.frame(0, "l2", FOLLOW_UP, gap=12, start_at=start) for _ in range(33)]
    await bench.drain()
    outcomes = [f.outcome for f in frames]
    bench.expect(outcomes == ["forwarded"] * 32 + ["dropped"],
                 f"slot limit outcomes: {outcomes}")
    bench.expect_counters(0, fwd=32, space=1, ts=0, age=0, flush=0)
    bench.finish()


@cocotb.test()
async def reset_clears(dut):
    """rst_ref drops every stored frame and clears the counters and the residence."""
    bench = Bench(dut, 555)
    await bench.start()
    await bench.run(20)
    for port in range(2):
        bench.frame(port, "ipv4", SYNC)
    await bench.drain()
    start = bench.cycle + 2
    for mac in bench.macs:
        mac.busy_until = start + 2000
    stored = [bench.frame(p, t, SYNC, start_at=start) for p in (0, 1) for t in ("l2", "ipv6")]
    await bench.run(400)
    bench.rst = 1
    await bench.run(3)
    bench.rst = 0
    await bench.run(1)
    for direction in range(2):
        bench.expect_counters(direction, fwd=0, corrected=0, space=0, ts=0, age=0, flush=0)
        bench.expect(bench.residence_register(direction) == 0, "residence kept through reset")
    for mac in bench.macs:
        mac.busy_until = 0
    after = [bench.frame(p, "l2", SYNC) for p in (0, 1)]
    await bench.drain()
    bench.expect(all(f.outcome == "dropped" for f in stored), "a frame came out across a reset")
    bench.expect(all(f.outcome == "forwarded" for f in after), "frames after the reset were lost")
    for direction in range(2):
        bench.expect_counters(direction, fwd=1, corrected=1, space=0, ts=0, age=0, flush=0)
        bench.expect(bench.residence_register(direction) == bench.residences[direction][-1],
                     "residence after the reset")
    bench.finish()


# largest increment the time of day takes, 16 ns plus a trim of 2^19 - 1
TRIM_MAX = (1 << 19) - 1
RESIDENCE_CLAMP_NS = 999_999_999
# cycles of 16 ns a frame may wait under the clamped limit, 62,499,999
AGE_LIMIT_CYCLES = RESIDENCE_CLAMP_NS // PERIOD_NS


@cocotb.test()
async def seconds_corner(dut):
    """A Sync waits the longest allowed time one way while one waits a cycle longer the other way.

    TC_MAX_RESIDENCE holds its largest value, which acts as 999,999,999 ns.
    The time of day runs at the largest positive trim, so the first Sync
    leaves about 1.5 s of time of day after its RX timestamp and the seconds
    of the two times differ by 2 (3 to 1 in their low two bits).
    """
    start_ns = NS_PER_SEC - 10_000
    bench = Bench(dut, 1999, increment=SUBNS_PER_CYCLE + TRIM_MAX,
                  t0=(0x123456789ABF * NS_PER_SEC + start_ns) * FRAC + 1234)
    bench.max_residence = (1 << 30) - 1
    await bench.start()
    await bench.run(20)

    start = bench.cycle + 2
    inside = bench.frame(0, "l2", SYNC, correction=0x1234_5678, start_at=start)
    past = bench.frame(1, "ipv4", SYNC, correction=-(7 << 16), start_at=start)
    bench.macs[1].busy_until = start + AGE_LIMIT_CYCLES
    bench.macs[0].busy_until = start + AGE_LIMIT_CYCLES + 1
    await bench.run_to(start + 60)
    bench.expect(inside.arrival == start and past.arrival == start, "frames late on the buses")
    await bench.skip(start + AGE_LIMIT_CYCLES - 10 - bench.cycle)
    await bench.run_to(start + AGE_LIMIT_CYCLES + 40)

    # the residence from the full times, seconds and all
    bench.expect(inside.outcome == "forwarded"
                 and inside.select_cycle == start + AGE_LIMIT_CYCLES,
                 f"Sync at the limit: {inside.outcome}, selected "
                 f"{getattr(inside, 'select_cycle', None)}")
    if inside.outcome == "forwarded":
        egress = bench.macs[1].egress_subns
        seconds = egress // SUBNS_PER_SEC - inside.ingress_subns // SUBNS_PER_SEC
        bench.expect(seconds == 2, f"seconds of egress and ingress differ by {seconds}")
        residence = ((egress + bench.tx_delay[1]) - (inside.ingress_subns - bench.rx_delay[0]))
        bench.expect(residence > SUBNS_PER_SEC, "residence not above a second")
        bench.expect(bench.residences[0] == [residence],
                     f"residence {bench.residences[0]}, expected {residence}")
        bench.expect(bench.residence_register(0) == residence,
                     f"TC_RESIDENCE_0 {bench.residence_register(0)}, expected {residence}")
    bench.expect(bench.valid_log[start + AGE_LIMIT_CYCLES] & 1,
                 "frame toward port 0 not offered in its last cycle within the limit")
    bench.expect(not bench.valid_log[start + AGE_LIMIT_CYCLES + 1] & 1,
                 "frame toward port 0 offered past the limit")
    await bench.drain()
    bench.expect(past.outcome == "dropped", "Sync past the limit was forwarded")
    bench.expect_counters(0, fwd=1, corrected=1, space=0, ts=0, age=0, flush=0)
    bench.expect_counters(1, fwd=0, corrected=0, space=0, ts=0, age=1, flush=0)
    bench.finish()


# Shortest gap MAC RX leaves on the RX frame bus. On the wire the last data
# octet of a frame is followed by 4 FCS octets, /T/ /R/ (with a second /R/
# when the first falls in lane 0, so that the idle starts in lane 0), one /I/
# of two groups, and /S/, which MAC RX takes as a one-octet preamble, with the
# SFD after it in lane 1. A frame of even length ends in lane 1 of word w, its
# FCS fills words w+1 and w+2, /T/ /R/ is word w+3, /I/ word w+4, /S/ and the
# SFD word w+5, and the next frame's data starts in lane 0 of word w+6, so 5
# words lie between the two bus words. An odd length ends in lane 0, and its
# FCS, /T/ and the two /R/ fill the words up to w+3 just the same. An SFD in
# lane 0 needs a longer preamble and a realigned first word, which come
# later. MAC RX holds each word back by the same two words, so it writes the
# two bus words into the FIFO 6 rx cycles apart. With clk_rx a few hundred
# ppm fast those 6 cycles are a little shorter than 6 ref cycles, and the ref
# side, which samples the write pointer on its own edges, can see the second
# word 5 cycles after the first. That leaves 4 idle cycles on the ref side.
MAC_RX_MIN_GAP = 4


@cocotb.test()
async def shortest_rx_gap(dut):
    """Frames at the shortest gap MAC RX delivers, both ways at once: every one leaves whole."""
    bench = Bench(dut, 802)
    await bench.start()
    await bench.run(20)
    start = bench.cycle + 2
    kinds = [("l2", SYNC, 0), ("ipv4", DELAY_REQ, 0), ("ipv6", SYNC, 0), ("l2", FOLLOW_UP, 0),
             ("ipv4", SYNC, 1), ("ipv6", ANNOUNCE, 0), ("l2", DELAY_REQ, 7),
             ("ipv4", FOLLOW_UP, 20)]
    frames = [[], []]
    for index in range(40):
        for port in range(2):
            transport, msg_type, extra = kinds[(index + 3 * port) % len(kinds)]
            frames[port].append(bench.frame(port, transport, msg_type, extra=extra,
                                            correction=bench.rng.randrange(1 << 40),
                                            gap=MAC_RX_MIN_GAP,
                                            start_at=start if index == 0 else 0))
    await bench.drain()
    for direction, forwarded, dropped in event_checks(bench):
        sent = frames[direction]
        gaps = [b.arrival - a.arrival - (len(a.data) + 1) // 2 for a, b in zip(sent, sent[1:])]
        bench.expect(gaps == [MAC_RX_MIN_GAP] * (len(sent) - 1),
                     f"direction {direction}: RX gaps {sorted(set(gaps))}")
        bench.expect(forwarded == sent and not dropped,
                     f"direction {direction}: {len(forwarded)} of {len(sent)} forwarded")
        bench.expect_counters(direction, space=0, ts=0, age=0, flush=0)
    bench.finish()


@cocotb.test()
async def held_event_frames_back_to_back(dut):
    """Minimum event frames of each transport held in the buffer leave with no cycle lost."""
    bench = Bench(dut, 1024)
    await bench.start()
    await bench.run(20)
    rounds = [["l2"] * 12, ["ipv4"] * 12, ["ipv6"] * 11, ["ipv6", "l2", "ipv4", "l2"] * 3]
    for transports in rounds:
        start = bench.cycle + 2
        held = [[], []]
        for port in range(2):
            for index, transport in enumerate(transports):
                held[port].append(bench.frame(port, transport, SYNC if index % 2 else DELAY_REQ,
                                              correction=index << 20, gap=12,
                                              start_at=start if index == 0 else 0))
        # the egress is held until every frame of the round is stored
        arrivals = sum((len(f.data) + 1) // 2 + 12 for f in held[0]) + 20
        for mac in bench.macs:
            mac.busy_until = start + arrivals
        await bench.drain()
        for direction in range(2):
            frames = held[direction]
            bench.expect(all(f.outcome == "forwarded" and f.event for f in frames),
                         f"{transports[0]} round, direction {direction}: "
                         f"{[f.outcome for f in frames]}")
            if not all(f.outcome == "forwarded" for f in frames):
                continue
            bench.expect(frames[0].select_cycle == start + arrivals,
                         f"{transports[0]} round, direction {direction}: first selected at "
                         f"{frames[0].select_cycle - start}, egress free at {arrivals}")
            # MAC TX takes a frame of n words every n + 12 cycles
            spacing = [b.select_cycle - a.select_cycle for a, b in zip(frames, frames[1:])]
            wanted = [len(a.data) // 2 + 12 for a in frames[:-1]]
            bench.expect(spacing == wanted, f"{transports[0]} round, direction {direction}: "
                         f"spacings {spacing}, expected {wanted}")
    for direction in range(2):
        count = sum(len(r) for r in rounds)
        bench.expect_counters(direction, fwd=count, corrected=count, space=0, ts=0, age=0,
                              flush=0)
    bench.finish()

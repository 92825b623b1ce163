"""Transparent clock writer against a frame-level model of the forwarding rules."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

ARRIVAL_W = 26
LENGTH_MAX = 2047

HEADER_WORDS = 2
# the header words go out in the two cycles after the decision, and the frame
# is committed at the end of the second
PUSH_AFTER_LAST = 3

L2, IPV4, IPV6 = 0, 1, 2
MAC_L2 = bytes.fromhex("011b19000000")
MAC_PDELAY = bytes.fromhex("0180c200000e")
MAC_IPV4 = bytes.fromhex("01005e000181")
MAC_IPV4_PDELAY = bytes.fromhex("01005e00006b")
MAC_IPV6 = bytes.fromhex("333300000181")
MAC_IPV6_PDELAY = bytes.fromhex("33330000006b")
IP_PRIMARY = bytes([224, 0, 1, 129])
IP_PDELAY = bytes([224, 0, 0, 107])
SRC_MAC = bytes.fromhex("02a0b0c0d0e1")
SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP = 0x0, 0x1, 0x2, 0x3
FOLLOW_UP, DELAY_RESP, ANNOUNCE, SIGNALING, MANAGEMENT = 0x8, 0x9, 0xB, 0xC, 0xD

# message lengths of IEEE 1588-2019, header included
MESSAGE_LENGTH = {SYNC: 44, DELAY_REQ: 44, PDELAY_REQ: 54, PDELAY_RESP: 54, FOLLOW_UP: 44,
                  DELAY_RESP: 54, ANNOUNCE: 64, SIGNALING: 44, MANAGEMENT: 48}

# the table of the forwarding rules: PTP header offset, forwarded from, corrected from
TRANSPORT_RULES = {L2: (14, 48, 58), IPV4: (42, 76, 86), IPV6: (62, 96, 106)}


def ip6_group(scope, flags=0, low=0x181):
    return bytes([0xFF, (flags << 4) | scope]) + bytes(12) + low.to_bytes(2, "big")


def ptp_message(rng, msg_type, version=2, domain=0, length=None):
    """A message with random content; the high nibbles of its first two bytes are random."""
    size = MESSAGE_LENGTH.get(msg_type, 44)
    body = bytearray(rng.randrange(256) for _ in range(size))
    body[0] = (rng.randrange(16) << 4) | msg_type
    body[1] = (rng.randrange(16) << 4) | version
    body[2:4] = (size if length is None else length).to_bytes(2, "big")
    body[4] = domain
    return bytes(body)


def build_frame(rng, transport, msg_type=SYNC, version=2, domain=0, dst=None, ethertype=None,
                ihl=0x45, protocol=17, dst_ip=None, udp_port=None, ip6_version=6,
                size=None, fragment=0):
    """A PTP frame without FCS; `size` pads with random bytes or cuts it to that many bytes."""
    message = ptp_message(rng, msg_type, version, domain)
    if udp_port is None:
        udp_port = 319 if msg_type < 8 else 320
    src_port = rng.choice([319, 320, rng.randrange(1 << 16)])
    if transport == L2:
        head = (dst or MAC_L2) + SRC_MAC + (ethertype or 0x88F7).to_bytes(2, "big")
    elif transport == IPV4:
        udp_length = 8 + len(message)
        ip = bytearray(20)
        ip[0] = ihl
        ip[1] = rng.randrange(256)
        ip[2:4] = (20 + udp_length).to_bytes(2, "big")
        ip[4:6] = rng.randrange(1 << 16).to_bytes(2, "big")
        ip[6:8] = fragment.to_bytes(2, "big")
        ip[8] = rng.randrange(1, 256)
        ip[9] = protocol
        ip[10:12] = rng.randrange(1 << 16).to_bytes(2, "big")
        ip[12:16] = bytes([10, 1, 2, 3])
        ip[16:20] = dst_ip or IP_PRIMARY
        udp = (src_port.to_bytes(2, "big") + udp_port.to_bytes(2, "big")
               + udp_length.to_bytes(2, "big") + rng.randrange(1 << 16).to_bytes(2, "big"))
        head = ((dst or MAC_IPV4) + SRC_MAC + (ethertype or 0x0800).to_bytes(2, "big")
                + bytes(ip) + udp)
    else:
        udp_length = 8 + len(message)
        ip = bytearray(40)
        ip[0] = (ip6_version << 4) | rng.randrange(16)
        ip[1:4] = rng.randrange(1 << 24).to_bytes(3, "big")
        ip[4:6] = udp_length.to_bytes(2, "big")
        ip[6] = protocol
        ip[7] = rng.randrange(1, 256)
        ip[8:24] = bytes.fromhex("fe800000000000000000000000000002")
        ip[24:40] = dst_ip if dst_ip is not None else ip6_group(0xE)
        udp = (src_port.to_bytes(2, "big") + udp_port.to_bytes(2, "big")
               + udp_length.to_bytes(2, "big") + rng.randrange(1 << 16).to_bytes(2, "big"))
        head = ((dst or MAC_IPV6) + SRC_MAC + (ethertype or 0x86DD).to_bytes(2, "big")
                + bytes(ip) + udp)
    data = head + message
    if size is not None:
        data = (data + bytes(rng.randrange(256) for _ in range(max(0, size - len(data)))))[:size]
    elif len(data) < 60:
        data += bytes(60 - len(data))
    return data


def non_ptp_frame(rng, size=None):
    ethertype = rng.choice([0x0806, 0x0800, 0x86DD, 0x8809, 0x88F8])
    dst = rng.choice([bytes.fromhex("ffffffffffff"), bytes.fromhex("020000000002"), MAC_L2,
                      MAC_IPV4, MAC_IPV6])
    data = dst + SRC_MAC + ethertype.to_bytes(2, "big")
    return data + bytes(rng.randrange(256) for _ in range((size or rng.randrange(60, 200)) - 14))


def classify(data):
    """(forwarded, transport, correct) by the table of the forwarding rules."""
    def port_ok(offset):
        return int.from_bytes(data[offset:offset + 2], "big") in (319, 320)

    size = len(data)
    transport = None
    if data[0:6] == MAC_L2 and data[12:14] == b"\x88\xf7":
        transport = L2
    elif (data[0:6] == MAC_IPV4 and data[12:14] == b"\x08\x00" and size > 37
          and data[14] == 0x45 and (data[20] & 0x3F) == 0 and data[21] == 0
          and data[23] == 17 and data[30:34] == IP_PRIMARY and port_ok(36)):
        transport = IPV4
    elif (data[0:6] == MAC_IPV6 and data[12:14] == b"\x86\xdd" and size > 57
          and data[14] >> 4 == 6 and data[20] == 17 and data[38] == 0xFF
          and data[39] >> 4 == 0 and data[40:52] == bytes(12) and data[52:54] == b"\x01\x81"
          and port_ok(56)):
        transport = IPV6
    if transport is None:
        return False, None, False
    header, forwarded_from, corrected_from = TRANSPORT_RULES[transport]
    if size < forwarded_from or data[header + 1] & 0xF != 2:
        return False, transport, False
    correct = data[header] & 0xF in (SYNC, DELAY_REQ) and size >= corrected_from
    return True, transport, correct


def bus_words(data):
    return [(data[i] | ((data[i + 1] << 8) if i + 1 < len(data) else 0),
             3 if i + 1 < len(data) else 1) for i in range(0, len(data), 2)]


def random_ts(rng):
    return (rng.randrange(1 << 48) << 46) | (rng.randrange(10 ** 9) << 16) | rng.randrange(1 << 16)


@dataclass
class Cycle:
    valid: int = 0
    first: int = 0
    last: int = 0
    data: int = 0
    keep: int = 0
    status: int = 0
    ts: int = 0
    ts_valid: int = 0
    mode: int = 1
    link: int = 1
    flush: int = 0
    step: int = 0
    slots_full: int = 0
    rst: int = 0
    hold: int = 0


@dataclass
class Frame:
    first: int
    data: bytes = b""
    cycles: list = field(default_factory=list)
    last: int = -1
    status: int = 0
    ts: int = 0
    ts_valid: int = 0


class Plan:
    """The cycles of one test; levels run on from the cycle where they are set."""

    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.levels = dict(mode=1, link=1, slots_full=0, hold=0)

    def now(self):
        return len(self.cycles)

    def _cycle(self):
        c = Cycle(**self.levels)
        # the bus is undefined while valid is low
        c.first, c.last = self.rng.randrange(2), self.rng.randrange(2)
        c.data, c.keep = self.rng.randrange(1 << 16), self.rng.randrange(4)
        c.status, c.ts = self.rng.randrange(16), random_ts(self.rng)
        c.ts_valid = self.rng.randrange(2)
        self.cycles.append(c)
        return c

    def idle(self, count=1):
        for _ in range(count):
            self._cycle()

    def level(self, **levels):
        self.levels.update(levels)

    def frame(self, data, status=0, ts=None, ts_valid=1, gap_chance=0.0, last=True):
        """The frame's words from the next cycle; returns the cycles of its words."""
        words = bus_words(data)
        ts = random_ts(self.rng) if ts is None else ts
        cycles = []
        for i, (word, keep) in enumerate(words):
            while i and gap_chance and self.rng.random() < gap_chance:
                self._cycle().valid = 0
            c = self._cycle()
            cycles.append(self.now() - 1)
            c.valid, c.first, c.last = 1, int(i == 0), int(last and i == len(words) - 1)
            c.data, c.keep = word, keep
            if keep == 1:
                c.data |= self.rng.randrange(256) << 8
            c.status = status if c.last else self.rng.randrange(16)
            if i == 0:
                c.ts, c.ts_valid = ts, ts_valid
            else:
                c.first = 0
        return cycles

    def words(self, data, last_status):
        """Words of a frame's tail, without first, closed by a last."""
        words = bus_words(data)
        for i, (word, keep) in enumerate(words):
            c = self._cycle()
            c.valid, c.first, c.last = 1, 0, int(i == len(words) - 1)
            c.data, c.keep = word, keep
            c.status = last_status

    def pulse(self, cycle, name):
        while self.now() <= cycle:
            self.idle()
        setattr(self.cycles[cycle], name, 1)

    def set(self, start, end, **levels):
        """Levels over cycles start to end - 1 of cycles already planned."""
        for c in self.cycles[start:end]:
            for key, value in levels.items():
                setattr(c, key, value)


class Reader:
    """Plays the buffer reader: holds each committed frame for a while, then releases it.

    Like the real reader it finds the extent of each frame from the length in
    its first header word.
    """

    def __init__(self, addr_w, latency):
        self.addr_w = addr_w
        self.latency = latency
        self.mem = {}
        self.errors = []
        self.reset()

    def reset(self):
        self.release = 0
        self.tail = 0
        self.held = []
        self.released = []

    def step(self, t, plan):
        """The release pointer of cycle t, from what was seen up to cycle t - 1."""
        mod = 1 << (self.addr_w + 1)
        if plan[t].rst:
            self.reset()
        elif t and plan[t - 1].flush:
            # the path drops every frame held at a flush
            self.held = []
            self.release = self.tail
        elif self.held and not plan[t].hold and t - self.held[0][0] >= self.latency:
            push_cycle, start, words = self.held.pop(0)
            content = [self.mem.get((start + i) % (1 << self.addr_w)) for i in range(words)]
            self.released.append((push_cycle, t, content))
            self.release = (start + words) % mod
        return self.release

    def observe(self, t, out, plan):
        if plan[t].rst:
            return
        if out["wr_en"]:
            self.mem[out["wr_addr"]] = out["wr_data"]
        if out["push_valid"]:
            size = 1 << self.addr_w
            header = self.mem.get(self.tail % size)
            if header is None:
                self.errors.append(f"cycle {t}: push with no header word at {self.tail:#x}")
                header = 0
            words = HEADER_WORDS + ((header & 0x7FF) + 1) // 2
            out["start"] = self.tail
            out["content"] = [self.mem.get((self.tail + i) % size) for i in range(words)]
            self.held.append((t, self.tail, words))
            self.tail = (self.tail + words) % (1 << (self.addr_w + 1))


class Device:
    """sq_tc_ingress driven on falling edges, every output sampled in the same cycle."""

    def __init__(self, dut):
        self.dut = dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())

    async def cycle(self, c, count, release):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst.value = c.rst
        dut.cfg_transparent.value = c.mode
        dut.egress_link_up.value = c.link
        dut.flush.value = c.flush
        dut.step.value = c.step
        dut.cycle.value = count
        dut.s_rx_valid.value = c.valid
        dut.s_rx_first.value = c.first
        dut.s_rx_last.value = c.last
        dut.s_rx_data.value = c.data
        dut.s_rx_keep.value = c.keep
        dut.s_rx_status.value = c.status
        dut.s_rx_ts.value = c.ts
        dut.s_rx_ts_valid.value = c.ts_valid
        dut.release_ptr.value = release
        dut.slots_full.value = c.slots_full
        await ReadOnly()
        out = dict(push_valid=int(dut.push_valid.value), push_mark=int(dut.push_mark.value),
                   drop_space=int(dut.drop_space.value), drop_flush=int(dut.drop_flush.value),
                   commit=int(dut.commit_ptr.value), wr_en=int(dut.wr_en.value))
        if out["wr_en"]:
            out["wr_addr"], out["wr_data"] = int(dut.wr_addr.value), int(dut.wr_data.value)
        return out


async def play(device, addr_w, plan, latency, rng):
    """Drive the plan and replay it through the model.

    The model decides each frame from its bytes, its status, the levels at its
    first word, the pulses up to its push and the frame before it, and places
    it after the frames committed before it.
    """
    reader = Reader(addr_w, latency)
    base = rng.randrange(1 << ARRIVAL_W)
    cycles = [Cycle(rst=1, hold=1)] * 3 + plan.cycles + [Cycle() for _ in range(latency + 8)]
    # In the path slots_full rises only at a commit, so once a decision has
    # found it low it stays low up to the push.
    for frame in frames_of(cycles):
        if not cycles[frame.last + 1].slots_full:
            for t in range(frame.last + 2, frame.last + PUSH_AFTER_LAST + 1):
                cycles[t].slots_full = 0
    outs, releases = [], []
    for t, c in enumerate(cycles):
        release = reader.step(t, cycles)
        releases.append(release)
        out = await device.cycle(c, (base + t) % (1 << ARRIVAL_W), release)
        reader.observe(t, out, cycles)
        outs.append(out)
    return check(cycles, outs, releases, reader, addr_w, base)


async def run(dut, plan, latency=8, rng=None):
    return await play(Device(dut), int(dut.ADDR_W.value), plan, latency,
                      rng or random.Random(7))


def frames_of(cycles):
    """Frames as the bus carries them; a frame cut by a reset of the unit is left out."""
    frames, current = [], None
    for t, c in enumerate(cycles):
        if c.rst:
            current = None
            continue
        if not c.valid:
            continue
        if c.first:
            current = Frame(first=t, ts=c.ts, ts_valid=c.ts_valid)
        if current is None:
            continue
        current.cycles.append(t)
        current.data += bytes([c.data & 0xFF]) + (bytes([c.data >> 8]) if c.keep == 3 else b"")
        if c.last:
            current.last, current.status = t, c.status
            frames.append(current)
            current = None
    return frames


def decision(frame, cycles, full, blocked):
    """What the rules make of a frame in the cycle after its last word."""
    f = cycles[frame.first]
    forwarded, _, _ = classify(frame.data)
    if not f.mode or not forwarded or frame.status:
        return None
    if not f.link or any(c.flush for c in cycles[frame.first:frame.last + 2]):
        return "drop_flush"
    if blocked or full or len(frame.data) > LENGTH_MAX or cycles[frame.last + 1].slots_full:
        return "drop_space"
    return "push"


def stored_words(frame, base):
    """The buffer words of a committed frame, header first, and the bits that must match."""
    _, transport, correct = classify(frame.data)
    arrival = (base + frame.first) % (1 << ARRIVAL_W)
    ts_sec = (frame.ts >> 46) & 3
    ts_ns = (frame.ts >> 16) & ((1 << 30) - 1)
    words = [(len(frame.data) | (transport << 11) | (int(correct) << 13)
              | (frame.ts_valid << 14), 0xFFFF),
             (arrival >> 16, 0xFFFF)]
    for n, (word, keep) in enumerate(bus_words(frame.data)):
        words.append((word, 0xFFFF if keep == 3 else 0xFF))
    words[2 + 0] = (frame.ts & 0xFFFF, 0xFFFF)
    words[2 + 1] = (ts_ns & 0xFFFF, 0xFFFF)
    words[2 + 2] = ((ts_sec << 14) | (ts_ns >> 16), 0xFFFF)
    words[2 + 6] = (arrival & 0xFFFF, 0xFFFF)
    return words


WORD_NAMES = {0: "H0", 1: "H1", 2: "ts_frac", 3: "ts_ns low", 4: "ts_sec and ts_ns high",
              8: "arrival low"}


def check(cycles, outs, releases, reader, addr_w, base):
    """Replay the plan through the model; return the outcome of every frame."""
    size, mod = 1 << addr_w, 1 << (addr_w + 1)
    errors = list(reader.errors)
    events = []
    for t, out in enumerate(outs):
        if cycles[t].rst:
            continue
        for kind in ("push_valid", "drop_space", "drop_flush"):
            if out[kind]:
                events.append([t, {"push_valid": "push"}.get(kind, kind), False])
        if out["push_valid"] and cycles[t].flush:
            errors.append(f"cycle {t}: push in a flush cycle")

    def take(kind, low, high):
        for event in events:
            if not event[2] and event[1] == kind and low <= event[0] <= high:
                event[2] = True
                return event[0]
        return None

    frames = frames_of(cycles)
    results = []
    commit = 0
    change = []                      # (first cycle of the new value, value)
    reset_cycles = [t for t, c in enumerate(cycles) if c.rst]
    reset_seen = -1
    header_until = None              # last cycle in which a new first word is refused
    late_flush = None
    for frame in frames:
        resets = [r for r in reset_cycles if reset_seen < r < frame.first]
        if resets:
            commit, reset_seen, header_until = 0, resets[-1], None
        label = f"frame at {frame.first}..{frame.last} ({len(frame.data)} bytes)"
        blocked = header_until is not None and frame.first <= header_until
        if (blocked and late_flush is not None and late_flush < frame.first
                and decision(frame, cycles, False, True) != decision(frame, cycles, False, False)):
            raise AssertionError(f"{label}: the plan flushes the frame before it after its "
                                 f"decision, which leaves open whether it is stored")
        header_until = late_flush = None

        # room for each word, from the release pointer of its cycle
        stored = cycles[frame.first].mode and cycles[frame.first].link and not blocked
        full, write = False, (commit + HEADER_WORDS) % mod
        for t in frame.cycles:
            if not stored:
                break
            if (write - releases[t]) % mod >= size:
                full = True
                break
            write = (write + 1) % mod
        kind = decision(frame, cycles, full, blocked)
        push = frame.last + PUSH_AFTER_LAST
        if kind == "push":
            header_until = frame.last + 3
            flushes = [t for t in range(frame.last + 2, push + 1) if cycles[t].flush]
            if flushes:
                kind, late_flush = "drop_flush", flushes[0]

        if kind is None:
            got = None
        elif kind == "push":
            got = take("push", push, push)
        else:
            got = take(kind, frame.last + 1, push + 1)
        if kind is not None and got is None:
            seen = [(e[1], e[0]) for e in events if frame.first <= e[0] <= push + 1]
            errors.append(f"{label}: expected {kind} "
                          + (f"at {push}" if kind == "push" else f"in {frame.last + 1}..{push + 1}")
                          + f", outputs seen {seen}")
            results.append("error")
            continue
        results.append(kind)

        start = commit % size
        if kind != "push" and late_flush is None:
            # a frame rolled back writes no header
            for t in range(frame.last + 1, frame.last + 4):
                if outs[t]["wr_en"] and outs[t]["wr_addr"] in (start, (start + 1) % size):
                    errors.append(f"{label}: rolled back, but cycle {t} writes "
                                  f"{outs[t]['wr_addr']:#x}")
            continue
        if kind != "push":
            continue
        out = outs[push]
        header_writes = sorted(outs[t]["wr_addr"] for t in (frame.last + 2, frame.last + 3)
                               if outs[t]["wr_en"])
        if header_writes != sorted([start, (start + 1) % size]):
            errors.append(f"{label}: writes {header_writes} in the two cycles after its "
                          f"decision, expected the header words {start:#x} and "
                          f"{(start + 1) % size:#x}")
        mark = int(any(c.step for c in cycles[frame.first:push + 1]))
        if out["push_mark"] != mark:
            errors.append(f"{label}: push_mark {out['push_mark']}, expected {mark}")
        if out["start"] != commit:
            errors.append(f"{label}: pushed after the frame at {out['start']:#x}, expected "
                          f"{commit:#x}")
        want = stored_words(frame, base)
        content = out["content"]
        if len(content) != len(want):
            errors.append(f"{label}: header length gives {len(content)} buffer words, "
                          f"expected {len(want)}")
        for index, ((value, mask), got_word) in enumerate(zip(want, content)):
            if got_word is None or (got_word & mask) != value:
                name = WORD_NAMES.get(index, f"frame word {index - HEADER_WORDS}")
                shown = "nothing" if got_word is None else f"{got_word:#06x}"
                errors.append(f"{label}: buffer word {index} ({name}) holds {shown}, "
                              f"expected {value:#06x}")
        commit = (commit + len(want)) % mod
        change.append((push + 1, commit))
    for event in events:
        if not event[2]:
            errors.append(f"cycle {event[0]}: {event[1]} with no frame")

    # commit_ptr: each value from the cycle after the push, 0 after a reset
    held_end = [0] * len(cycles)
    value, pending = 0, list(change)
    for t, out in enumerate(outs):
        if cycles[t].rst:
            value = 0
            pending = [p for p in pending if p[0] > t]
            continue
        if t and cycles[t - 1].rst:
            value = 0
        while pending and pending[0][0] <= t:
            value = pending.pop(0)[1]
        held_end[t] = value
        if out["commit"] != value:
            errors.append(f"cycle {t}: commit_ptr {out['commit']:#x}, expected {value:#x}")
            break

    # writes only into words that no committed frame holds
    for t, out in enumerate(outs):
        if not out["wr_en"] or cycles[t].rst:
            continue
        held = (held_end[t] - releases[t]) % mod
        offset = (out["wr_addr"] - releases[t]) % size
        if offset < held:
            errors.append(f"cycle {t}: write to {out['wr_addr']:#x} inside the held words "
                          f"from {releases[t]:#x} to {held_end[t]:#x}")
            break

    # a frame still holds its words when the reader releases it
    for push_cycle, release_cycle, content in reader.released:
        before = outs[push_cycle].get("content")
        if before is not None and content != before:
            errors.append(f"frame pushed at {push_cycle}: changed in the buffer before its "
                          f"release at {release_cycle}")

    assert not errors, f"{len(errors)} errors:\n" + "\n".join(errors[:30])
    return results


def tally(results):
    counts = {}
    for r in results:
        counts[r] = counts.get(r, 0) + 1
    return counts


def expect_counts(results, **minimum):
    counts = tally(results)
    cocotb.log.info("frames by outcome: %s", counts)
    for key, value in minimum.items():
        name = None if key == "none" else key
        assert counts.get(name, 0) >= value, f"{key}: {counts.get(name, 0)} frames, wanted {value}"
    return counts


def classification_frames(rng):
    """Frames of every kind the rules name, with whether each must be forwarded."""
    cases = []
    for transport in (L2, IPV4, IPV6):
        for msg_type in (SYNC, DELAY_REQ, FOLLOW_UP, DELAY_RESP, ANNOUNCE, SIGNALING,
                         MANAGEMENT, 0x4, 0xE):
            cases.append((build_frame(rng, transport, msg_type), True))
        cases.append((build_frame(rng, transport, SYNC, domain=rng.randrange(1, 256)), True))
        cases.append((build_frame(rng, transport, ANNOUNCE, domain=127), True))
        for version in (1, 3, 0, 0xF):
            cases.append((build_frame(rng, transport, SYNC, version=version), False))
    # unicast and peer-delay groups
    cases.append((build_frame(rng, L2, SYNC, dst=bytes.fromhex("020000000055")), False))
    cases.append((build_frame(rng, L2, PDELAY_REQ, dst=MAC_PDELAY), False))
    cases.append((build_frame(rng, IPV4, SYNC, dst=bytes.fromhex("020000000055"),
                              dst_ip=bytes([10, 0, 0, 9])), False))
    cases.append((build_frame(rng, IPV4, PDELAY_REQ, dst=MAC_IPV4_PDELAY, dst_ip=IP_PDELAY),
                  False))
    cases.append((build_frame(rng, IPV4, PDELAY_REQ, dst_ip=IP_PDELAY), False))
    cases.append((build_frame(rng, IPV6, PDELAY_REQ, dst=MAC_IPV6_PDELAY,
                              dst_ip=ip6_group(2, low=0x6B)), False))
    cases.append((build_frame(rng, IPV6, PDELAY_REQ, dst_ip=ip6_group(2, low=0x6B)), False))
    cases.append((build_frame(rng, IPV6, SYNC, dst=bytes.fromhex("020000000055"),
                              dst_ip=bytes.fromhex("20010db8000000000000000000000001")), False))
    # IPv6 scopes and near misses of the group
    for scope in range(16):
        cases.append((build_frame(rng, IPV6, rng.choice([SYNC, FOLLOW_UP]),
                                  dst_ip=ip6_group(scope)), True))
    cases.append((build_frame(rng, IPV6, SYNC, dst_ip=ip6_group(5, flags=1)), False))
    cases.append((build_frame(rng, IPV6, SYNC, dst_ip=ip6_group(5, low=0x182)), False))
    cases.append((build_frame(rng, IPV6, SYNC, dst_ip=b"\xfe" + ip6_group(5)[1:]), False))
    near = bytearray(ip6_group(0xE))
    near[7] = 1
    cases.append((build_frame(rng, IPV6, SYNC, dst_ip=bytes(near)), False))
    # the MAC of one transport with the headers of another
    cases.append((build_frame(rng, L2, SYNC, dst=MAC_IPV4), False))
    cases.append((build_frame(rng, L2, SYNC, ethertype=0x88F8), False))
    cases.append((build_frame(rng, IPV4, SYNC, dst=MAC_L2), False))
    cases.append((build_frame(rng, IPV6, SYNC, dst=MAC_IPV4), False))
    cases.append((build_frame(rng, IPV4, SYNC, ethertype=0x86DD), False))
    # wrong UDP port, protocol or IP header
    for transport in (IPV4, IPV6):
        for port in (318, 321, 53, 0x3F01, 0x4001, 0x0141, 0x813F):
            cases.append((build_frame(rng, transport, SYNC, udp_port=port), False))
        cases.append((build_frame(rng, transport, SYNC, udp_port=320), True))
        cases.append((build_frame(rng, transport, FOLLOW_UP, udp_port=319), True))
        cases.append((build_frame(rng, transport, SYNC, protocol=6), False))
    cases.append((build_frame(rng, IPV4, SYNC, ihl=0x46), False))
    # fragments: only a whole datagram (MF clear, offset 0) is PTP, DF and the
    # reserved bit are not looked at
    for fragment, forwarded in ((0x4000, True), (0x8000, True), (0x2000, False),
                                (0x0001, False), (0x0100, False), (0x1FFF, False)):
        cases.append((build_frame(rng, IPV4, SYNC, fragment=fragment), forwarded))
    cases.append((build_frame(rng, IPV4, SYNC, ihl=0x55), False))
    cases.append((build_frame(rng, IPV4, SYNC, dst_ip=bytes([224, 0, 1, 130])), False))
    cases.append((build_frame(rng, IPV4, SYNC, dst_ip=bytes([225, 0, 1, 129])), False))
    cases.append((build_frame(rng, IPV6, SYNC, ip6_version=4), False))
    for _ in range(8):
        cases.append((non_ptp_frame(rng), False))
    return cases


@cocotb.test()
async def classification(dut):
    """Primary groups of the three transports forwarded, every other frame left alone."""
    rng = random.Random(1)
    plan = Plan(rng)
    cases = classification_frames(rng)
    rng.shuffle(cases)
    for data, forwarded in cases:
        assert classify(data)[0] == forwarded, f"case table and rules disagree on {data.hex()}"
        plan.frame(data)
        plan.idle(rng.choice([3, 3, 4, 7]))
    results = await run(dut, plan, rng=rng)
    roomy = int(dut.ADDR_W.value) == 10
    for (data, forwarded), result in zip(cases, results):
        assert (result is not None) == forwarded, f"{data.hex()}: {result}"
        assert result == "push" or not (forwarded and roomy), f"{data.hex()}: {result}"
    expect_counts(results, push=40, none=40)


@cocotb.test()
async def lengths(dut):
    """Frames just below and at the forwarded-from and corrected-from lengths."""
    rng = random.Random(2)
    plan = Plan(rng)
    sizes = []
    for transport, (_, forwarded_from, corrected_from) in TRANSPORT_RULES.items():
        for msg_type in (SYNC, DELAY_REQ, FOLLOW_UP, 0x5, ANNOUNCE):
            for size in (forwarded_from - 2, forwarded_from - 1, forwarded_from,
                         forwarded_from + 1, corrected_from - 2, corrected_from - 1,
                         corrected_from, corrected_from + 1, 60, 124, 1522):
                sizes.append((transport, msg_type, size))
    rng.shuffle(sizes)
    for transport, msg_type, size in sizes:
        plan.frame(build_frame(rng, transport, msg_type, size=size))
        plan.idle(3)
    results = await run(dut, plan, latency=2, rng=rng)
    expect_counts(results, push=60, none=20)


@cocotb.test()
async def status_bits(dut):
    """Each status bit on forwardable frames, one-word frames, and a tail after a reset."""
    rng = random.Random(3)
    plan = Plan(rng)
    for transport in (L2, IPV4, IPV6):
        for status in (0, 1, 2, 4, 8, 0xF, 0):
            plan.frame(build_frame(rng, transport, SYNC), status=status)
            plan.idle(3)
    for status in (1, 2, 4, 8, 0):
        plan.frame(bytes([0x01, 0x1B]), status=status)
        plan.frame(bytes([0x01]), status=status)
    plan.idle(2)
    # a reset of the unit in mid-frame, the tail closed with a code error
    data = build_frame(rng, L2, SYNC)
    plan.frame(data[:20], last=False)
    start = plan.now()
    plan.idle(3)
    plan.set(start, start + 3, rst=1)
    plan.words(data[20:], last_status=2)
    plan.frame(build_frame(rng, L2, DELAY_REQ))
    plan.idle(3)
    # the same tail with a clean status must not be taken for a frame either
    plan.frame(data[:20], last=False)
    start = plan.now()
    plan.idle(2)
    plan.set(start, start + 2, rst=1)
    plan.words(data[20:], last_status=0)
    plan.frame(build_frame(rng, IPV6, SYNC))
    # a frame cut by a new first
    plan.frame(data[:30], last=False)
    plan.frame(build_frame(rng, IPV4, SYNC))
    results = await run(dut, plan, rng=rng)
    expect_counts(results, push=9, none=20)


@cocotb.test()
async def back_to_back(dut):
    """Frames with 0 to 4 idle cycles between them, slots_full and flush mixed in."""
    rng = random.Random(4)
    plan = Plan(rng)
    for i in range(120):
        kind = rng.random()
        if kind < 0.6:
            data = build_frame(rng, rng.choice([L2, IPV4, IPV6]),
                               rng.choice([SYNC, DELAY_REQ, FOLLOW_UP, ANNOUNCE]))
        elif kind < 0.8:
            data = non_ptp_frame(rng, rng.randrange(60, 90))
        else:
            data = bytes([rng.randrange(256) for _ in range(rng.choice([1, 2, 3]))])
        status = rng.choice([0] * 8 + [1, 8])
        full = int(rng.random() < 0.1)
        cycles = plan.frame(data, status=status)
        plan.set(cycles[0], cycles[-1] + 1, slots_full=full)
        plan.level(slots_full=full)
        if rng.random() < 0.05:
            plan.pulse(rng.choice(cycles), "flush")
        gap = rng.choice([0, 1, 2, 3, 3, 4])
        if gap:
            plan.idle(1)
            plan.level(slots_full=0)
            plan.idle(gap - 1)
        else:
            plan.level(slots_full=0)
    plan.idle(3)
    results = await run(dut, plan, latency=4, rng=rng)
    expect_counts(results, push=30, drop_space=10, none=30)


@cocotb.test()
async def full_buffer(dut):
    """A held reader fills the buffer: frames are dropped whole and never overwrite held words."""
    rng = random.Random(5)
    size = 1 << int(dut.ADDR_W.value)
    plan = Plan(rng)
    plan.level(hold=1)
    total = 0
    while total < size * 2:
        data = build_frame(rng, rng.choice([L2, IPV4, IPV6]), SYNC,
                           size=rng.choice([60, 90, 110, 124]))
        plan.frame(data)
        total += (len(data) + 1) // 2 + HEADER_WORDS
        plan.idle(3)
    # fill to the last word: release everything, then frames of known size with the reader held
    plan.level(hold=0)
    plan.idle(40)
    plan.level(hold=1)
    plan.idle(2)
    for _ in range(size // 64 + 2):
        plan.frame(build_frame(rng, L2, FOLLOW_UP, size=124))
        plan.idle(3)
    plan.level(hold=0)
    plan.idle(60)
    plan.level(hold=1)
    # room freed while a frame is written
    for _ in range(4):
        plan.frame(build_frame(rng, IPV4, ANNOUNCE, size=120))
        plan.idle(3)
    plan.level(hold=0)
    for _ in range(60):
        plan.frame(build_frame(rng, IPV6, SYNC, size=rng.choice([106, 120])))
        plan.idle(rng.choice([0, 1, 3, 4]))
    plan.idle(20)
    results = await run(dut, plan, latency=30, rng=rng)
    expect_counts(results, push=20, drop_space=5)


@cocotb.test()
async def exact_fit(dut):
    """A frame that takes the last free word is stored, and the next word finds the buffer full."""
    rng = random.Random(6)
    size = 1 << int(dut.ADDR_W.value)
    plan = Plan(rng)
    plan.level(hold=1)
    unit = 62 if size > 62 else 30
    used = 0
    while size - used > unit + 62:
        plan.frame(build_frame(rng, L2, SYNC, size=unit * 2))
        plan.idle(3)
        used += unit + HEADER_WORDS
    rest = size - used - HEADER_WORDS
    plan.frame(build_frame(rng, IPV6, FOLLOW_UP, size=2 * rest - 1))
    plan.idle(3)
    plan.frame(build_frame(rng, L2, SYNC, size=60))
    plan.idle(3)
    plan.level(hold=0)
    plan.idle(size // 4)
    plan.frame(build_frame(rng, L2, SYNC, size=60))
    plan.idle(2)
    results = await run(dut, plan, latency=1, rng=rng)
    counts = expect_counts(results, push=2, drop_space=1)
    assert results[-3:] == ["push", "drop_space", "push"], f"{results[-3:]} {counts}"


@cocotb.test()
async def slots_full(dut):
    """slots_full in the decision cycle drops for space, in the cycles around it it does not."""
    rng = random.Random(7)
    plan = Plan(rng)
    for i in range(60):
        data = build_frame(rng, rng.choice([L2, IPV4, IPV6]), rng.choice([SYNC, ANNOUNCE]))
        cycles = plan.frame(data, status=rng.choice([0, 0, 0, 4]))
        last = cycles[-1]
        plan.idle(4)
        edge = rng.choice(["none", "over", "rise1", "fall1", "fall2", "before", "after"])
        if edge == "over":
            plan.set(last - 3, last + 4, slots_full=1)
        elif edge == "rise1":
            plan.set(last + 1, last + 4, slots_full=1)
        elif edge == "fall1":
            plan.set(last - 5, last + 1, slots_full=1)
        elif edge == "fall2":
            plan.set(last - 5, last + 2, slots_full=1)
        elif edge == "before":
            plan.set(last - 8, last, slots_full=1)
        elif edge == "after":
            plan.set(last + 4, last + 5, slots_full=1)
    results = await run(dut, plan, rng=rng)
    expect_counts(results, push=10, drop_space=10)


@cocotb.test()
async def flush_and_link(dut):
    """Flush at every place in a frame, the egress link down at the first word, mode changes."""
    rng = random.Random(8)
    plan = Plan(rng)
    for i in range(140):
        forwardable = rng.random() < 0.8
        data = build_frame(rng, rng.choice([L2, IPV4, IPV6]), rng.choice([SYNC, FOLLOW_UP]))
        if not forwardable:
            data = rng.choice([non_ptp_frame(rng, 80), build_frame(rng, L2, SYNC, version=1)])
        case = rng.choice(["flush_first", "flush_mid", "flush_last", "flush_after1",
                           "flush_after2", "flush_after3", "flush_after4", "link_down",
                           "link_falls",
                           "link_returns", "mode_off", "mode_off_link_down", "mode_falls",
                           "mode_rises", "plain"])
        if case in ("link_down", "link_returns", "mode_off_link_down"):
            plan.level(link=0)
        if case in ("mode_off", "mode_off_link_down", "mode_rises"):
            plan.level(mode=0)
        cycles = plan.frame(data, status=rng.choice([0, 0, 0, 0, 1]))
        first, last = cycles[0], cycles[-1]
        mid = rng.choice(cycles[1:-1])
        plan.idle(5)
        if case == "flush_first":
            plan.pulse(first, "flush")
        elif case == "flush_mid":
            plan.pulse(mid, "flush")
        elif case == "flush_last":
            plan.pulse(last, "flush")
        elif case.startswith("flush_after"):
            plan.pulse(last + int(case[-1]), "flush")
        elif case == "link_falls":
            plan.set(mid, last + 4, link=0)
            plan.pulse(mid, "flush")
        elif case == "link_returns":
            plan.set(mid, last + 4, link=1)
        elif case == "mode_falls":
            # a commit of boundary mode flushes in its commit cycle
            plan.set(mid, last + 4, mode=0)
            plan.pulse(mid, "flush")
        elif case == "mode_rises":
            plan.set(mid, last + 4, mode=1)
        elif case == "mode_off":
            plan.pulse(rng.choice([first, mid, last]), "flush")
            plan.set(first, last + 4, slots_full=rng.randrange(2))
        plan.level(link=1, mode=1)
    results = await run(dut, plan, rng=rng)
    expect_counts(results, push=10, drop_flush=15, none=10)


@cocotb.test()
async def steps(dut):
    """A step before, at the first word, inside, at the last word, up to the push and after it."""
    rng = random.Random(9)
    plan = Plan(rng)
    for i in range(70):
        data = build_frame(rng, rng.choice([L2, IPV4, IPV6]), rng.choice([SYNC, DELAY_REQ,
                                                                           ANNOUNCE]))
        cycles = plan.frame(data)
        first, last = cycles[0], cycles[-1]
        plan.idle(rng.choice([3, 4, 6]))
        where = rng.choice(["none", "before", "first", "mid", "last", "push1", "push2",
                            "push3", "after4", "two"])
        if where == "before":
            plan.pulse(first - 1, "step")
        elif where == "first":
            plan.pulse(first, "step")
        elif where == "mid":
            plan.pulse(rng.choice(cycles[1:-1]), "step")
        elif where == "last":
            plan.pulse(last, "step")
        elif where == "push1":
            plan.pulse(last + 1, "step")
        elif where == "push2":
            plan.pulse(last + 2, "step")
        elif where == "push3":
            plan.pulse(last + 3, "step")
        elif where == "after4":
            plan.pulse(last + 4, "step")
        elif where == "two":
            plan.pulse(first + 1, "step")
            plan.pulse(last - 1, "step")
    results = await run(dut, plan, rng=rng)
    expect_counts(results, push=40)


@cocotb.test()
async def random_traffic(dut):
    """Random frames and random control levels and pulses, with gaps inside frames."""
    rng = random.Random(10)
    plan = Plan(rng)
    for i in range(560):
        r = rng.random()
        if r < 0.55:
            data = build_frame(rng, rng.choice([L2, IPV4, IPV6]),
                               rng.choice([SYNC, DELAY_REQ, FOLLOW_UP, DELAY_RESP, ANNOUNCE,
                                           SIGNALING]),
                               size=rng.choice([None, None, None, rng.randrange(40, 200)]))
        elif r < 0.7:
            data = rng.choice(classification_frames(random.Random(rng.random())))[0]
        elif r < 0.9:
            data = non_ptp_frame(rng)
        else:
            data = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 30)))
        plan.level(mode=int(rng.random() > 0.05), link=int(rng.random() > 0.05),
                   slots_full=int(rng.random() < 0.05))
        if rng.random() < 0.05:
            plan.level(hold=int(rng.random() < 0.3))
        cycles = plan.frame(data, status=rng.choice([0] * 30 + [1, 2, 4, 8]),
                            ts_valid=int(rng.random() < 0.9),
                            gap_chance=0.1 if rng.random() < 0.2 else 0.0)
        if rng.random() < 0.05:
            plan.pulse(rng.choice(cycles), "flush")
        if rng.random() < 0.2:
            plan.pulse(rng.choice(cycles), "step")
        plan.idle(rng.choice([0, 1, 2, 3, 3, 4, 4, 6]))
    plan.level(mode=1, link=1, slots_full=0, hold=0)
    plan.idle(20)
    results = await run(dut, plan, latency=20, rng=rng)
    expect_counts(results, push=100, drop_space=5, drop_flush=5, none=100)


@cocotb.test()
async def long_frames(dut):
    """Frames up to and past the buffer and the length field, each into an empty buffer."""
    rng = random.Random(11)
    plan = Plan(rng)
    # 2,044 bytes and the two header words fill the 1,024 words
    sizes = [1522, 1523, 2043, 2044, 2045, 2046, 2047, 2048, 2049, 2500]
    for size in sizes:
        plan.frame(build_frame(rng, rng.choice([L2, IPV4, IPV6]), FOLLOW_UP, size=size))
        plan.idle(40)
    results = await run(dut, plan, latency=20, rng=rng)
    if int(dut.ADDR_W.value) == 10:
        assert results == ["push"] * 4 + ["drop_space"] * 6, results
    else:
        assert results == ["drop_space"] * len(sizes), results


@cocotb.test()
async def gaps(dut):
    """Frames 0 to 4 idle cycles behind a committed frame: fewer than 3 are not stored."""
    rng = random.Random(12)
    plan = Plan(rng)
    expected = []

    def ptp(transport=None):
        # at most 55 buffer words, so that each fits the small buffer alone
        return build_frame(rng, transport if transport is not None else rng.choice([L2, IPV4, IPV6]),
                           rng.choice([SYNC, DELAY_REQ, FOLLOW_UP]))

    for gap in (0, 1, 2, 3, 4) * 3:
        plan.frame(ptp())
        plan.idle(gap)
        plan.frame(ptp())
        plan.idle(6)
        expected += ["push", "drop_space" if gap < 3 else "push"]
    # a frame that is not committed leaves the next one its place
    for gap in (0, 1, 2):
        plan.frame(non_ptp_frame(rng, 80))
        plan.idle(gap)
        plan.frame(ptp())
        plan.idle(6)
        plan.frame(ptp(), status=1)
        plan.idle(gap)
        plan.frame(ptp())
        plan.idle(6)
        cycles = plan.frame(ptp())
        plan.idle(gap)
        plan.frame(ptp())
        plan.idle(6)
        plan.set(cycles[-1] + 1, cycles[-1] + 2, slots_full=1)
        expected += [None, "push", None, "push", "drop_space", "push"]
    # a refused frame commits nothing, so the one right behind it is stored
    for gap in (0, 1, 2):
        plan.frame(ptp())
        plan.idle(1)
        plan.frame(ptp())
        plan.idle(gap)
        plan.frame(ptp())
        plan.idle(6)
        expected += ["push", "drop_space", "push"]
    # a frame that would not be forwarded is refused without a count
    for gap in (0, 1, 2):
        plan.frame(ptp())
        plan.idle(gap)
        plan.frame(build_frame(rng, L2, SYNC, version=1))
        plan.idle(3)
        plan.frame(ptp())
        plan.idle(6)
        expected += ["push", None, "push"]
    results = await run(dut, plan, latency=3, rng=rng)
    assert results == expected, f"outcomes {results}, expected {expected}"

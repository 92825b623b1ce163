"""1000BASE-X PCS: the link partner, the SerDes and the Clause 36 processes of the block."""

from collections import deque

from . import code8b10b as cg
from .code8b10b import Encoder, Decoder

CFG_FD = 1 << 5
CFG_ACK = 1 << 14
IDLE_WORDS_MIN = 6


class PcsTx:
    """Two code groups per word, lane 0 first. Frames are Ethernet frames with FCS.

    `preamble` is the number of 0x55 octets between /S/ and the SFD, and `idle_words`
    the least number of idle words between frames (IDLE_WORDS_MIN when None). A
    preamble of 0 and one idle word give the shortest spacing the block's PCS and MAC
    RX take, where /S/ stands for the one preamble octet.
    """

    def __init__(self, preamble=6, idle_words=None):
        self.encoder = Encoder()
        self.frames = deque()
        self.groups = deque()
        self.config = None
        self.config_second = False
        self.config_last = 0
        self.config_c1 = True
        self.idle_words = IDLE_WORDS_MIN
        self.preamble = preamble
        self.min_idle_words = idle_words
        self._idle = {}

    def queue(self, frame, tag=None):
        self.frames.append((frame, tag))

    def busy(self):
        return bool(self.groups) or bool(self.frames)

    def _load(self, frame, tag):
        groups = [(cg.K27_7, True, False)] + [(0x55, False, False)] * self.preamble
        groups.append((0xD5, False, True))
        groups += [(b, False, False) for b in frame]
        groups += [(cg.K29_7, True, False), (cg.K23_7, True, False)]
        if len(groups) % 2:
            groups.append((cg.K23_7, True, False))
        self.groups.extend(groups)
        self.tag = tag

    def word(self):
        """Return (word, sfd) where sfd is (lane, tag) when the SFD is in this word."""
        # an ordered set is always finished (IEEE 802.3, Figure 36-5), so a
        # /C/ that has started sends its second half with the last value
        if self.config is not None:
            self.config_last = self.config
        elif not self.config_second:
            self.config_c1 = True
        if (self.config is not None or self.config_second) and not self.groups:
            if not self.config_second:
                pair = [(cg.K28_5, True), (cg.D21_5 if self.config_c1 else cg.D2_2, False)]
            else:
                pair = [(self.config_last & 0xFF, False), (self.config_last >> 8, False)]
                self.config_c1 = not self.config_c1
            self.config_second = not self.config_second
            return self._encode(pair), None
        gap = IDLE_WORDS_MIN if self.min_idle_words is None else self.min_idle_words
        if not self.groups and self.frames and self.idle_words >= gap:
            self._load(*self.frames.popleft())
        if not self.groups:
            self.idle_words += 1
            rd = self.encoder.rd
            if rd not in self._idle:
                second = cg.D5_6 if rd == cg.POS else cg.D16_2
                word = self._encode([(cg.K28_5, True), (second, False)])
                self._idle[rd] = (word, self.encoder.rd)
            word, self.encoder.rd = self._idle[rd]
            return word, None
        sfd = None
        pair = []
        for lane in range(2):
            octet, k, is_sfd = self.groups.popleft()
            if is_sfd:
                sfd = (lane, self.tag)
            pair.append((octet, k))
        if not self.groups:
            self.idle_words = 0
        return self._encode(pair), sfd

    def _encode(self, pair):
        low = self.encoder.code(pair[0][0], pair[0][1])
        high = self.encoder.code(pair[1][0], pair[1][1])
        return low | (high << 10)


class TxModel:
    """The block's Clause 36 transmit process, one code group at a time.

    Ordered sets of more than one group start at even positions (lane 0).
    The /C/ word is the tx_config value seen when the set starts.
    """

    def __init__(self):
        self.enc = Encoder(cg.NEG)
        self.state = "IDLE"
        self.c2 = False
        self.pending = []

    def _idle(self):
        positive = self.enc.rd == cg.POS
        return [(cg.K28_5, True), (cg.D5_6 if positive else cg.D16_2, False)]

    def _lane(self, en, er, d, odd):
        s = self.state
        if s == "PACKET":
            if en:
                return (cg.K30_7, True) if er else (d, False)
            if not er:
                self.state = "NEED_R"
                return (cg.K29_7, True)
            self.state = "EXTEND"
            return (cg.K29_7 if d == 0x0F else cg.K30_7, True)
        if s == "EXTEND":
            if en:
                return (cg.K30_7, True)
            if er:
                return (cg.K23_7 if d == 0x0F else cg.K30_7, True)
        # end of packet delimiter, with one more /R/ when the first is even
        self.state = "XMIT" if odd else "NEED_R2"
        return (cg.K23_7, True)

    def word(self, en, er, d, xmit, cfg):
        groups = []
        if self.pending:
            groups = self.pending
            self.pending = []
        elif xmit == "CONFIG":
            groups = [(cg.K28_5, True), (cg.D2_2 if self.c2 else cg.D21_5, False)]
            self.pending = [(cfg & 0xFF, False), (cfg >> 8, False)]
            self.c2 = not self.c2
            self.state = "IDLE"
        elif xmit == "IDLE" or (self.state == "IDLE" and (any(en) or any(er))):
            self.state = "IDLE"
            groups = None
        elif self.state in ("IDLE", "XMIT"):
            if en[0]:
                self.state = "PACKET"
                second = (cg.K30_7, True) if er[0] else self._lane(en[1], er[1], d[1], True)
                groups = [(cg.K27_7, True), second]
            elif en[1]:
                self.state = "PACKET"
                groups = [(cg.K30_7, True), (cg.K30_7, True)]
            else:
                self.state = "XMIT"
                groups = None
        else:
            first = self._lane(en[0], er[0], d[0], False)
            groups = [first, self._lane(en[1], er[1], d[1], True)]
        if groups is None:
            groups = self._idle()
        codes = [self.enc.code(o, k) for o, k in groups]
        return codes[0] | (codes[1] << 10), groups


class PcsRx:
    """Decoder of a lane-aligned word stream (the block's own TX port).

    step() returns a list of events: ("config", reg), ("idle",), ("frame", dict)
    and ("error", text).
    """

    def __init__(self):
        self.decoder = Decoder()
        self.position = 0
        self.pending = []
        self.frame = None
        self.code_errors = 0
        self.disparity_errors = 0
        self._idle = {}

    def step(self, word, stamp):
        # idle words between frames are looked up, they are nearly every word
        if self.frame is None and not self.pending:
            key = (word, self.decoder.rd)
            hit = self._idle.get(key)
            if hit is not None:
                self.decoder.rd = hit
                return [("idle",)]
            rd = self.decoder.rd
            events = self._step(word, stamp)
            if events == [("idle",)] and not self.pending and self.frame is None:
                self._idle[(word, rd)] = self.decoder.rd
            return events
        return self._step(word, stamp)

    def _step(self, word, stamp):
        events = []
        for lane in range(2):
            value = (word >> (10 * lane)) & 0x3FF
            octet, k, code_err, disp_err = self.decoder.code(value)
            self.code_errors += code_err
            self.disparity_errors += disp_err
            self._group(octet, k, code_err or disp_err, lane, stamp, events)
        return events

    def _group(self, octet, k, bad, lane, stamp, events):
        if self.frame is not None:
            if k and octet == cg.K29_7:
                events.append(("frame", self.frame))
                self.frame = None
                self.pending = []
                return
            if k or bad:
                self.frame["errors"].append(f"code group {octet:#04x} k={k} in frame")
                if k and octet == cg.K28_5:
                    events.append(("frame", self.frame))
                    self.frame = None
                    self.pending = [(octet, k, lane)]
                return
            frame = self.frame
            frame["octets"] += 1
            if frame["sfd_word"] is None:
                if frame["octets"] < 7:
                    if octet != 0x55:
                        frame["errors"].append(f"preamble octet {octet:#04x}")
                elif octet == 0xD5:
                    frame["sfd_word"] = stamp
                    frame["sfd_lane"] = lane
                else:
                    frame["errors"].append(f"missing SFD, got {octet:#04x}")
                    frame["sfd_word"] = -1
            else:
                frame["data"].append(octet)
            return
        if k and octet == cg.K27_7:
            if lane != 0:
                events.append(("error", "/S/ in lane 1"))
            self.frame = dict(start_word=stamp, sfd_word=None, sfd_lane=None,
                              data=bytearray(), octets=0, errors=[])
            self.pending = []
            return
        self.pending.append((octet, k, lane))
        if self.pending[0][:2] != (cg.K28_5, True) or self.pending[0][2] != 0:
            self.pending = []
            if bad:
                events.append(("error", "invalid code group outside a frame"))
            return
        if len(self.pending) == 2 and self.pending[1][0] in (cg.D5_6, cg.D16_2):
            events.append(("idle",))
            self.pending = []
        elif len(self.pending) == 4:
            if self.pending[1][0] in (cg.D21_5, cg.D2_2):
                events.append(("config", self.pending[2][0] | (self.pending[3][0] << 8)))
            self.pending = []


class AnPartner:
    """Clause 37 auto-negotiation of the link partner, counted in words."""

    def __init__(self, link_timer, ability=CFG_FD, enabled=True):
        self.link_timer = link_timer
        self.ability = ability
        self.enabled = enabled
        self.restart()

    def restart(self):
        self.state = "AN_RESTART" if self.enabled else "LINK_OK"
        self.timer = 0
        self.history = deque(maxlen=3)
        self.idle_count = 0
        self.partner = None
        self.restarts = getattr(self, "restarts", -1) + 1

    def tx_config(self):
        """Config word to send, or None for idle and data."""
        return {"AN_RESTART": 0,
                "ABILITY_DETECT": self.ability,
                "ACK_DETECT": self.ability | CFG_ACK,
                "COMPLETE_ACK": self.ability | CFG_ACK}.get(self.state)

    def link_ok(self):
        return self.state == "LINK_OK"

    def step(self, events):
        self.timer += 1
        for event in events:
            if event[0] == "config":
                self.history.append(event[1])
                self.idle_count = 0
            elif event[0] == "idle":
                self.idle_count += 1
                self.history.clear()
        match = len(self.history) == 3 and len(set(self.history)) == 1
        reg = self.history[-1] if self.history else None
        state = self.state
        if not self.enabled:
            return
        if state == "AN_RESTART":
            if self.timer >= self.link_timer:
                self._go("ABILITY_DETECT")
        elif state == "ABILITY_DETECT":
            if match and reg & ~CFG_ACK:
                self.partner = reg & ~CFG_ACK
                self._go("ACK_DETECT")
        elif state == "ACK_DETECT":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif match and reg & CFG_ACK and (reg & ~CFG_ACK) == self.partner:
                self._go("COMPLETE_ACK")
        elif state == "COMPLETE_ACK":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif self.timer >= self.link_timer:
                self._go("IDLE_DETECT")
        elif state == "IDLE_DETECT":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif self.timer >= self.link_timer and self.idle_count >= 3:
                self._go("LINK_OK")
        elif state == "LINK_OK":
            if match:
                self.restart()

    def _go(self, state):
        self.state = state
        self.timer = 0
        self.history.clear()


class SerdesRx:
    """The block's RX SerDes: word framing of the partner's bit stream.

    Bits of partner word m, position j, reach the block's RX plane at
    phase + 16 ns * m + 800 ps * j + link delay. The recovered clock sits
    `divider` bits late on that grid (new at every link-up), and a bit that
    would sit at position j sits at j + slips. The slip count survives a loss
    of signal and a link-up, and only the receiver reset (rst_rx) clears it.

    The 16 words after a slip can be wrong. By default they are a burst of
    random words of random length, after which the new boundary holds. With
    late_boundary the old boundary holds for a random number of words
    instead, and the words up to two after the change are random half of the
    time. Slips closer than min_slip_gap cycles are recorded as violations,
    across a receiver reset too.

    Unit benches feed the partner's code groups as a bit stream (restart,
    push_groups, next_word); the link model calls word() with its own words.
    """

    def __init__(self, rng, garbage_cycles=16, min_slip_gap=32, late_boundary=False):
        self.rng = rng
        self.garbage_cycles = garbage_cycles
        self.min_slip_gap = min_slip_gap
        self.late_boundary = late_boundary
        self.divider = 0
        self.slips = 0
        self.applied = 0
        self.garbage_left = 0
        self.settle_left = 0
        self.apply_at = 0
        self.last_slip = None
        self.violations = []
        self.total_slips = 0
        self.resets = []
        self.bits = []
        self.bits_base = 0
        self.next_index = 0
        self.cycle = 0

    def link_up(self, divider=None):
        self.divider = self.rng.randrange(20) if divider is None else divider
        self.garbage_left = 0
        self.settle_left = 0
        self.applied = self.slips
        return self.divider

    def reset(self, cycle):
        """rst_rx sampled high at edge `cycle`: the count restarts at no slip."""
        self.slips = 0
        self.applied = 0
        self.garbage_left = 0
        self.settle_left = 0
        self.resets.append(cycle)

    def slip(self, cycle, committed=0):
        """Bit-slip pulse sampled at edge `cycle`; `committed` words after it are already out."""
        if self.last_slip is not None and cycle - self.last_slip < self.min_slip_gap:
            self.violations.append((cycle, cycle - self.last_slip))
        self.last_slip = cycle
        self.slips = (self.slips + 1) % 20
        self.total_slips += 1
        if self.late_boundary:
            self.settle_left = self.garbage_cycles
            self.apply_at = self.rng.randrange(1, self.garbage_cycles)
        else:
            self.applied = self.slips
            self.garbage_left = self.rng.randint(0, max(0, self.garbage_cycles - committed))

    def word(self, index, words):
        """Word sampled at grid edge `index`; words(m) gives partner word m."""
        garbage = False
        if self.late_boundary and self.settle_left:
            elapsed = self.garbage_cycles - self.settle_left
            if elapsed == self.apply_at:
                self.applied = self.slips
            garbage = elapsed < self.apply_at + 2 and self.rng.random() < 0.5
            self.settle_left -= 1
        elif self.garbage_left:
            self.garbage_left -= 1
            return self.rng.getrandbits(20)
        offset = 20 * index + self.divider - self.applied
        m, shift = divmod(offset, 20)
        pair = words(m) | (words(m + 1) << 20)
        if garbage:
            return self.rng.getrandbits(20)
        return (pair >> shift) & 0xFFFFF

    # bit-stream front end
    def restart(self, offset):
        """A new stream after link-up, its first word starting `offset` bits in; slips are kept."""
        self.bits = []
        self.bits_base = 0
        self.next_index = 0
        self.link_up(offset + self.slips)

    def push_groups(self, groups):
        for group in groups:
            self.bits.extend((group >> i) & 1 for i in range(10))

    def push_word(self, word):
        self.bits.extend((word >> i) & 1 for i in range(20))

    def _position(self):
        return 20 * self.next_index + self.divider - self.applied

    def available(self):
        return self.bits_base + len(self.bits) - self._position()

    def _stream_word(self, m):
        first = 20 * m - self.bits_base
        value = 0
        for i in range(20):
            if 0 <= first + i < len(self.bits):
                value |= self.bits[first + i] << i
        return value

    def pulse(self):
        self.slip(self.cycle)

    def next_word(self):
        """The word driven after this clk_rx edge."""
        self.cycle += 1
        word = self.word(self.next_index, self._stream_word)
        self.next_index += 1

        # drop consumed bits from time to time
        keep_from = 20 * (self.next_index - 3)
        if keep_from - self.bits_base > 4000:
            del self.bits[:keep_from - self.bits_base]
            self.bits_base = keep_from
        return word


class Aligner:
    """Comma alignment by bit-slip, as a receiver on the model's side would do it."""

    def __init__(self, gap=32):
        self.gap = gap
        self.wait = 0
        self.previous = 0
        self.aligned = False

    def step(self, word):
        """Return True when a bit-slip pulse is wanted after this word."""
        pair = self.previous | (word << 20)
        self.previous = word
        if self.wait:
            self.wait -= 1
            return False
        for position in range(20):
            if cg.is_comma((pair >> position) & 0x3FF):
                # ordered sets start in lane 0, so only position 0 is word aligned
                self.aligned = position == 0
                if self.aligned:
                    return False
                self.wait = self.gap
                return True
        return False


def expected_slide(comma_pos):
    """Slips needed to bring a comma at stream position comma_pos to bit 0."""
    return (20 - comma_pos) % 20


class SyncModel:
    """Clause 36 synchronization state machine (Figure 36-9), signal_detect
    taken as OK. step() takes one code group with the running disparity in
    force before it and returns True while sync_status is OK."""

    def __init__(self, acquired=False):
        # an acquired link starts just before an even group
        self.state = "SYNC_ACQUIRED" if acquired else "LOSS_OF_SYNC"
        self.level = 1
        self.alternate = False
        self.good_cgs = 0
        self.rx_even = False

    def ok(self):
        return self.state == "SYNC_ACQUIRED"

    def step(self, code, rd):
        status, _, is_k = cg.classify(code, rd)
        comma = cg.is_comma(code)
        cgbad = status != "ok" or (comma and self.rx_even)
        data = status == "ok" and not is_k
        state = self.state

        if state == "LOSS_OF_SYNC":
            if comma:
                self.state = "COMMA_DETECT_1"
        elif state.startswith("COMMA_DETECT_"):
            index = int(state[-1])
            if not data:
                self.state = "LOSS_OF_SYNC"
            elif index == 3:
                self.state, self.level, self.alternate = "SYNC_ACQUIRED", 1, False
            else:
                self.state = f"ACQUIRE_SYNC_{index}"
        elif state.startswith("ACQUIRE_SYNC_"):
            index = int(state[-1])
            if cgbad:
                self.state = "LOSS_OF_SYNC"
            elif comma and not self.rx_even:
                self.state = f"COMMA_DETECT_{index + 1}"
        elif cgbad:
            # SYNC_ACQUIRED_n, one level down
            if self.level == 4:
                self.state = "LOSS_OF_SYNC"
            self.level = min(self.level + 1, 4)
            self.alternate, self.good_cgs = False, 0
        elif self.level > 1:
            # SYNC_ACQUIRED_nA, four good groups in a row go one level up
            if not self.alternate:
                self.alternate, self.good_cgs = True, 1
            elif self.good_cgs == 3:
                self.level, self.alternate, self.good_cgs = self.level - 1, False, 0
            else:
                self.good_cgs += 1

        if self.state.startswith("COMMA_DETECT_"):
            self.rx_even = True
        else:
            self.rx_even = not self.rx_even
        return self.ok()


class ReceiveModel:
    """Clause 36 receive state machine (Figures 36-7a and 36-7b), one code
    group at a time.

    A group is a tuple (octet, is_k, status) with status 'ok', 'disp' or
    'code'. The end-of-packet checks look at the group and the two after it
    by identity only, so a group with a disparity error still counts there.
    Outputs (rx_dv, rx_er, rxd) per group come out once its two successors
    are known. RUDI indications are collected in `rudi`.
    """

    def __init__(self):
        self.state = "LINK_FAILED"
        self.dv = 0
        self.er = 0
        self.rxd = 0
        self.receiving = False
        self.queue = []
        self.out = []
        self.rudi = []
        self.lo = 0

    # PUDI(/x/): a valid group in the right column
    @staticmethod
    def k(g, octet):
        return g[2] == "ok" and g[1] and g[0] == octet

    @staticmethod
    def d(g, octet=None):
        return g[2] == "ok" and not g[1] and (octet is None or g[0] == octet)

    # identity for check_end
    @staticmethod
    def ik(g, octet):
        return g[2] != "code" and g[1] and g[0] == octet

    @staticmethod
    def idd(g, octet=None):
        return g[2] != "code" and not g[1] and (octet is None or g[0] == octet)

    def feed(self, group, even, sync_ok=True, xmit="DATA", carrier=True):
        self.queue.append((group, even, sync_ok, xmit, carrier))
        while len(self.queue) >= 3:
            g, even, sync_ok, xmit, carrier = self.queue[0]
            self._step(g, even, sync_ok, xmit, carrier, self.queue[1][0], self.queue[2][0])
            self.queue.pop(0)

    def _clear(self):
        self.receiving, self.dv, self.er = False, 0, 0

    def _enter_invalid(self, xmit):
        if xmit == "CONFIG":
            self.rudi.append("INVALID")
        if xmit == "DATA":
            self.receiving = True
        self.state = "RX_INVALID"

    def _enter_idle(self):
        self._clear()
        self.rudi.append("I")
        self.state = "IDLE_D"

    def _enter_sop(self):
        self.receiving, self.dv, self.er, self.rxd = True, 1, 0, 0x55
        self.state = "FRAME"

    def _step(self, g, even, sync_ok, xmit, carrier, n1, n2):
        k, d, ik, idd = self.k, self.d, self.ik, self.idd
        if not sync_ok:
            if xmit != "DATA":
                self.rudi.append("INVALID")
            if self.receiving:
                self.receiving = False
                self.er = 1
            else:
                self.dv, self.er = 0, 0
            self.state = "LINK_FAILED"
            self.out.append((self.dv, self.er, self.rxd))
            return
        s = self.state
        if s == "LINK_FAILED":
            self._clear()
            self.state = "WAIT_FOR_K"
        elif s == "WAIT_FOR_K":
            self._clear()
            if k(g, cg.K28_5) and even:
                self.state = "RX_K"
        elif s == "RX_K":
            if d(g, cg.D21_5) or d(g, cg.D2_2):
                self._clear()
                self.state = "RX_CB"
            elif xmit == "DATA" or d(g):
                self._enter_idle()
            else:
                self._enter_invalid(xmit)
        elif s == "RX_CB":
            if d(g):
                self.lo = g[0]
                self.state = "RX_CC"
            else:
                self._enter_invalid(xmit)
        elif s == "RX_CC":
            if d(g):
                self.rudi.append(("C", self.lo | (g[0] << 8)))
                self.state = "RX_CD"
            else:
                self._enter_invalid(xmit)
        elif s in ("RX_CD", "RX_INVALID"):
            if k(g, cg.K28_5) and even:
                self._clear()
                self.state = "RX_K"
            elif s == "RX_CD":
                self._enter_invalid(xmit)
            elif even:
                self._clear()
                self.state = "WAIT_FOR_K"
        elif s == "IDLE_D":
            if k(g, cg.K28_5):
                self._clear()
                self.state = "RX_K"
            elif xmit != "DATA":
                self._enter_invalid(xmit)
            elif not carrier:
                self._clear()
                self.state = "RX_K"
            elif k(g, cg.K27_7):
                self._enter_sop()
            else:
                self.receiving, self.er, self.rxd = True, 1, 0x0E
                self.state = "FALSE_CARRIER"
        elif s == "FALSE_CARRIER":
            if k(g, cg.K28_5) and even:
                self._clear()
                self.state = "RX_K"
        elif s == "FRAME":
            self._receive(g, even, n1, n2)
        elif s == "EARLY_END":
            if d(g, cg.D21_5) or d(g, cg.D2_2):
                self._clear()
                self.state = "RX_CB"
            else:
                self._enter_idle()
        elif s == "TRI_RRI":
            if k(g, cg.K28_5):
                self._clear()
                self.state = "RX_K"
        elif s == "TRR_EXTEND":
            if ik(g, cg.K23_7):
                self._epd2(g, n1, n2)
        elif s == "EARLY_END_EXT":
            self._epd2(g, n1, n2)
        elif s == "PACKET_BURST_RRS":
            if k(g, cg.K27_7):
                self._enter_sop()
        elif s == "EXTEND_ERR":
            if k(g, cg.K27_7):
                self._enter_sop()
            elif k(g, cg.K28_5) and even:
                self._clear()
                self.state = "RX_K"
            elif even:
                self._epd2(g, n1, n2)
        self.out.append((self.dv, self.er, self.rxd))

    def _receive(self, g, even, n1, n2):
        ik, idd = self.ik, self.idd
        early_idle = ik(g, cg.K28_5) and idd(n1) and ik(n2, cg.K28_5)
        early_config = ik(g, cg.K28_5) and (idd(n1, cg.D21_5) or idd(n1, cg.D2_2)) and idd(n2, 0x00)
        if even and (early_idle or early_config):
            self.er = 1
            self.state = "EARLY_END"
        elif ik(g, cg.K29_7) and ik(n1, cg.K23_7) and ik(n2, cg.K28_5):
            self._clear()
            self.state = "TRI_RRI"
        elif ik(g, cg.K29_7) and ik(n1, cg.K23_7) and ik(n2, cg.K23_7):
            self.dv, self.er, self.rxd = 0, 1, 0x0F
            self.state = "TRR_EXTEND"
        elif ik(g, cg.K23_7) and ik(n1, cg.K23_7) and ik(n2, cg.K23_7):
            self.er = 1
            self.state = "EARLY_END_EXT"
        elif self.d(g):
            self.er, self.rxd = 0, g[0]
        else:
            self.er = 1

    def _epd2(self, g, n1, n2):
        ik = self.ik
        if ik(g, cg.K23_7) and ik(n1, cg.K23_7) and ik(n2, cg.K23_7):
            self.dv, self.er, self.rxd = 0, 1, 0x0F
            self.state = "TRR_EXTEND"
        elif ik(g, cg.K23_7) and ik(n1, cg.K23_7) and ik(n2, cg.K28_5):
            self._clear()
            self.state = "TRI_RRI"
        elif ik(g, cg.K23_7) and ik(n1, cg.K23_7) and ik(n2, cg.K27_7):
            self.dv, self.rxd = 0, 0x0F
            self.state = "PACKET_BURST_RRS"
        else:
            self.dv, self.rxd = 0, 0x1F
            self.state = "EXTEND_ERR"

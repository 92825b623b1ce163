"""1000BASE-X PCS of the link partner: transmit, aligned receive, Clause 37 and the SerDes."""

from collections import deque

from . import code8b10b as cg
from .code8b10b import Encoder, Decoder

CFG_FD = 1 << 5
CFG_ACK = 1 << 14
IDLE_WORDS_MIN = 6


class PcsTx:
    """Two code groups per word, lane 0 first. Frames are Ethernet frames with FCS."""

    def __init__(self):
        self.encoder = Encoder()
        self.frames = deque()
        self.groups = deque()
        self.config = None
        self.config_second = False
        self.config_last = 0
        self.config_c1 = True
        self.idle_words = IDLE_WORDS_MIN
        self._idle = {}

    def queue(self, frame, tag=None):
        self.frames.append((frame, tag))

    def busy(self):
        return bool(self.groups) or bool(self.frames)

    def _load(self, frame, tag):
        groups = [(cg.K27_7, True, False)] + [(0x55, False, False)] * 6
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
        if not self.groups and self.frames and self.idle_words >= IDLE_WORDS_MIN:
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
    """

    def __init__(self, rng, garbage_cycles=16, min_slip_gap=32):
        self.rng = rng
        self.garbage_cycles = garbage_cycles
        self.min_slip_gap = min_slip_gap
        self.divider = 0
        self.slips = 0
        self.garbage_left = 0
        self.last_slip = None
        self.violations = []
        self.total_slips = 0
        self.resets = []

    def link_up(self, divider=None):
        self.divider = self.rng.randrange(20) if divider is None else divider
        self.garbage_left = 0
        return self.divider

    def reset(self, cycle):
        """rst_rx sampled high at edge `cycle`: the count restarts at no slip."""
        self.slips = 0
        self.garbage_left = 0
        self.last_slip = None
        self.resets.append(cycle)

    def slip(self, cycle, committed=0):
        """Bit-slip pulse sampled at edge `cycle`; `committed` words after it are already out."""
        if self.last_slip is not None and cycle - self.last_slip < self.min_slip_gap:
            self.violations.append((cycle, cycle - self.last_slip))
        self.last_slip = cycle
        self.slips = (self.slips + 1) % 20
        self.total_slips += 1
        self.garbage_left = self.rng.randint(0, max(0, self.garbage_cycles - committed))

    def word(self, index, words):
        """Word sampled at grid edge `index`; words(m) gives partner word m."""
        if self.garbage_left:
            self.garbage_left -= 1
            return self.rng.getrandbits(20)
        offset = 20 * index + self.divider - self.slips
        m, shift = divmod(offset, 20)
        pair = words(m) | (words(m + 1) << 20)
        return (pair >> shift) & 0xFFFFF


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

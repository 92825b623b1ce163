"""Reference model of the 1000BASE-X PCS for the unit tests."""

# The code tables are IEEE 802.3 Clause 36, Tables 36-1a to 36-2, typed in
# column by column. Codes are strings in transmission order, 'abcdeifghj'.

# 5b/6b, columns RD- and RD+ (abcdei)
SIX = {
    0: ("100111", "011000"), 1: ("011101", "100010"), 2: ("101101", "010010"),
    3: ("110001", "110001"), 4: ("110101", "001010"), 5: ("101001", "101001"),
    6: ("011001", "011001"), 7: ("111000", "000111"), 8: ("111001", "000110"),
    9: ("100101", "100101"), 10: ("010101", "010101"), 11: ("110100", "110100"),
    12: ("001101", "001101"), 13: ("101100", "101100"), 14: ("011100", "011100"),
    15: ("010111", "101000"), 16: ("011011", "100100"), 17: ("100011", "100011"),
    18: ("010011", "010011"), 19: ("110010", "110010"), 20: ("001011", "001011"),
    21: ("101010", "101010"), 22: ("011010", "011010"), 23: ("111010", "000101"),
    24: ("110011", "001100"), 25: ("100110", "100110"), 26: ("010110", "010110"),
    27: ("110110", "001001"), 28: ("001110", "001110"), 29: ("101110", "010001"),
    30: ("011110", "100001"), 31: ("101011", "010100"),
}

# 3b/4b for data, columns RD- and RD+ (fghj); 7 has primary and alternate
FOUR = {
    0: ("1011", "0100"), 1: ("1001", "1001"), 2: ("0101", "0101"),
    3: ("1100", "0011"), 4: ("1101", "0010"), 5: ("1010", "1010"),
    6: ("0110", "0110"),
}
FOUR_P7 = ("1110", "0001")
FOUR_A7 = ("0111", "1000")

# the twelve special code groups, Table 36-2, RD- column
SPECIAL_NEG = {
    (28, 0): "0011110100", (28, 1): "0011111001", (28, 2): "0011110101",
    (28, 3): "0011110011", (28, 4): "0011110010", (28, 5): "0011111010",
    (28, 6): "0011110110", (28, 7): "0011111000", (23, 7): "1110101000",
    (27, 7): "1101101000", (29, 7): "1011101000", (30, 7): "0111101000",
}

K28_5 = 0xBC
K_S = 0xFB      # K27.7
K_T = 0xFD      # K29.7
K_R = 0xF7      # K23.7
K_V = 0xFE      # K30.7
D21_5 = 0xB5
D2_2 = 0x42
D5_6 = 0xC5
D16_2 = 0x50


def flip(bits):
    return "".join("1" if b == "0" else "0" for b in bits)


def disparity(bits):
    return bits.count("1") * 2 - len(bits)


def rd_after(bits, rd):
    """Running disparity after a sub-block, rd is 0 for RD- and 1 for RD+."""
    d = disparity(bits)
    if d > 0:
        return 1
    if d < 0:
        return 0
    if bits in ("000111", "0011"):
        return 1
    if bits in ("111000", "1100"):
        return 0
    return rd


def encode_table():
    """{(octet, is_k, rd): (code string, rd after)} for every valid entry."""
    table = {}
    for rd in (0, 1):
        for octet in range(256):
            x, y = octet & 31, octet >> 5
            six = SIX[x][rd]
            rd6 = rd_after(six, rd)
            if y == 7:
                use_alt = (rd6 == 0 and x in (17, 18, 20)) or (rd6 == 1 and x in (11, 13, 14))
                four = (FOUR_A7 if use_alt else FOUR_P7)[rd6]
            else:
                four = FOUR[y][rd6]
            table[(octet, False, rd)] = (six + four, rd_after(four, rd6))
        for (x, y), neg in SPECIAL_NEG.items():
            code = neg if rd == 0 else flip(neg)
            rd_out = rd_after(code[6:], rd_after(code[:6], rd))
            table[((y << 5) | x, True, rd)] = (code, rd_out)
    return table


TABLE = encode_table()
DECODE = {}
for (octet, is_k, rd), (code, rd_out) in TABLE.items():
    DECODE.setdefault((code, rd), (octet, is_k))


def code_to_int(code):
    """Transmission-order string to the 10-bit lane value, 'a' in bit 0."""
    return sum(1 << i for i, b in enumerate(code) if b == "1")


def int_to_code(value):
    return "".join("1" if (value >> i) & 1 else "0" for i in range(10))


def encode(octet, is_k, rd):
    code, rd_out = TABLE[(octet, is_k, rd)]
    return code_to_int(code), rd_out


def rd_of_code(value, rd):
    code = int_to_code(value)
    return rd_after(code[6:], rd_after(code[:6], rd))


def classify(value, rd):
    """('ok'|'disp'|'code', octet, is_k) for a received code group."""
    code = int_to_code(value)
    if (code, rd) in DECODE:
        octet, is_k = DECODE[(code, rd)]
        return "ok", octet, is_k
    if (code, 1 - rd) in DECODE:
        octet, is_k = DECODE[(code, 1 - rd)]
        return "disp", octet, is_k
    return "code", None, None


def has_comma(value):
    code = int_to_code(value)
    return code[:7] in ("0011111", "1100000")


class Encoder:
    """Code-group stream encoder that keeps its running disparity."""

    def __init__(self, rd=0):
        self.rd = rd

    def group(self, octet, is_k=False):
        value, self.rd = encode(octet, is_k, self.rd)
        return value


class SerdesRx:
    """RX side of the SerDes: a bit stream cut into 20-bit words.

    The word boundary moves one bit later for each bit-slip pulse. With k
    pulses since the last rx reset a bit that would sit at position j sits at
    j + k. A link-up gives a new word phase but keeps the slips.
    For 16 cycles after a pulse the words may be wrong, which we model by
    applying the new boundary after a random delay and scrambling the words
    in between. Pulses closer than 32 cycles are recorded as violations.
    """

    MIN_SPACING = 32
    SETTLE = 16

    def __init__(self, rng, offset=0):
        self.rng = rng
        self.bits = []
        self.pos = offset
        self.slips = 0
        self.pending = 0
        self.settle_left = 0
        self.apply_at = 0
        self.cycle = 0
        self.last_pulse = None
        self.violations = []

    def link_up(self, offset):
        """Re-initialise after a link drop: new word phase, slips kept."""
        self.bits = []
        self.pos = offset
        self.pending = 0
        self.settle_left = 0

    def reset_slips(self):
        """rst_rx also resets the SerDes receiver: the boundary returns to no slip."""
        self.pos += self.slips - self.pending
        self.slips = 0
        self.pending = 0
        self.settle_left = 0

    def push_groups(self, groups):
        for g in groups:
            self.bits.extend((g >> i) & 1 for i in range(10))

    def push_word(self, word):
        self.bits.extend((word >> i) & 1 for i in range(20))

    def pulse(self):
        if self.last_pulse is not None and self.cycle - self.last_pulse < self.MIN_SPACING:
            self.violations.append(self.cycle)
        self.last_pulse = self.cycle
        self.slips = (self.slips + 1) % 20
        self.pending += 1
        self.settle_left = self.SETTLE
        self.apply_at = self.rng.randrange(1, self.SETTLE)

    def available(self):
        return len(self.bits) - self.pos

    def next_word(self):
        """The word driven after this clk_rx edge."""
        self.cycle += 1
        garbage = False
        if self.settle_left:
            elapsed = self.SETTLE - self.settle_left
            if elapsed == self.apply_at and self.pending:
                self.pos -= self.pending
                self.pending = 0
            garbage = elapsed < self.apply_at + 2 and self.rng.random() < 0.5
            self.settle_left -= 1
        if self.pos < 0:
            self.pos += 20
            self.bits[0:0] = [0] * 20
        word = 0
        for i in range(20):
            if self.pos + i < len(self.bits):
                word |= self.bits[self.pos + i] << i
        self.pos += 20
        # drop consumed bits from time to time
        if self.pos > 4000:
            del self.bits[:self.pos - 40]
            self.pos = 40
        if garbage:
            word = self.rng.getrandbits(20)
        return word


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
        status, _, is_k = classify(code, rd)
        comma = has_comma(code)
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
            if k(g, K28_5) and even:
                self.state = "RX_K"
        elif s == "RX_K":
            if d(g, D21_5) or d(g, D2_2):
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
            if k(g, K28_5) and even:
                self._clear()
                self.state = "RX_K"
            elif s == "RX_CD":
                self._enter_invalid(xmit)
            elif even:
                self._clear()
                self.state = "WAIT_FOR_K"
        elif s == "IDLE_D":
            if k(g, K28_5):
                self._clear()
                self.state = "RX_K"
            elif xmit != "DATA":
                self._enter_invalid(xmit)
            elif not carrier:
                self._clear()
                self.state = "RX_K"
            elif k(g, K_S):
                self._enter_sop()
            else:
                self.receiving, self.er, self.rxd = True, 1, 0x0E
                self.state = "FALSE_CARRIER"
        elif s == "FALSE_CARRIER":
            if k(g, K28_5) and even:
                self._clear()
                self.state = "RX_K"
        elif s == "FRAME":
            self._receive(g, even, n1, n2)
        elif s == "EARLY_END":
            if d(g, D21_5) or d(g, D2_2):
                self._clear()
                self.state = "RX_CB"
            else:
                self._enter_idle()
        elif s == "TRI_RRI":
            if k(g, K28_5):
                self._clear()
                self.state = "RX_K"
        elif s == "TRR_EXTEND":
            if ik(g, K_R):
                self._epd2(g, n1, n2)
        elif s == "EARLY_END_EXT":
            self._epd2(g, n1, n2)
        elif s == "PACKET_BURST_RRS":
            if k(g, K_S):
                self._enter_sop()
        elif s == "EXTEND_ERR":
            if k(g, K_S):
                self._enter_sop()
            elif k(g, K28_5) and even:
                self._clear()
                self.state = "RX_K"
            elif even:
                self._epd2(g, n1, n2)
        self.out.append((self.dv, self.er, self.rxd))

    def _receive(self, g, even, n1, n2):
        ik, idd = self.ik, self.idd
        early_idle = ik(g, K28_5) and idd(n1) and ik(n2, K28_5)
        early_config = ik(g, K28_5) and (idd(n1, D21_5) or idd(n1, D2_2)) and idd(n2, 0x00)
        if even and (early_idle or early_config):
            self.er = 1
            self.state = "EARLY_END"
        elif ik(g, K_T) and ik(n1, K_R) and ik(n2, K28_5):
            self._clear()
            self.state = "TRI_RRI"
        elif ik(g, K_T) and ik(n1, K_R) and ik(n2, K_R):
            self.dv, self.er, self.rxd = 0, 1, 0x0F
            self.state = "TRR_EXTEND"
        elif ik(g, K_R) and ik(n1, K_R) and ik(n2, K_R):
            self.er = 1
            self.state = "EARLY_END_EXT"
        elif self.d(g):
            self.er, self.rxd = 0, g[0]
        else:
            self.er = 1

    def _epd2(self, g, n1, n2):
        ik = self.ik
        if ik(g, K_R) and ik(n1, K_R) and ik(n2, K_R):
            self.dv, self.er, self.rxd = 0, 1, 0x0F
            self.state = "TRR_EXTEND"
        elif ik(g, K_R) and ik(n1, K_R) and ik(n2, K28_5):
            self._clear()
            self.state = "TRI_RRI"
        elif ik(g, K_R) and ik(n1, K_R) and ik(n2, K_S):
            self.dv, self.rxd = 0, 0x0F
            self.state = "PACKET_BURST_RRS"
        else:
            self.dv, self.rxd = 0, 0x1F
            self.state = "EXTEND_ERR"

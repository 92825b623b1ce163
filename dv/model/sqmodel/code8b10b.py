"""IEEE 802.3 Clause 36 8B/10B code groups, bit a in the low bit."""

# 5B/6B sub-blocks as abcdei strings, (RD-, RD+)
_SIX = [
    ("100111", "011000"), ("011101", "100010"), ("101101", "010010"), ("110001", "110001"),
    ("110101", "001010"), ("101001", "101001"), ("011001", "011001"), ("111000", "000111"),
    ("111001", "000110"), ("100101", "100101"), ("010101", "010101"), ("110100", "110100"),
    ("001101", "001101"), ("101100", "101100"), ("011100", "011100"), ("010111", "101000"),
    ("011011", "100100"), ("100011", "100011"), ("010011", "010011"), ("110010", "110010"),
    ("001011", "001011"), ("101010", "101010"), ("011010", "011010"), ("111010", "000101"),
    ("110011", "001100"), ("100110", "100110"), ("010110", "010110"), ("110110", "001001"),
    ("001110", "001110"), ("101110", "010001"), ("011110", "100001"), ("101011", "010100"),
]
_SIX_K28 = ("001111", "110000")

# 3B/4B sub-blocks as fghj strings, (RD-, RD+)
_FOUR_D = [
    ("1011", "0100"), ("1001", "1001"), ("0101", "0101"), ("1100", "0011"),
    ("1101", "0010"), ("1010", "1010"), ("0110", "0110"), ("1110", "0001"),
]
_FOUR_A7 = ("0111", "1000")
_FOUR_K = [
    ("1011", "0100"), ("0110", "1001"), ("1010", "0101"), ("1100", "0011"),
    ("1101", "0010"), ("0101", "1010"), ("1001", "0110"), ("0111", "1000"),
]

K_CODES = [0x1C | (y << 5) for y in range(8)] + [0xF7, 0xFB, 0xFD, 0xFE]

K28_5 = 0xBC
K23_7 = 0xF7
K27_7 = 0xFB
K29_7 = 0xFD
K30_7 = 0xFE
D5_6 = 0xC5
D16_2 = 0x50
D21_5 = 0xB5
D2_2 = 0x42

NEG = 0
POS = 1


def _end_rd(bits, start):
    ones = bits.count("1")
    if ones * 2 > len(bits) or bits in ("000111", "0011"):
        return POS
    if ones * 2 < len(bits) or bits in ("111000", "1100"):
        return NEG
    return start


def _to_int(bits):
    return sum(1 << i for i, c in enumerate(bits) if c == "1")


def _build():
    encode = {}
    for k in (False, True):
        for octet in range(256):
            if k and octet not in K_CODES:
                continue
            x, y = octet & 0x1F, octet >> 5
            for rd in (NEG, POS):
                six = _SIX_K28[rd] if (k and x == 28) else _SIX[x][rd]
                mid = _end_rd(six, rd)
                if k:
                    four = _FOUR_K[y][mid]
                elif y == 7 and ((mid == NEG and x in (17, 18, 20)) or
                                 (mid == POS and x in (11, 13, 14))):
                    four = _FOUR_A7[mid]
                else:
                    four = _FOUR_D[y][mid]
                end = _end_rd(four, mid)
                encode[(k, octet, rd)] = (_to_int(six + four), end)
    decode = {}
    for (k, octet, rd), (code, end) in encode.items():
        decode.setdefault(code, {})[rd] = (octet, k, end)
    return encode, decode


ENCODE, DECODE = _build()


def int_to_code(value):
    """Lane value to the string in transmission order, 'abcdeifghj'."""
    return "".join("1" if (value >> i) & 1 else "0" for i in range(10))


def code_to_int(code):
    return _to_int(code)


def disparity(code):
    return code.count("1") * 2 - len(code)


def encode(octet, k, rd):
    """(lane value, running disparity after) of one group."""
    return ENCODE[(k, octet, rd)]


def rd_after(value, rd):
    """Running disparity after a received group, valid or not, by the sub-block rules."""
    code = int_to_code(value)
    return _end_rd(code[6:], _end_rd(code[:6], rd))


def classify(value, rd):
    """("ok" | "disp" | "code", octet, k) of a received group under disparity rd."""
    entry = DECODE.get(value, {})
    if rd in entry:
        return "ok", entry[rd][0], entry[rd][1]
    if entry:
        octet, k, _ = next(iter(entry.values()))
        return "disp", octet, k
    return "code", None, None


# the tables keyed as the unit benches read them, codes as transmission-order strings
TABLE = {(octet, k, rd): (int_to_code(value), end) for (k, octet, rd), (value, end) in ENCODE.items()}
DECODE_CODES = {(int_to_code(value), rd): (octet, k)
                for value, entry in DECODE.items() for rd, (octet, k, _) in entry.items()}


class Encoder:
    """Running-disparity encoder, starting at RD- as after reset."""

    def __init__(self, rd=NEG):
        self.rd = rd

    def code(self, octet, k=False):
        value, self.rd = ENCODE[(k, octet, self.rd)]
        return value


class Decoder:
    """Decoder that reports (octet, k, code_error, disparity_error)."""

    def __init__(self):
        self.rd = NEG

    def code(self, value):
        entry = DECODE.get(value)
        if entry is None:
            if self.rd is not None:
                self.rd = rd_after(value, self.rd)
            elif bin(value).count("1") != 5:
                # a receiver that has just started takes the disparity of an unbalanced group
                self.rd = POS if bin(value).count("1") > 5 else NEG
            return 0, False, True, False
        if self.rd in entry:
            octet, k, self.rd = entry[self.rd]
            return octet, k, False, False
        if self.rd is None:
            # a receiver that has just started learns the running disparity from the
            # first group that is valid for one disparity only
            octet, k, rd = next(iter(entry.values()))
            if len(entry) == 1:
                self.rd = rd
            return octet, k, False, False
        other = POS if self.rd == NEG else NEG
        octet, k, self.rd = entry[other]
        return octet, k, False, True


def is_comma(value):
    """True when the code group holds the comma pattern (b..h of K28.1/5/7)."""
    return (value & 0x7F) in (0x7C, 0x03)

"""Reference model of the MAC: frame images, CRC, status and timestamps."""

from fractions import Fraction

from .eth import add_fcs, fcs, fcs_ok  # noqa: F401
from .timefmt import FRAC as SUBNS_PER_NS
from .timefmt import NS_PER_SEC, Timestamp

SUBNS_PER_SEC = NS_PER_SEC * SUBNS_PER_NS
CYCLE_NS = 16
CYCLE_SUBNS = CYCLE_NS * SUBNS_PER_NS

PCS_TX_LATENCY = 4
RX_SFD_LATENCY = 4
LANE_OFFSET_SUBNS = 8 * SUBNS_PER_NS

PREAMBLE = 0x55
SFD = 0xD5
MIN_FRAME = 64

STATUS_CRC = 1 << 0
STATUS_CODE = 1 << 1
STATUS_RUNT = 1 << 2
STATUS_LONG = 1 << 3


def crc_good(octets):
    """True when the last four octets are the FCS of the ones before."""
    return fcs_ok(bytes(octets))


def tx_image(payload):
    """Octets after the SFD that MAC TX must send for a payload."""
    return add_fcs(bytes(payload))


def slide_subns(slide):
    """Bit-slide delay, k * 0.8 ns rounded to 2^-16 ns."""
    return round(Fraction(4, 5) * slide * SUBNS_PER_NS)


def ts_pack(total):
    """Time in 2^-16 ns since the epoch of the counter -> 94-bit timestamp."""
    return Timestamp.from_subns(total).pack()


def ts_unpack(value):
    ns = (value >> 16) & ((1 << 30) - 1)
    assert ns < NS_PER_SEC, f"ns field {ns} out of range"
    return Timestamp.unpack(value).to_subns()


def ts_text(value):
    return f"{value >> 46}s {(value >> 16) & ((1 << 30) - 1)}ns {value & 0xFFFF}/65536"


def tx_timestamp(tod_at_sfd):
    """TX timestamp from the time of day of the cycle that drives the SFD word."""
    return ts_pack(tod_at_sfd + PCS_TX_LATENCY * CYCLE_SUBNS + LANE_OFFSET_SUBNS)


def rx_timestamp(tod_base, phase, log2n, lane, slide):
    """RX timestamp as the specification builds it.

    tod_base is the time of day of the rising clk_ref edge that the recovered
    edge follows by phase (in 16 ns / 2^log2n), all in 2^-16 ns.
    """
    edge = tod_base + (phase << (20 - log2n))
    value = edge - RX_SFD_LATENCY * CYCLE_SUBNS + (LANE_OFFSET_SUBNS if lane else 0)
    return ts_pack(value - slide_subns(slide))


def rx_expected(frame, max_len):
    """Words (data, keep) and status that MAC RX must deliver for one frame.

    frame holds every octet after the SFD, FCS included.
    """
    frame = bytes(frame)
    status = 0 if crc_good(frame) else STATUS_CRC
    if len(frame) > 4:
        data = frame[:-4]
    else:
        # no data octet at all: one octet stands for the frame
        data = frame[:1] if frame else b"\x00"
    words = []
    for i in range(0, len(data), 2):
        pair = data[i:i + 2]
        if len(pair) == 2:
            words.append((pair[0] | (pair[1] << 8), 3))
        else:
            words.append((pair[0], 1))
    length = len(data) + 4
    if length < MIN_FRAME:
        status |= STATUS_RUNT
    if length > max_len:
        status |= STATUS_LONG
    return words, status


def words_octets(words):
    """Octets carried by a list of (data, keep) words."""
    octets = bytearray()
    for data, keep in words:
        octets.append(data & 0xFF)
        if keep == 3:
            octets.append(data >> 8)
    return bytes(octets)

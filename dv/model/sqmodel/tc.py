"""End-to-end transparent clock of the two-port build: forwarding, correction and drops."""

import struct
from dataclasses import dataclass

from . import eth
from .timefmt import FRAC, NS_PER_SEC

# transport codes of the descriptor record
L2 = 0
UDP4 = 1
UDP6 = 2
NAMES = {L2: "l2", UDP4: "udp", UDP6: "udp6"}
CODES = {name: code for code, name in NAMES.items()}

# first PTP byte, and the lengths (destination address to the byte before the FCS)
# from which a frame is forwarded and from which an event frame is corrected
PTP_OFFSET = {L2: 14, UDP4: 42, UDP6: 62}
FORWARD_MIN = {L2: 48, UDP4: 76, UDP6: 96}
CORRECT_MIN = {L2: 58, UDP4: 86, UDP6: 106}
CHECKSUM_OFFSET = {UDP4: 40, UDP6: 60}
CORRECTION_OFFSET = 8
HEADER_LENGTH = 34

CORRECTION_MAX = (1 << 63) - 1
CORRECTION_MIN = -(1 << 63)
MAX_RESIDENCE_RESET = 1_000_000
MAX_RESIDENCE_LIMIT = 999_999_999
CYCLE_NS = 16
ARRIVAL_BITS = 26
DESCRIPTOR_BITS = 98

PEER_L2_DST = bytes.fromhex("0180c200000e")
PEER_IPV4_DST_MAC = bytes.fromhex("01005e00006b")
PEER_IPV4_DST = bytes([224, 0, 0, 107])
PEER_IPV6_DST_MAC = bytes.fromhex("33330000006b")
PEER_IPV6_DST = bytes.fromhex("ff02000000000000000000000000006b")

# counters of one direction, in the order of the register map
FWD = "CNT_TC_FWD"
CORRECTED = "CNT_TC_CORRECTED"
DROP_SPACE = "CNT_TC_DROP_SPACE"
DROP_TS = "CNT_TC_DROP_TS"
DROP_AGE = "CNT_TC_DROP_AGE"
DROP_FLUSH = "CNT_TC_DROP_FLUSH"
COUNTERS = (FWD, CORRECTED, DROP_SPACE, DROP_TS, DROP_AGE, DROP_FLUSH)


@dataclass(frozen=True)
class Ingress:
    """What the forwarding rules make of one received frame.

    `transport` is the code of the group matched (None when no group is),
    `forward` says the frame passes every rule but the egress link and the
    buffer room, and `correct` that it is an event frame. `reason` names the
    first rule a frame that is not forwarded fails.
    """

    forward: bool
    transport: int = None
    correct: bool = False
    msg_type: int = None
    reason: str = ""


def _match(frame):
    """Transport whose primary group and fields the frame matches, or None."""
    def at(offset, size):
        return bytes(frame[offset:offset + size])

    if at(0, 6) == eth.PTP_L2_DST and at(12, 2) == b"\x88\xf7":
        return L2
    if at(0, 6) == eth.PTP_IPV4_DST_MAC and at(12, 2) == b"\x08\x00" and at(14, 1) == b"\x45" \
            and len(frame) > 21 and frame[20] & 0x3F == 0 and frame[21] == 0 \
            and at(23, 1) == b"\x11" and at(30, 4) == eth.PTP_IPV4_DST \
            and at(36, 2) in (b"\x01\x3f", b"\x01\x40"):
        return UDP4
    if at(0, 6) == eth.PTP_IPV6_DST_MAC and at(12, 2) == b"\x86\xdd" and len(frame) > 14 \
            and frame[14] >> 4 == 6 and at(20, 1) == b"\x11" and at(38, 1) == b"\xff" \
            and len(frame) > 39 and frame[39] >> 4 == 0 and at(40, 12) == bytes(12) \
            and at(52, 2) == b"\x01\x81" and at(56, 2) in (b"\x01\x3f", b"\x01\x40"):
        return UDP6
    return None


def classify(frame, clean=True, transparent=True):
    """Apply the forwarding rules to a frame as it leaves MAC RX (no FCS).

    `clean` is the frame's end status (no CRC, code, runt or too-long flag) and
    `transparent` the mode in the cycle of its first word. The transport is
    the frame's own, whatever the ports are set to.
    """
    if not transparent:
        return Ingress(False, reason="boundary mode")
    if not clean:
        return Ingress(False, reason="status")
    transport = _match(frame)
    if transport is None:
        return Ingress(False, reason="not a primary PTP group")
    if len(frame) < FORWARD_MIN[transport]:
        return Ingress(False, transport, reason="no whole PTP header")
    header = PTP_OFFSET[transport]
    if frame[header + 1] & 0x0F != 2:
        return Ingress(False, transport, reason="versionPTP")
    msg_type = frame[header] & 0x0F
    correct = msg_type in (0, 1) and len(frame) >= CORRECT_MIN[transport]
    return Ingress(True, transport, correct, msg_type)


def rx_clean(length_with_fcs, fcs_ok=True, code_error=False, max_frame_len=1522):
    """Clean end status of MAC RX: no CRC or code error, 64 bytes up to MAX_FRAME_LEN."""
    return fcs_ok and not code_error and 64 <= length_with_fcs <= max_frame_len


# residence and correction

def residence(t_ingress, t_egress, rx_delay=0, tx_delay=0):
    """(t_egress + tx_delay) - (t_ingress - rx_delay) in 2^-16 ns.

    The timestamps are Timestamps of the local time of day and the delays the
    32-bit unsigned registers of the ingress (RX) and egress (TX) port. Only
    bit 0 of the seconds enters, because the wait is below one second.
    """
    seconds = (t_egress.sec - t_ingress.sec) & 1
    span = ((seconds * NS_PER_SEC + t_egress.ns - t_ingress.ns) * FRAC
            + t_egress.frac - t_ingress.frac)
    return span + (tx_delay & 0xFFFFFFFF) + (rx_delay & 0xFFFFFFFF)


def add_correction(correction, amount):
    """Signed 64-bit correctionField plus `amount`, saturating."""
    return max(CORRECTION_MIN, min(CORRECTION_MAX, correction + amount))


def correction_words(value):
    """The four 16-bit words of a correctionField, most significant first."""
    return struct.unpack(">4H", struct.pack(">q", value))


def update_checksum(checksum, old_correction, new_correction):
    """UDP checksum after a correctionField change, by incremental update (RFC 1624).

    HC' = ~(~HC + ~m + m') in ones' complement over the four words. An
    incoming 0 (no checksum) stays 0, and a result of 0 leaves as 0xFFFF.
    """
    if checksum == 0:
        return 0
    total = (~checksum) & 0xFFFF
    for old, new in zip(correction_words(old_correction), correction_words(new_correction)):
        total += ((~old) & 0xFFFF) + new
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ((~total) & 0xFFFF) or 0xFFFF


def read_correction(frame, transport):
    return struct.unpack_from(">q", frame, PTP_OFFSET[transport] + CORRECTION_OFFSET)[0]


def corrected(frame, transport, amount):
    """The frame with `amount` (2^-16 ns) added to its correctionField and the UDP
    checksum updated, every other byte unchanged."""
    out = bytearray(frame)
    old = read_correction(frame, transport)
    new = add_correction(old, amount)
    struct.pack_into(">q", out, PTP_OFFSET[transport] + CORRECTION_OFFSET, new)
    if transport in CHECKSUM_OFFSET:
        offset = CHECKSUM_OFFSET[transport]
        checksum = struct.unpack_from(">H", frame, offset)[0]
        struct.pack_into(">H", out, offset, update_checksum(checksum, old, new))
    return bytes(out)


def egress_frame(frame, amount=None, clean=True):
    """The exact bytes (no FCS) that leave the other port for a received frame.

    Returns None for a frame that is not forwarded. An event frame needs its
    residence in `amount`; every other frame leaves unchanged.
    """
    ingress = classify(frame, clean)
    if not ingress.forward:
        return None
    if not ingress.correct:
        return bytes(frame)
    if amount is None:
        raise ValueError("an event frame needs its residence")
    return corrected(frame, ingress.transport, amount)


# checksum recomputation, the independent reference for the incremental update

def udp_checksum(frame, transport):
    """UDP checksum of a UDP/IPv4 or UDP/IPv6 frame computed in full, the field taken
    as zero, over exactly the UDP length. A computed 0 is given as 0xFFFF."""
    udp = 34 if transport == UDP4 else eth.IP6_UDP
    udp_length = struct.unpack_from(">H", frame, udp + 4)[0]
    datagram = bytearray(frame[udp:udp + udp_length])
    datagram[6:8] = bytes(2)
    if transport == UDP4:
        pseudo = bytes(frame[26:34]) + struct.pack(">BBH", 0, 17, udp_length)
    else:
        pseudo = eth.udp6_pseudo_header(bytes(frame[22:38]), bytes(frame[38:54]), udp_length)
    total = eth.ones_complement_sum(pseudo + bytes(datagram))
    return ((~total) & 0xFFFF) or 0xFFFF


def with_udp_checksum(frame, transport):
    """The frame with its UDP checksum field set to the full computation."""
    out = bytearray(frame)
    struct.pack_into(">H", out, CHECKSUM_OFFSET[transport], udp_checksum(frame, transport))
    return bytes(out)


# drops

def max_residence_ns(register):
    """TC_MAX_RESIDENCE.NS as it acts."""
    return min(register & ((1 << 30) - 1), MAX_RESIDENCE_LIMIT)


def too_old(wait_cycles, register=MAX_RESIDENCE_RESET):
    """A frame that has waited `wait_cycles` clk_ref cycles since its first word is too old."""
    return CYCLE_NS * wait_cycles > max_residence_ns(register)


def counters_of(ingress, flushed=False, no_space=False, ts_valid=True, stepped=False,
                wait_cycles=0, register=MAX_RESIDENCE_RESET):
    """Counters of its direction that one received frame increments.

    `flushed` means the egress link was down or boundary mode was committed
    before the frame was selected, `no_space` that the buffer or descriptor
    queue was full, `ts_valid` and `stepped` are the RX timestamp flag and a
    step of the time of day between the capture of the RX timestamp and the
    frame's selection, and
    `wait_cycles` the wait up to its selection. A frame that is not forwarded
    counts nowhere. When reasons meet, the first of flush, space, timestamp
    and age counts.
    """
    if not ingress.forward:
        return ()
    if flushed:
        return (DROP_FLUSH,)
    if no_space:
        return (DROP_SPACE,)
    if ingress.correct and (not ts_valid or stepped):
        return (DROP_TS,)
    if too_old(wait_cycles, register):
        return (DROP_AGE,)
    return (FWD, CORRECTED) if ingress.correct else (FWD,)


class Counters:
    """Expected counters of both directions, saturating at 32 bits."""

    def __init__(self):
        self.values = [dict.fromkeys(COUNTERS, 0) for _ in range(2)]
        self.last_residence = [0, 0]

    def add(self, direction, names, amount=None):
        for name in names:
            self.values[direction][name] = min(self.values[direction][name] + 1, 0xFFFFFFFF)
        if CORRECTED in names and amount is not None:
            self.last_residence[direction] = amount

    def register(self, name, direction):
        return self.values[direction][name]


def descriptor(start, length, transport, correct, ts_valid, ts, arrival):
    """The descriptor record of a committed frame (SQ_TC_DESC_W bits) as one number."""
    fields = [(arrival % (1 << ARRIVAL_BITS), ARRIVAL_BITS), (ts.frac, 16), (ts.ns, 30),
              (ts.sec & 1, 1), (int(ts_valid), 1), (int(correct), 1), (transport, 2),
              (length, 11), (start, 10)]
    value = 0
    for part, width in fields:
        value = (value << width) | (part & ((1 << width) - 1))
    return value


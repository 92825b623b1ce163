"""IEEE 1588-2019 message formats used by the block."""

import struct
from dataclasses import dataclass, field

from . import eth

SYNC = 0x0
DELAY_REQ = 0x1
FOLLOW_UP = 0x8
DELAY_RESP = 0x9
ANNOUNCE = 0xB
EVENT_TYPES = (SYNC, DELAY_REQ)

CONTROL = {SYNC: 0, DELAY_REQ: 1, FOLLOW_UP: 2, DELAY_RESP: 3, ANNOUNCE: 5}
LENGTH = {SYNC: 44, DELAY_REQ: 44, FOLLOW_UP: 44, DELAY_RESP: 54, ANNOUNCE: 64}

FLAG_TWO_STEP = 0x0200
FLAG_UNICAST = 0x0400
FLAG_PTP_TIMESCALE = 0x0008
FLAG_UTC_OFFSET_VALID = 0x0004


def pack_timestamp(sec, ns):
    return struct.pack(">HII", sec >> 32, sec & 0xFFFFFFFF, ns)


def unpack_timestamp(data, offset):
    high, low, ns = struct.unpack_from(">HII", data, offset)
    return (high << 32) | low, ns


@dataclass
class Message:
    msg_type: int
    sequence_id: int
    clock_identity: int
    port_number: int = 1
    domain: int = 0
    correction: int = 0
    flags: int = 0
    log_interval: int = 0x7F
    minor_version: int = 1
    sdo_id: int = 0
    timestamp: tuple = (0, 0)
    requesting_identity: int = 0
    requesting_port: int = 0
    announce: dict = field(default_factory=dict)
    length: int = None
    version: int = 2
    extra: bytes = b""

    @property
    def source(self):
        """sourcePortIdentity as one 80-bit number."""
        return (self.clock_identity << 16) | self.port_number

    @source.setter
    def source(self, value):
        self.clock_identity, self.port_number = value >> 16, value & 0xFFFF

    @property
    def requesting(self):
        return (self.requesting_identity << 16) | self.requesting_port

    @requesting.setter
    def requesting(self, value):
        self.requesting_identity, self.requesting_port = value >> 16, value & 0xFFFF

    def pack(self):
        """The message bytes. `length` overrides messageLength, `extra` is sent behind the body."""
        body = pack_timestamp(*self.timestamp)
        if self.msg_type == DELAY_RESP:
            body += struct.pack(">QH", self.requesting_identity, self.requesting_port)
        elif self.msg_type == ANNOUNCE:
            a = self.announce
            body += struct.pack(">HBBBBHBQHB", a.get("utc_offset", 37) & 0xFFFF, 0,
                                a.get("priority1", 128), a.get("clock_class", 6),
                                a.get("accuracy", 0x21), a.get("variance", 0x4E5D),
                                a.get("priority2", 128), a.get("gm_identity", self.clock_identity),
                                a.get("steps_removed", 0), a.get("time_source", 0x20))
        length = 34 + len(body) if self.length is None else self.length
        header = struct.pack(">BBHBBHq4sQHHBB",
                             ((self.sdo_id >> 8) << 4) | self.msg_type,
                             (self.minor_version << 4) | self.version,
                             length, self.domain, self.sdo_id & 0xFF, self.flags,
                             self.correction, bytes(4), self.clock_identity,
                             self.port_number, self.sequence_id,
                             CONTROL.get(self.msg_type, 5), self.log_interval & 0xFF)
        return header + body + self.extra

    def announce_record(self):
        """The Announce record port selection gets (SQ_ANN_W), most significant field first."""
        a = self.announce
        parts = [(a["priority1"], 8), (a["clock_class"], 8), (a["accuracy"], 8),
                 (a["variance"], 16), (a["priority2"], 8), (a["gm_identity"], 64),
                 (a["steps_removed"], 16), (self.source, 80), (a["utc_offset"], 16),
                 (a["time_source"], 8), (self.flags, 16)]
        value = 0
        for part, width in parts:
            value = (value << width) | (part & ((1 << width) - 1))
        return value


def parse(data, strict=True):
    """Parse a PTP message; raise ValueError on anything malformed.

    `strict` asks for exactly the messageLength of the type, as the block
    sends. A receiver takes any messageLength from the type's length up.
    """
    if len(data) < 44:
        raise ValueError(f"message too short ({len(data)} bytes)")
    (b0, b1, length, domain, sdo_low, flags, correction, _, clock_identity, port_number,
     sequence_id, _control, log_interval) = struct.unpack_from(">BBHBBHq4sQHHBb", data, 0)
    if b1 & 0x0F != 2:
        raise ValueError(f"versionPTP {b1 & 0x0F}")
    msg_type = b0 & 0x0F
    if msg_type in LENGTH and (length < LENGTH[msg_type] or
                               (strict and length != LENGTH[msg_type])):
        raise ValueError(f"messageLength {length} for type {msg_type}")
    if msg_type in LENGTH and len(data) < LENGTH[msg_type]:
        raise ValueError(f"{len(data)} bytes for type {msg_type}")
    if strict and length > len(data):
        raise ValueError("messageLength beyond the payload")
    msg = Message(msg_type=msg_type, sequence_id=sequence_id, clock_identity=clock_identity,
                  port_number=port_number, domain=domain, correction=correction, flags=flags,
                  log_interval=log_interval, minor_version=b1 >> 4,
                  sdo_id=((b0 >> 4) << 8) | sdo_low, length=length)
    msg.timestamp = unpack_timestamp(data, 34)
    if msg_type == DELAY_RESP:
        msg.requesting_identity, msg.requesting_port = struct.unpack_from(">QH", data, 44)
    elif msg_type == ANNOUNCE:
        (utc, _, p1, cls, acc, var, p2, gm, steps, source) = struct.unpack_from(
            ">hBBBBHBQHB", data, 44)
        msg.announce = dict(utc_offset=utc, priority1=p1, clock_class=cls, accuracy=acc,
                            variance=var, priority2=p2, gm_identity=gm, steps_removed=steps,
                            time_source=source)
    return msg


# Transport codes of cfg_transport, 3 is taken as L2
TRANSPORTS = {"l2": 0, "udp": 1, "udp6": 2}


def transport_name(transport):
    if isinstance(transport, str):
        return transport
    return {1: "udp", 2: "udp6"}.get(transport, "l2")


@dataclass
class RxDecision:
    """The parser's outcome for one frame.

    `handled` is host_fwd low. `message` is the record, given only for a
    handled frame with clean MAC status. `counted` is the ip6_error pulse.
    """

    handled: bool
    counted: bool = False
    message: Message = None


def transport_payload(frame, transport):
    """Apply a port's transport rules to a frame (no FCS).

    Returns (message, error): the bytes from the first PTP byte on, or None
    when the frame fails the rules, and whether it is an IPv6 length or
    checksum failure (ip6_error, before the MAC status is looked at).
    """
    transport = transport_name(transport)
    if len(frame) < 14:
        return None, False
    ethertype = struct.unpack_from(">H", frame, 12)[0]

    # Layer 2
    if transport == "l2":
        return (frame[14:] if ethertype == eth.ETH_PTP else None), False

    # UDP/IPv4, IHL 5, not a fragment, port by the message class
    if transport == "udp":
        if ethertype != eth.ETH_IPV4 or len(frame) < 43:
            return None, False
        ip = frame[14:34]
        if ip[0] != 0x45 or ip[9] != 17 or struct.unpack_from(">H", ip, 6)[0] & 0x3FFF:
            return None, False
        if eth.ipv4_checksum(ip) != 0:
            return None, False
        event = frame[42] & 0x0F < 8
        if struct.unpack_from(">H", frame, 36)[0] != (eth.UDP_EVENT if event else eth.UDP_GENERAL):
            return None, False
        return frame[42:], False

    # UDP/IPv6, only the checked datagram is read
    udp = eth.udp6_read(frame)
    if udp is None or not udp.header_ok:
        return None, False
    head = frame[eth.IP6_MESSAGE:eth.IP6_MESSAGE + 4]

    # A frame that ends before messageLength fails the length rule, as no
    # messageLength can be read from it.
    if len(head) < 4:
        return None, True
    msg_type = head[0] & 0x0F
    message_length = struct.unpack(">H", head[2:4])[0]
    length_bad = not udp.lengths_ok(message_length) or message_length < LENGTH.get(msg_type, 0)
    if length_bad or not udp.checksum_ok:
        return None, True
    event = msg_type < 8
    if udp.dst_port != (eth.UDP_EVENT if event else eth.UDP_GENERAL):
        return None, False
    return udp.message, False


def receive(frame, transport, domain, status=0):
    """Classify a frame (no FCS) as a port of the given transport and domain does."""
    data, error = transport_payload(frame, transport)
    counted = error and status == 0
    if data is None or len(data) < 34:
        return RxDecision(False, counted)

    # rules shared by every transport
    msg_type = data[0] & 0x0F
    if data[1] & 0x0F != 2 or data[4] != domain or msg_type not in LENGTH:
        return RxDecision(False, counted)
    try:
        message = parse(data, strict=False)
    except ValueError:
        return RxDecision(False, counted)
    return RxDecision(True, counted, message if status == 0 else None)


def payload(frame):
    """(transport, message bytes) of a frame that passes a transport's rules, or (None, None)."""
    for transport in TRANSPORTS:
        data, _ = transport_payload(frame, transport)
        if data is not None:
            return transport, data
    return None, None

"""Ethernet framing, UDP over IPv4 and IPv6, and pcap output."""

import struct
import zlib
from dataclasses import dataclass

PREAMBLE_SFD = bytes([0x55] * 7 + [0xD5])
ETH_PTP = 0x88F7
ETH_IPV4 = 0x0800
ETH_IPV6 = 0x86DD
PTP_L2_DST = bytes.fromhex("011b19000000")
PTP_IPV4_DST_MAC = bytes.fromhex("01005e000181")
PTP_IPV4_DST = bytes([224, 0, 1, 129])
PTP_IPV6_DST_MAC = bytes.fromhex("333300000181")
IP6_DEFAULT = bytes.fromhex("fe800000000000000000000000000001")
IP6_SCOPE_DEFAULT = 0xE
IP6_HEADER = 40
IP6_UDP = 14 + IP6_HEADER
IP6_MESSAGE = IP6_UDP + 8
NEXT_HEADER_UDP = 17
UDP_EVENT = 319
UDP_GENERAL = 320
MIN_FRAME = 60


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def add_fcs(frame):
    """Pad to 60 bytes and append the FCS."""
    if len(frame) < MIN_FRAME:
        frame = frame + bytes(MIN_FRAME - len(frame))
    return frame + fcs(frame)


def fcs_ok(frame_with_fcs):
    return len(frame_with_fcs) >= 4 and fcs(frame_with_fcs[:-4]) == frame_with_fcs[-4:]


def ones_complement_sum(data):
    """16-bit ones' complement sum, an odd length padded with one zero byte."""
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ipv4_checksum(header):
    return (~ones_complement_sum(header)) & 0xFFFF


def ipv6_ptp_dst(scope=IP6_SCOPE_DEFAULT):
    """The PTP primary multicast group FF0X::181."""
    return bytes([0xFF, scope & 0xF]) + bytes(12) + bytes([0x01, 0x81])


def udp6_pseudo_header(src_ip6, dst_ip6, udp_length):
    return src_ip6 + dst_ip6 + struct.pack(">II", udp_length, NEXT_HEADER_UDP)


def udp6_checksum(src_ip6, dst_ip6, datagram):
    """Checksum to send for a UDP datagram whose checksum field holds zero.

    A computed zero goes out as 0xFFFF, because zero means no checksum.
    """
    total = ones_complement_sum(udp6_pseudo_header(src_ip6, dst_ip6, len(datagram)) + datagram)
    return ((~total) & 0xFFFF) or 0xFFFF


def ipv6_udp(src_ip6, dst_ip6, src_port, dst_port, payload, hop_limit=1, next_header=None,
             version=6, udp_length=None, payload_length=None, checksum=None, extension=b"",
             after_udp=b""):
    """IPv6 header and UDP datagram.

    The defaults give a correct datagram. The other arguments build the broken
    ones the parser must refuse: `checksum` overrides the computed field,
    `udp_length` and `payload_length` override the length fields (the checksum
    still covers exactly `udp_length` bytes), `extension` is placed between the
    IPv6 header and UDP with `next_header` in the fixed header, and `after_udp`
    is carried inside the IPv6 payload behind the datagram.
    """
    real_length = 8 + len(payload)
    if udp_length is None:
        udp_length = real_length
    if checksum is None:
        covered = struct.pack(">HHHH", src_port, dst_port, udp_length, 0) + payload + after_udp
        covered = covered[:udp_length] + bytes(max(0, udp_length - len(covered)))
        checksum = udp6_checksum(src_ip6, dst_ip6, covered)
    datagram = struct.pack(">HHHH", src_port, dst_port, udp_length, checksum) + payload
    body = extension + datagram + after_udp
    if payload_length is None:
        payload_length = len(body)
    if next_header is None:
        next_header = 0 if extension else NEXT_HEADER_UDP
    header = struct.pack(">IHBB16s16s", version << 28, payload_length, next_header, hop_limit,
                         src_ip6, dst_ip6)
    return header + body


def ipv4_udp(src_ip, dst_ip, src_port, dst_port, payload, ident=0, ttl=1, protocol=17, ihl=5,
             fragment=0x4000, checksum_error=False):
    """IPv4 header and UDP datagram with checksum 0.

    `fragment` is the flags and offset word (DF set by default). `ihl` only
    changes the header's first byte, and `checksum_error` flips one bit of the
    header checksum.
    """
    udp = struct.pack(">HHHH", src_port, dst_port, 8 + len(payload), 0) + payload
    header = bytearray(struct.pack(">BBHHHBBH4s4s", 0x40 | ihl, 0, 20 + len(udp), ident,
                                   fragment, ttl, protocol, 0, src_ip, dst_ip))
    struct.pack_into(">H", header, 10, ipv4_checksum(header) ^ (0x0100 if checksum_error else 0))
    return bytes(header) + udp


def ptp_frame(src_mac, message, event, transport, src_ip=bytes([192, 168, 1, 10]), ident=0,
              src_ip6=IP6_DEFAULT, scope=IP6_SCOPE_DEFAULT, trailer=None, udp_port=None,
              ethertype=None, **header):
    """Wrap one PTP message for L2 ("l2"), UDP/IPv4 ("udp") or UDP/IPv6 ("udp6").

    Over IPv6 an event message carries two zero octets behind it, inside the
    UDP length, so that a transparent clock can fix the checksum (`trailer`
    forces them on or off). `udp_port`
    and `ethertype` replace the usual values, and `header` goes to ipv4_udp or
    ipv6_udp, to build frames a receiver must refuse.
    """
    if transport == "l2":
        return PTP_L2_DST + src_mac + struct.pack(">H", ethertype or ETH_PTP) + message
    port = udp_port or (UDP_EVENT if event else UDP_GENERAL)
    if transport == "udp6":
        payload = message + (bytes(2) if (event if trailer is None else trailer) else b"")
        ip = ipv6_udp(src_ip6, ipv6_ptp_dst(scope), port, port, payload, **header)
        return PTP_IPV6_DST_MAC + src_mac + struct.pack(">H", ethertype or ETH_IPV6) + ip
    ip = ipv4_udp(src_ip, PTP_IPV4_DST, port, port, message, ident, **header)
    return PTP_IPV4_DST_MAC + src_mac + struct.pack(">H", ethertype or ETH_IPV4) + ip


@dataclass
class Udp6:
    """What a receiver reads from the IPv6 and UDP headers of a frame."""

    header_ok: bool
    dst_port: int
    udp_length: int
    payload_length: int
    available: int
    checksum_field: int
    checksum_ok: bool
    datagram: bytes

    @property
    def message(self):
        return self.datagram[8:]

    def lengths_ok(self, message_length):
        """8 + messageLength <= UDP length <= payload length <= bytes after the header."""
        return 8 + message_length <= self.udp_length <= self.payload_length <= self.available


def udp6_read(frame):
    """Headers of a UDP/IPv6 frame (no FCS), or None when it cannot carry UDP.

    `header_ok` holds for Ethertype 0x86DD, version 6, next header 17 and
    destination port 319 or 320. The checksum covers exactly UDP-length bytes
    of the frame, and bytes past them are ignored.
    """
    if len(frame) < IP6_MESSAGE or struct.unpack_from(">H", frame, 12)[0] != ETH_IPV6:
        return None
    version = frame[14] >> 4
    payload_length = struct.unpack_from(">H", frame, 18)[0]
    next_header = frame[20]
    src_ip6 = frame[22:38]
    dst_ip6 = frame[38:54]
    _, dst_port, udp_length, checksum_field = struct.unpack_from(">HHHH", frame, IP6_UDP)
    datagram = frame[IP6_UDP:IP6_UDP + udp_length]
    total = ones_complement_sum(udp6_pseudo_header(src_ip6, dst_ip6, udp_length) + datagram)
    return Udp6(header_ok=version == 6 and next_header == NEXT_HEADER_UDP
                and dst_port in (UDP_EVENT, UDP_GENERAL),
                dst_port=dst_port, udp_length=udp_length, payload_length=payload_length,
                available=len(frame) - 14 - IP6_HEADER, checksum_field=checksum_field,
                checksum_ok=checksum_field != 0 and total == 0xFFFF
                and len(datagram) == udp_length, datagram=bytes(datagram))


def ptp_payload(frame):
    """Return (transport, message) of a PTP frame without FCS, or (None, None).

    The transport rules are the parser's, in ptp.transport_payload.
    """
    from . import ptp  # ptp builds on this module, so it is imported late
    return ptp.payload(frame)


class PcapWriter:
    """Minimal classic pcap file, Ethernet link type, ns resolution."""

    def __init__(self, path):
        self.file = open(path, "wb")
        self.file.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))

    def write(self, time_ns, frame):
        sec, ns = divmod(int(time_ns), 1_000_000_000)
        self.file.write(struct.pack("<IIII", sec, ns, len(frame), len(frame)))
        self.file.write(frame)

    def close(self):
        self.file.close()

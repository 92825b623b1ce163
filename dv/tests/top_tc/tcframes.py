"""Frames for the forwarding tests: builders for every transport and the cases the rules refuse."""

import struct

from sqmodel import eth, ptp, tc

PDELAY_REQ = 0x2

SOURCE_MAC = bytes.fromhex("02a0b0c0d0e0")
SOURCE_IP = bytes([192, 168, 7, 20])
SOURCE_IP6 = bytes.fromhex("fe8000000000000000a0b0fffec0d0e0")
SOURCE_ID = 0x00A0B0FFFEC0D0E0

TRANSPORTS = {"l2": tc.L2, "udp": tc.UDP4, "udp6": tc.UDP6}


def message(msg_type, seq, domain, correction=0, version=2, length=None, extra=b"",
            timestamp=(0, 0)):
    """A PTP message of any type. A type the model does not know gets a bare header and `extra`."""
    msg = ptp.Message(msg_type, seq, SOURCE_ID, domain=domain, correction=correction,
                      version=version, length=length, extra=extra, timestamp=timestamp,
                      log_interval=0x7F)
    return msg.pack()


def pdelay_req(seq, domain):
    """Pdelay_Req, 54 bytes: originTimestamp and ten reserved octets."""
    return message(PDELAY_REQ, seq, domain, length=54, extra=bytes(10))


def l2(payload, dst=eth.PTP_L2_DST, ethertype=eth.ETH_PTP, src=SOURCE_MAC):
    return dst + src + struct.pack(">H", ethertype) + payload


def udp4(payload, port=eth.UDP_EVENT, dst_ip=eth.PTP_IPV4_DST, dst_mac=eth.PTP_IPV4_DST_MAC,
         checksum=True, src=SOURCE_MAC, src_ip=SOURCE_IP, fragment=0x4000):
    """UDP/IPv4 with the UDP checksum computed in full, or left 0. `fragment` is the
    flags and fragment offset word."""
    udp = struct.pack(">HHHH", port, port, 8 + len(payload), 0) + payload
    header = bytearray(struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + len(udp), 0, fragment, 1, 17,
                                   0, src_ip, dst_ip))
    struct.pack_into(">H", header, 10, eth.ipv4_checksum(header))
    frame = dst_mac + src + struct.pack(">H", eth.ETH_IPV4) + bytes(header) + udp
    return tc.with_udp_checksum(frame, tc.UDP4) if checksum else frame


def udp6(payload, port=eth.UDP_EVENT, dst_ip6=None, dst_mac=eth.PTP_IPV6_DST_MAC, src=SOURCE_MAC,
         src_ip6=SOURCE_IP6):
    dst_ip6 = dst_ip6 if dst_ip6 is not None else eth.ipv6_ptp_dst()
    ip = eth.ipv6_udp(src_ip6, dst_ip6, port, port, payload)
    return dst_mac + src + struct.pack(">H", eth.ETH_IPV6) + ip


def wrap(transport, payload, **kwargs):
    return {"l2": l2, "udp": udp4, "udp6": udp6}[transport](payload, **kwargs)


def zeroing_word(frame, transport, at, new_correction):
    """The 16-bit value at frame byte `at` that makes the UDP datagram, with `new_correction`
    in its correctionField, sum to 0xFFFF, so that the updated checksum comes out 0x0000.

    The frame is returned with that value in place and its checksum computed in full.
    """
    code = TRANSPORTS[transport]
    out = bytearray(frame)
    struct.pack_into(">H", out, at, 0)
    struct.pack_into(">q", out, tc.PTP_OFFSET[code] + tc.CORRECTION_OFFSET, new_correction)
    # the full computation is the complement of the datagram sum with the field zero
    total = (~tc.udp_checksum(bytes(out), code)) & 0xFFFF
    struct.pack_into(">H", out, at, (~total) & 0xFFFF)
    struct.pack_into(">q", out, tc.PTP_OFFSET[code] + tc.CORRECTION_OFFSET,
                     tc.read_correction(frame, code))
    return tc.with_udp_checksum(bytes(out), code)

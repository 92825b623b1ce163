"""Self-tests of the transparent clock model, with no RTL, under pytest or the cocotb runner."""

import random
import struct
import sys
import tempfile
import traceback
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import eth, ptp, tc  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, Timestamp, difference  # noqa: E402
from sqmodel.tshark import flatten, frame_flags, ptp_fields, tshark_decode  # noqa: E402

MASTER_MAC = bytes.fromhex("001122334455")
MASTER_ID = 0x0011_22FF_FE33_4455
SOURCE_IP6 = bytes.fromhex("20010db8000000000000000000010002")


def message(msg_type=ptp.SYNC, seq=7, correction=0, domain=0, **extra):
    return ptp.Message(msg_type, seq, MASTER_ID, correction=correction, domain=domain,
                       flags=ptp.FLAG_TWO_STEP if msg_type == ptp.SYNC else 0,
                       timestamp=(1_800_000_000, 123_456_789), **extra)


def frame(transport, msg=None, udp_checksum=True, **options):
    """A PTP frame as a master sends it. UDP/IPv4 frames carry a full checksum when
    `udp_checksum` is set, else 0. Short frames are padded to 60 bytes as on the wire."""
    msg = msg or message()
    data = eth.ptp_frame(MASTER_MAC, msg.pack(), msg.msg_type in ptp.EVENT_TYPES,
                         tc.NAMES[transport], src_ip6=SOURCE_IP6, **options)
    if transport == tc.UDP4 and udp_checksum:
        data = tc.with_udp_checksum(data, tc.UDP4)
    return data + bytes(max(0, eth.MIN_FRAME - len(data)))


def checksum_field(data, transport):
    return struct.unpack_from(">H", data, tc.CHECKSUM_OFFSET[transport])[0]


def patched(data, offset, value):
    out = bytearray(data)
    out[offset:offset + len(value)] = value
    return bytes(out)


# residence

def test_tc_residence_hand_worked():
    # 0.999999990 + 0x8000 to 1.000000250 + 0x4000 is 259.75 ns, plus 20.5 and 31.25 ns
    ingress = Timestamp(1_800_000_000, 999_999_990, 0x8000)
    egress = Timestamp(1_800_000_001, 250, 0x4000)
    amount = tc.residence(ingress, egress, rx_delay=round(31.25 * FRAC),
                          tx_delay=round(20.5 * FRAC))
    assert amount == 311 * FRAC + FRAC // 2 == 20_414_464
    # the delays are unsigned 32-bit
    assert tc.residence(ingress, ingress, 0xFFFF_FFFF, 0xFFFF_FFFF) == 2 * 0xFFFF_FFFF
    # only bit 0 of the seconds enters: an even second to an odd one is one second
    assert tc.residence(Timestamp(6, 999_999_900), Timestamp(7, 100)) == 200 * FRAC
    assert tc.residence(Timestamp(7, 999_999_900), Timestamp(8, 100)) == 200 * FRAC
    assert tc.residence(Timestamp(8, 5), Timestamp(8, 5)) == 0


def test_tc_residence_against_difference():
    rng = random.Random(61)
    for _ in range(2000):
        ingress = Timestamp(rng.randrange(1 << 48), rng.randrange(NS_PER_SEC), rng.randrange(FRAC))
        wait = rng.choice([0, 1, rng.randrange(16 * FRAC), rng.randrange(NS_PER_SEC * FRAC)])
        egress = Timestamp.from_subns(ingress.to_subns() + wait)
        if egress.sec > (1 << 48) - 1:
            continue
        rx, tx = rng.getrandbits(32), rng.getrandbits(32)
        ok, span = difference(egress, ingress)
        assert ok and span == wait
        assert tc.residence(ingress, egress, rx, tx) == wait + rx + tx


# correctionField and checksum

def test_tc_checksum_hand_worked():
    # ~0xABCD = 0x5432, the old words are zero (adding ~0 changes nothing), the new
    # ones are 0x0137 and 0x8000, so the sum is 0xD569 and the checksum ~0xD569
    assert tc.update_checksum(0xABCD, 0, 20_414_464) == 0x2A96
    # no change of the field leaves the checksum, zero stays zero
    assert tc.update_checksum(0x1234, -5, -5) == 0x1234
    assert tc.update_checksum(0, 0, 20_414_464) == 0
    assert tc.correction_words(-1) == (0xFFFF,) * 4
    assert tc.correction_words(0x0001_0203_0405_0607) == (0x0001, 0x0203, 0x0405, 0x0607)


def test_tc_correction_saturates():
    top = tc.CORRECTION_MAX
    assert tc.add_correction(top - 10, 100) == top
    assert tc.add_correction(top, 0) == top
    assert tc.add_correction(top, 1) == top
    assert tc.add_correction(-5000, 3000) == -2000
    assert tc.add_correction(-5000, 5000) == 0
    assert tc.add_correction(tc.CORRECTION_MIN, 1) == tc.CORRECTION_MIN + 1
    # in the frame, with the checksum following the saturated value
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        for old, amount, new in ((top - 10, 100, top), (top, 1 << 40, top),
                                 (-3 * FRAC, FRAC, -2 * FRAC), (-1, 1, 0),
                                 (tc.CORRECTION_MIN, 7, tc.CORRECTION_MIN + 7)):
            data = frame(transport, message(correction=old))
            out = tc.egress_frame(data, amount)
            assert tc.read_correction(out, transport) == new
            if transport != tc.L2:
                assert checksum_field(out, transport) == tc.udp_checksum(out, transport)
            changed = [n for n in range(len(data)) if data[n] != out[n]]
            field = tc.PTP_OFFSET[transport] + tc.CORRECTION_OFFSET
            allowed = set(range(field, field + 8))
            if transport != tc.L2:
                allowed |= {tc.CHECKSUM_OFFSET[transport], tc.CHECKSUM_OFFSET[transport] + 1}
            assert set(changed) <= allowed, (transport, changed)


def test_tc_incremental_checksum_against_full():
    rng = random.Random(62)
    for n in range(3000):
        transport = rng.choice((tc.UDP4, tc.UDP6))
        msg_type = rng.choice(ptp.EVENT_TYPES)
        old = rng.choice([0, rng.randrange(-(1 << 63), 1 << 63),
                          tc.CORRECTION_MAX - rng.randrange(1 << 40), -rng.randrange(1 << 40)])
        msg = message(msg_type, rng.randrange(1 << 16), old, domain=rng.randrange(256))
        msg.timestamp = (rng.randrange(1 << 48), rng.randrange(NS_PER_SEC))
        options = dict(src_ip=bytes(rng.randrange(256) for _ in range(4))) if transport == tc.UDP4 \
            else dict(src_ip6=rng.getrandbits(128).to_bytes(16, "big"), scope=rng.randrange(16))
        data = eth.ptp_frame(bytes(6), msg.pack(), True, tc.NAMES[transport], **options)
        if transport == tc.UDP4:
            data = tc.with_udp_checksum(data, transport)
        assert checksum_field(data, transport) == tc.udp_checksum(data, transport)
        amount = rng.choice([rng.randrange(1 << 40), rng.randrange(1 << 62), 0])
        out = tc.egress_frame(data, amount)
        assert checksum_field(out, transport) == tc.udp_checksum(out, transport), (n, data.hex())
        if transport == tc.UDP6:
            assert eth.udp6_read(out).checksum_ok


def zero_result_frame(transport, old, amount):
    """A frame with a valid nonzero checksum whose update comes out 0x0000.

    The sequenceId is chosen so that the full sum after the correction is 0xFFFF.
    """
    data = frame(transport, message(seq=0, correction=old))
    after = tc.corrected(data, transport, amount)
    rest = (~tc.udp_checksum(patched(after, tc.CHECKSUM_OFFSET[transport], bytes(2)),
                             transport)) & 0xFFFF
    seq = (0xFFFF - rest) & 0xFFFF
    return frame(transport, message(seq=seq, correction=old))


def test_tc_checksum_zero_rules():
    for transport in (tc.UDP4, tc.UDP6):
        # an incoming zero stays zero
        data = patched(frame(transport), tc.CHECKSUM_OFFSET[transport], bytes(2))
        out = tc.egress_frame(data, 12345 * FRAC)
        assert checksum_field(out, transport) == 0
        assert tc.read_correction(out, transport) == 12345 * FRAC

        # a nonzero checksum whose update comes out zero leaves as 0xFFFF
        for old, amount in ((0, 777 * FRAC), (-5 * FRAC, 3 * FRAC + 5), (tc.CORRECTION_MAX - 3, 9)):
            data = zero_result_frame(transport, old, amount)
            incoming = checksum_field(data, transport)
            assert incoming not in (0, 0xFFFF) and incoming == tc.udp_checksum(data, transport)
            out = tc.egress_frame(data, amount)
            new = tc.read_correction(out, transport)
            # RFC 1624 alone gives 0x0000 here
            total = (~incoming & 0xFFFF)
            for a, b in zip(tc.correction_words(old), tc.correction_words(new)):
                total += (~a & 0xFFFF) + b
            while total >> 16:
                total = (total & 0xFFFF) + (total >> 16)
            assert (~total) & 0xFFFF == 0
            assert checksum_field(out, transport) == 0xFFFF == tc.udp_checksum(out, transport)

        # an incoming 0xFFFF, a computed zero, is updated as the zero it stands for
        data = zero_result_frame(transport, 0, 0)
        assert checksum_field(data, transport) == 0xFFFF
        out = tc.egress_frame(data, 41 * FRAC)
        assert checksum_field(out, transport) == tc.udp_checksum(out, transport) != 0xFFFF


# classification

def test_tc_classify_groups():
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        for msg_type in range(16):
            msg = message(msg_type) if msg_type in ptp.LENGTH else message()
            data = frame(transport, msg)
            if msg_type not in ptp.LENGTH:
                first = tc.PTP_OFFSET[transport]
                data = patched(data, first, bytes([(data[first] & 0xF0) | msg_type]))
            got = tc.classify(data)
            assert got.forward and got.transport == transport and got.msg_type == msg_type
            assert got.correct == (msg_type in ptp.EVENT_TYPES), (transport, msg_type)
        # any domain and minorVersion, only versionPTP 2
        for domain in (0, 1, 127, 255):
            assert tc.classify(frame(transport, message(domain=domain))).forward
        header = tc.PTP_OFFSET[transport]
        data = frame(transport)
        for version in range(16):
            byte = bytes([(data[header + 1] & 0xF0) | version])
            assert tc.classify(patched(data, header + 1, byte)).forward == (version == 2)
        for minor in range(16):
            byte = bytes([(minor << 4) | 2])
            assert tc.classify(patched(data, header + 1, byte)).forward
        # end status and mode
        assert not tc.classify(data, clean=False).forward
        assert not tc.classify(data, transparent=False).forward


def test_tc_classify_fields():
    """Each matched field of the table, changed alone, stops the frame."""
    l2, udp4, udp6 = (frame(t) for t in (tc.L2, tc.UDP4, tc.UDP6))
    assert all(tc.classify(f).forward for f in (l2, udp4, udp6))
    wrong = [
        (l2, 0, bytes.fromhex("011b19000001")), (l2, 0, bytes.fromhex("021b19000000")),
        (l2, 12, b"\x88\xf8"), (l2, 12, b"\x08\x00"),
        (udp4, 0, bytes.fromhex("01005e000182")), (udp4, 12, b"\x86\xdd"), (udp4, 14, b"\x46"),
        (udp4, 14, b"\x55"), (udp4, 23, b"\x06"), (udp4, 30, bytes([224, 0, 1, 130])),
        (udp4, 30, bytes([225, 0, 1, 129])), (udp4, 36, struct.pack(">H", 321)),
        (udp4, 36, struct.pack(">H", 318)), (udp4, 20, b"\x20\x00"), (udp4, 20, b"\x00\x01"),
        (udp4, 20, b"\x1f\xff"),
        (udp6, 0, bytes.fromhex("333300000182")), (udp6, 12, b"\x08\x00"), (udp6, 14, b"\x40"),
        (udp6, 20, b"\x00"), (udp6, 20, b"\x06"), (udp6, 38, b"\xfe"), (udp6, 39, b"\x1e"),
        (udp6, 44, b"\x01"), (udp6, 52, b"\x02\x81"), (udp6, 53, b"\x82"),
        (udp6, 56, struct.pack(">H", 321)),
    ]
    for data, offset, value in wrong:
        assert not tc.classify(patched(data, offset, value)).forward, (offset, value.hex())
    right = [
        (udp4, 36, struct.pack(">H", 320)), (udp4, 34, struct.pack(">H", 5000)),
        (udp4, 24, b"\x00\x00"), (udp4, 26, bytes([10, 0, 0, 1])), (udp4, 38, b"\x00\x07"),
        (udp6, 14, b"\x6f"), (udp6, 56, struct.pack(">H", 320)), (udp6, 18, b"\x00\x05"),
        (udp6, 21, b"\x40"), (l2, 6, bytes(6)), (udp4, 20, b"\x40\x00"), (udp4, 20, b"\x80\x00"),
    ]
    for data, offset, value in right:
        assert tc.classify(patched(data, offset, value)).forward, (offset, value.hex())
    # FF0X::181 for every scope X
    for scope in range(16):
        assert tc.classify(frame(tc.UDP6, scope=scope)).forward


def test_tc_classify_peer_and_unicast():
    msg = message(ptp.SYNC).pack()
    peer_l2 = tc.PEER_L2_DST + MASTER_MAC + b"\x88\xf7" + msg
    peer_udp4 = tc.PEER_IPV4_DST_MAC + MASTER_MAC + b"\x08\x00" + eth.ipv4_udp(
        bytes([192, 168, 1, 10]), tc.PEER_IPV4_DST, 319, 319, msg)
    peer_udp6 = tc.PEER_IPV6_DST_MAC + MASTER_MAC + b"\x86\xdd" + eth.ipv6_udp(
        SOURCE_IP6, tc.PEER_IPV6_DST, 319, 319, msg + bytes(2))
    for data in (peer_l2, peer_udp4, peer_udp6):
        assert not tc.classify(data).forward
    # the primary MAC group with the peer-delay address, and the reverse
    assert not tc.classify(patched(frame(tc.UDP4), 30, tc.PEER_IPV4_DST)).forward
    assert not tc.classify(patched(frame(tc.UDP6), 38, tc.PEER_IPV6_DST)).forward
    assert not tc.classify(patched(frame(tc.UDP4), 0, tc.PEER_IPV4_DST_MAC)).forward
    # unicast MAC or IP
    unicast = bytes.fromhex("020000000001")
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        assert not tc.classify(patched(frame(transport), 0, unicast)).forward
    assert not tc.classify(patched(frame(tc.UDP4), 30, bytes([192, 168, 0, 1]))).forward
    assert not tc.classify(patched(frame(tc.UDP6), 38, eth.IP6_DEFAULT)).forward
    # other frames to the groups
    arp = eth.PTP_L2_DST + MASTER_MAC + b"\x08\x06" + bytes(46)
    assert not tc.classify(arp).forward
    assert not tc.classify(bytes(60)).forward


def test_tc_classify_lengths():
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        full = frame(transport, message(ptp.SYNC)) + bytes(64)
        forward, correct = tc.FORWARD_MIN[transport], tc.CORRECT_MIN[transport]
        assert forward == tc.PTP_OFFSET[transport] + 34 and correct == forward + 10
        for length in (forward - 1, forward, correct - 1, correct, correct + 1):
            got = tc.classify(full[:length])
            assert got.forward == (length >= forward), (transport, length)
            assert got.correct == (length >= correct), (transport, length)
        # a Delay_Req likewise, a Follow_Up never
        for msg_type, corrected in ((ptp.DELAY_REQ, True), (ptp.FOLLOW_UP, False)):
            data = (frame(transport, message(msg_type)) + bytes(64))[:correct]
            assert tc.classify(data).correct == corrected
    # the frames the block and the model master send: Sync over IPv4 ends exactly at 86
    assert len(frame(tc.UDP4)) == 86 and tc.classify(frame(tc.UDP4)).correct
    assert len(frame(tc.UDP6)) == 108 and len(frame(tc.L2)) == 60
    # a short IPv6 Sync is forwarded unchanged
    short = frame(tc.UDP6)[:100]
    assert tc.egress_frame(short) == short
    # MAC RX end status
    assert not tc.rx_clean(63) and tc.rx_clean(64) and tc.rx_clean(1522)
    assert not tc.rx_clean(1523) and not tc.rx_clean(100, fcs_ok=False)
    assert not tc.rx_clean(100, code_error=True) and tc.rx_clean(2000, max_frame_len=2000)


def test_tc_egress_frames():
    amount = 311 * FRAC + FRAC // 2
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        for msg_type in (ptp.SYNC, ptp.DELAY_REQ, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE):
            data = frame(transport, message(msg_type, correction=FRAC))
            out = tc.egress_frame(data, amount if msg_type in ptp.EVENT_TYPES else None)
            assert len(out) == len(data)
            if msg_type in ptp.EVENT_TYPES:
                assert tc.read_correction(out, transport) == FRAC + amount
                back = ptp.parse(eth.ptp_payload(out)[1])
                assert back.correction == FRAC + amount and back.sequence_id == 7
            else:
                assert out == data
    assert tc.egress_frame(patched(frame(tc.L2), 0, bytes(6)), 5) is None
    try:
        tc.egress_frame(frame(tc.L2))
    except ValueError:
        pass
    else:
        raise AssertionError("an event frame without its residence was built")


# drops

def test_tc_drop_accounting():
    event = tc.classify(frame(tc.L2))
    general = tc.classify(frame(tc.L2, message(ptp.FOLLOW_UP)))
    other = tc.classify(patched(frame(tc.L2), 0, bytes(6)))
    assert tc.counters_of(event) == (tc.FWD, tc.CORRECTED)
    assert tc.counters_of(general) == (tc.FWD,)
    assert tc.counters_of(other, flushed=True) == ()
    # the order flush, space, timestamp, age
    assert tc.counters_of(event, flushed=True, no_space=True, ts_valid=False, wait_cycles=10 ** 6) \
        == (tc.DROP_FLUSH,)
    assert tc.counters_of(event, no_space=True, ts_valid=False, wait_cycles=10 ** 6) == \
        (tc.DROP_SPACE,)
    assert tc.counters_of(event, ts_valid=False, wait_cycles=10 ** 6) == (tc.DROP_TS,)
    assert tc.counters_of(event, stepped=True, wait_cycles=10 ** 6) == (tc.DROP_TS,)
    assert tc.counters_of(event, wait_cycles=10 ** 6) == (tc.DROP_AGE,)
    # timestamp faults do not touch general frames
    assert tc.counters_of(general, ts_valid=False, stepped=True) == (tc.FWD,)
    assert tc.counters_of(general, stepped=True, wait_cycles=10 ** 6) == (tc.DROP_AGE,)
    # too old once 16 ns times the wait exceeds the register
    assert not tc.too_old(62_500) and tc.too_old(62_501)
    assert not tc.too_old(0, 0) and tc.too_old(1, 0) and not tc.too_old(1, 16)
    assert tc.max_residence_ns(0x3FFF_FFFF) == tc.MAX_RESIDENCE_LIMIT
    assert not tc.too_old(62_499_999, 0x3FFF_FFFF) and tc.too_old(62_500_000, 0x3FFF_FFFF)
    assert tc.max_residence_ns(1_000_000_000) == 999_999_999
    counters = tc.Counters()
    counters.add(1, tc.counters_of(event), 99)
    counters.add(1, tc.counters_of(general))
    counters.add(1, tc.counters_of(event, stepped=True))
    assert counters.register(tc.FWD, 1) == 2 and counters.register(tc.CORRECTED, 1) == 1
    assert counters.register(tc.DROP_TS, 1) == 1 and counters.register(tc.FWD, 0) == 0
    assert counters.last_residence == [0, 99]


def test_tc_descriptor():
    ts = Timestamp(3, 999_999_999, 0xFFFF)
    value = tc.descriptor(start=1023, length=1522, transport=tc.UDP6, correct=True, ts_valid=True,
                          ts=ts, arrival=(1 << 26) + 5)
    assert value < 1 << tc.DESCRIPTOR_BITS and value >> 72 == 5
    assert value & 0x3FF == 1023 and (value >> 10) & 0x7FF == 1522 and (value >> 21) & 3 == 2
    assert (value >> 23) & 7 == 0b111 and (value >> 26) & ((1 << 30) - 1) == 999_999_999
    assert (value >> 56) & 0xFFFF == 0xFFFF


# tshark decodes the frames the model builds

def test_tc_frames_decode_in_tshark():
    cases = []
    amount = 1234 * FRAC + 0x2345
    for transport in (tc.L2, tc.UDP4, tc.UDP6):
        for msg_type in (ptp.SYNC, ptp.DELAY_REQ, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE):
            for old in (0, -7 * FRAC, 5 * FRAC + 3):
                msg = message(msg_type, correction=old, requesting_identity=0x0200_00FF_FE00_0001,
                              requesting_port=1)
                data = frame(transport, msg)
                event = msg_type in ptp.EVENT_TYPES
                cases.append((transport, data, tc.egress_frame(data, amount if event else None),
                              old + (amount if event else 0)))
    for transport in (tc.UDP4, tc.UDP6):
        data = zero_result_frame(transport, 0, amount)
        cases.append((transport, data, tc.egress_frame(data, amount), amount))
        data = patched(frame(transport), tc.CHECKSUM_OFFSET[transport], bytes(2))
        cases.append((transport, data, tc.egress_frame(data, amount), amount))
    data = frame(tc.L2, message(correction=tc.CORRECTION_MAX - 5))
    cases.append((tc.L2, data, tc.egress_frame(data, amount), tc.CORRECTION_MAX))
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "tc.pcap"
        pcap = eth.PcapWriter(path)
        for n, (_, _, out, _) in enumerate(cases):
            pcap.write(n * 1000, out)
        pcap.close()
        packets = tshark_decode(path)
    assert len(packets) == len(cases)
    zero_fields = 0
    for n, (layers, (transport, data, out, correction)) in enumerate(zip(packets, cases)):
        # a zero UDP/IPv6 checksum is illegal and stays so, as it came in
        zero6 = transport == tc.UDP6 and checksum_field(out, transport) == 0
        assert frame_flags(layers) == (["Illegal checksum value (0)"] if zero6 else []), \
            (n, frame_flags(layers))
        fields = ptp_fields(layers)
        assert int(fields["ptp.v2.correction.ns"]) == correction >> 16, (n, fields)
        assert int(fields["ptp.v2.versionptp"]) == 2
        if transport == tc.L2:
            assert "udp" not in layers
            continue
        status = flatten(layers)["udp.checksum.status"]
        if checksum_field(out, transport) == 0:
            zero_fields += 1
            assert checksum_field(data, transport) == 0 and status != ["1"]
        else:
            assert status == ["1"], (n, status, out.hex())
    assert zero_fields == 2


@cocotb.test()
async def tc_model_checks(dut):
    """Every check in the simulator, so that CI runs them without pytest."""
    await Timer(1, "ns")
    failed = run_all(dut._log.error, dut._log.info)
    assert not failed, f"transparent clock model checks failed: {failed}"


def run_all(log=print, summary=print):
    """Every check of this file and of the bench checks. Returns the names of those that failed."""
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import test_tc_checkers
    failed = []
    checks = [(module, name) for module in (sys.modules[__name__], test_tc_checkers)
              for name in sorted(dir(module)) if name.startswith("test_tc_")]
    for module, name in checks:
        try:
            getattr(module, name)()
        except Exception:  # every failing check is reported, not only the first
            failed.append(name)
            log(f"{name}:\n{traceback.format_exc()}")
    summary(f"{len(checks) - len(failed)} of {len(checks)} transparent clock model checks passed")
    return failed

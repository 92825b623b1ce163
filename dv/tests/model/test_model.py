"""Self-tests of the reference model, with no RTL. Runs under pytest or from the cocotb runner."""

import random
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import code8b10b as cg  # noqa: E402
from sqmodel import delay, eth, ptp  # noqa: E402
from sqmodel.link import (MasterEnd, LinkConfig, BIT_FS, CYCLE_FS, LANE_FS,  # noqa: E402
                          fs_to_subns)
from sqmodel.pcs import PcsTx, PcsRx, AnPartner, SerdesRx, Aligner  # noqa: E402
from sqmodel.timefmt import Timestamp, difference, add_interval, FRAC, NS_PER_SEC  # noqa: E402
from sqmodel.tshark import (expert_warnings, flatten, frame_flags, ptp_fields,  # noqa: E402
                            tshark_decode)

EPOCH_FS = (1_800_000_000 * NS_PER_SEC + 123_456_789) * 1_000_000 + 300_000


def test_8b10b_tables():
    # K28.5 at RD- is 001111 1010 in abcdei fghj order
    assert format(cg.ENCODE[(True, cg.K28_5, cg.NEG)][0], "010b")[::-1] == "0011111010"
    assert format(cg.ENCODE[(False, 0x00, cg.NEG)][0], "010b")[::-1] == "1001110100"
    # every code group decodes back, and every one is balanced within two
    for (k, octet, rd), (code, end) in cg.ENCODE.items():
        ones = bin(code).count("1")
        assert ones in (4, 5, 6)
        assert cg.DECODE[code][rd][:2] == (octet, k)
        assert end == (rd if ones == 5 else (cg.POS if ones == 6 else cg.NEG)) or ones == 5
    commas = {(k, o) for (k, o, _), (c, _) in cg.ENCODE.items() if cg.is_comma(c)}
    assert commas == {(True, 0x3C), (True, 0xBC), (True, 0xFC)}


def test_8b10b_running_disparity():
    rng = random.Random(1)
    enc, dec = cg.Encoder(), cg.Decoder()
    balance = 0
    for _ in range(20000):
        octet = rng.randrange(256)
        code = enc.code(octet)
        balance += 2 * bin(code).count("1") - 10
        assert -2 <= balance <= 2
        assert dec.code(code) == (octet, False, False, False)
    # a flipped bit is seen as a code or disparity error within a few groups
    errors = 0
    for _ in range(200):
        code = enc.code(rng.randrange(256)) ^ (1 << rng.randrange(10))
        _, _, code_err, disp_err = dec.code(code)
        errors += code_err or disp_err
        dec.rd = enc.rd
    assert errors > 100
    # after an invalid group the disparity follows its sub-blocks: 111110 is
    # positive and 0000 negative, although the group holds five ones
    dec.rd = cg.POS
    assert dec.code(cg.code_to_int("1111100000"))[2]
    assert dec.rd == cg.NEG


def test_crc_and_ipv4():
    assert eth.fcs(b"123456789") == (0xCBF43926).to_bytes(4, "little")
    frame = eth.ptp_frame(bytes(6), bytes(44), True, "udp")
    assert eth.ipv4_checksum(frame[14:34]) == 0
    assert eth.fcs_ok(eth.add_fcs(frame))
    assert not eth.fcs_ok(eth.add_fcs(frame)[:-1] + b"\x00")


def test_pcs_frames():
    rng = random.Random(2)
    tx, rx = PcsTx(), PcsRx()
    sent = [eth.add_fcs(bytes(rng.getrandbits(8) for _ in range(rng.randint(14, 300))))
            for _ in range(40)]
    for i, frame in enumerate(sent):
        tx.queue(frame, tag=i)
    sfds, got = {}, []
    for word_index in range(20000):
        word, sfd = tx.word()
        if sfd:
            assert sfd[0] == 1
            sfds[sfd[1]] = word_index
        for event in rx.step(word, word_index):
            assert event[0] != "error", event
            if event[0] == "frame":
                got.append(event[1])
    assert [bytes(g["data"]) for g in got] == sent
    assert [g["sfd_word"] for g in got] == [sfds[i] for i in range(len(sent))]
    assert all(g["sfd_lane"] == 1 and not g["errors"] for g in got)
    assert rx.code_errors == 0 and rx.disparity_errors == 0


def _an_pair(link_timer, restart_b_at=None, words=20000):
    a_tx, b_tx, a_rx, b_rx = PcsTx(), PcsTx(), PcsRx(), PcsRx()
    a, b = AnPartner(link_timer), AnPartner(link_timer, ability=cg.D21_5 & 0 | 0x20 | 0x180)
    ok_at = None
    for n in range(words):
        if n == restart_b_at:
            b.restart()
        a_tx.config, b_tx.config = a.tx_config(), b.tx_config()
        word_a, _ = a_tx.word()
        word_b, _ = b_tx.word()
        a.step(a_rx.step(word_b, n))
        b.step(b_rx.step(word_a, n))
        if a.link_ok() and b.link_ok() and ok_at is None:
            ok_at = n
    return a, b, ok_at


def test_clause37_partners():
    a, b, ok_at = _an_pair(1024)
    assert a.link_ok() and b.link_ok()
    assert a.partner == 0x1A0 and b.partner == 0x20
    assert 3 * 1024 <= ok_at <= 4 * 1024, ok_at
    # a restart of one side takes the other through negotiation again
    a, b, _ = _an_pair(256, restart_b_at=3000, words=8000)
    assert a.link_ok() and b.link_ok() and a.restarts >= 1


def _aligned_frames(master, first, last):
    """Align a fresh receiver by bit-slip over words first to last, collect (frame, slide)."""
    aligner, pcs = Aligner(), PcsRx()
    base = master.phase_fs + master.rx_phase_fs
    frames = []
    for k in range(first, last):
        edge = base + k * CYCLE_FS
        word = master.rx_word(edge - CYCLE_FS)
        if aligner.step(word):
            master.bitslip(k)
        if not aligner.aligned:
            continue
        slide = master.serdes.slips
        for event in pcs.step(word, edge + 0):
            if event[0] == "frame":
                frames.append((event[1], slide))
    return frames


def _check_rx_timestamps(master, frames):
    syncs = 0
    for info, slide in frames:
        # RX timestamp rule: sampling edge + 8 ns for lane 1 - 800 ps per slide
        rx_fs = info["sfd_word"] + LANE_FS * info["sfd_lane"] - slide * BIT_FS
        msg = ptp.parse(eth.ptp_payload(bytes(info["data"][:-4]))[1])
        if msg.msg_type != ptp.SYNC:
            continue
        plane_fs, t1 = master.sent_syncs[msg.sequence_id]
        assert rx_fs - plane_fs == master.link.master_to_slave_fs()
        syncs += 1
    assert syncs >= 2


def test_serdes_framing_and_rx_timestamp():
    for seed in range(6):
        rng = random.Random(seed)
        link = LinkConfig(tx_peer=rng.randrange(1 << 24), rx_local=rng.randrange(1 << 24),
                          fiber_sm_subns=rng.randrange(200, 3000) * FRAC)
        master = MasterEnd(0, link, rng, EPOCH_FS)
        master.an.enabled = False
        master.an.restart()
        master.phase_fs = rng.randrange(CYCLE_FS)
        rx_phase = master.connect()
        assert rx_phase == link.master_to_slave_fs() + master.serdes.divider * BIT_FS
        _check_rx_timestamps(master, _aligned_frames(master, 40, 9000))
        assert master.serdes.slips == master.serdes.divider
        # a re-link keeps the slip count, so the receiver slips on from it to the new phase
        master.disconnect()
        master.connect((master.serdes.divider + rng.randrange(1, 20)) % 20)
        _check_rx_timestamps(master, _aligned_frames(master, 9000, 18000))
        assert master.serdes.slips == master.serdes.divider
        assert master.serdes.violations == []


def test_bitslip_rule():
    rng = random.Random(5)
    serdes = SerdesRx(rng, garbage_cycles=0)
    serdes.link_up(divider=0)
    stream = {m: rng.getrandbits(20) for m in range(-2, 50)}
    reference = [serdes.word(k, stream.get) for k in range(5, 10)]
    for slips in range(1, 20):
        serdes.slip(100 * slips)
        for k in range(5, 10):
            word = serdes.word(k, stream.get)
            for j in range(20 - slips):
                assert (word >> (j + slips)) & 1 == (reference[k - 5] >> j) & 1
    serdes.slip(100 * 19 + 10)
    assert serdes.violations and serdes.violations[-1][1] == 10


def test_slip_count_kept_until_receiver_reset():
    rng = random.Random(6)
    serdes = SerdesRx(rng, garbage_cycles=0)
    stream = {m: rng.getrandbits(20) for m in range(-2, 50)}
    aligned = [stream[k] for k in range(5, 10)]

    def words():
        return [serdes.word(k, stream.get) for k in range(5, 10)]

    serdes.link_up(divider=9)
    for n in range(9):
        serdes.slip(100 * n)
    assert words() == aligned
    # a new link-up moves only the divider, 16 - 9 more slips align it
    serdes.link_up(divider=16)
    assert serdes.slips == 9 and words() != aligned
    for n in range(7):
        serdes.slip(2000 + 100 * n)
    assert serdes.slips == 16 and words() == aligned
    # the receiver reset returns the boundary to no slip, 16 slips from there
    serdes.reset(5000)
    assert serdes.slips == 0 and serdes.resets == [5000] and words() != aligned
    for n in range(16):
        serdes.slip(6000 + 100 * n)
    assert words() == aligned
    assert serdes.violations == []


def test_serdes_stream_late_boundary():
    rng = random.Random(8)
    encoder = cg.Encoder()
    for offset in (0, 7, 19):
        serdes = SerdesRx(rng, late_boundary=True)
        serdes.restart(offset)
        aligner = Aligner()
        for cycle in range(1500):
            while serdes.available() < 80:
                serdes.push_groups([encoder.code(cg.K28_5, True), encoder.code(cg.D16_2)])
            if aligner.step(serdes.next_word()):
                serdes.pulse()
        # the first word starts offset bits in, so offset slips align it
        assert aligner.aligned and serdes.slips == offset
        assert serdes.violations == []

    # pulses 10 cycles apart violate the rule, also across a receiver reset
    serdes.pulse()
    serdes.cycle += 5
    serdes.reset(serdes.cycle)
    serdes.cycle += 5
    serdes.pulse()
    assert serdes.violations == [(serdes.cycle, 10)] and serdes.slips == 1


def test_time_difference_and_range():
    a = Timestamp(1_800_000_000, 5, 7)
    assert difference(a, Timestamp(1_800_000_000 - 140_000, 999_999_999, 0))[0]
    assert not difference(a, Timestamp(1_800_000_000 - 140_001, 0, 0))[0]
    assert not difference(a, Timestamp(0, 0))[0]
    ok, d = difference(Timestamp(10, 0, 0), Timestamp(9, 999_999_999, 1))
    assert ok and d == FRAC - 1
    assert add_interval(Timestamp(9, 999_999_999, 65535), 1) == Timestamp(10, 0, 0)
    assert add_interval(Timestamp(10, 0, 0), -1) == Timestamp(9, 999_999_999, 65535)
    for bad in ((0, NS_PER_SEC, 0), (0, 0, FRAC)):
        try:
            Timestamp(*bad)
        except ValueError:
            continue
        raise AssertionError("timestamp format not checked")


def test_asymmetry_factor():
    assert delay.asymmetry_factor(0) == 1 << 31
    rng = random.Random(3)
    for _ in range(500):
        cfg = rng.randrange(-(1 << 30), 1 << 30)
        q = delay.asymmetry_factor(cfg)
        a = cfg / (1 << 30)
        assert abs(q / (1 << 32) - (1 + a) / (2 + a)) < 2 ** -31
    # the modelled fiber follows fiber_ms = (1 + a) * fiber_sm
    link = LinkConfig(fiber_sm_subns=1_000_000, asymmetry=1 << 28)
    assert link.fiber_ms_subns == 1_250_000
    link = LinkConfig(fiber_sm_subns=1_000_000, asymmetry=-(1 << 28))
    assert link.fiber_ms_subns == 750_000
    # arithmetic shift rounds toward minus infinity
    assert delay.split_fiber(-1, 1 << 31) == -1
    assert delay.split_fiber(3, 1 << 31) == 1


def _exchange(rng, config, truth, slave_offset_subns, t1_subns):
    t1 = Timestamp.from_subns(t1_subns)
    t2 = Timestamp.from_subns(t1_subns + truth["ms"] + slave_offset_subns)
    t3_subns = t2.to_subns() + rng.randrange(1000, 50000) * FRAC
    t3 = Timestamp.from_subns(t3_subns)
    t4_exact = t3_subns - slave_offset_subns + truth["sm"]
    c_sync = t1.frac
    t1 = Timestamp(t1.sec, t1.ns)
    t4 = Timestamp.from_subns(t4_exact)
    c_dresp = -t4.frac
    t4 = Timestamp(t4.sec, t4.ns)
    return t1, t2, t3, t4, c_sync, c_dresp


def test_delay_engine_exact():
    rng = random.Random(4)
    for _ in range(200):
        config = delay.PortConfig(tx_local=rng.randrange(1 << 28), rx_local=rng.randrange(1 << 28),
                                  tx_peer=rng.randrange(1 << 28), rx_peer=rng.randrange(1 << 28),
                                  asymmetry=rng.randrange(-(1 << 27), 1 << 27))
        fiber_sm = rng.randrange(1, 50_000) * FRAC + rng.randrange(FRAC)
        fiber_ms = fiber_sm + (fiber_sm * config.asymmetry >> 30)
        truth = dict(ms=config.tx_peer + fiber_ms + config.rx_local,
                     sm=config.tx_local + fiber_sm + config.rx_peer)
        port = delay.DelayPort(config)
        offset = rng.randrange(-10**6, 10**6) * FRAC + rng.randrange(FRAC)
        t1_subns = EPOCH_FS * FRAC // 10**6 + rng.randrange(10**12)
        t1, t2, t3, t4, c_sync, c_dresp = _exchange(rng, config, truth, offset, t1_subns)
        assert port.sync_pair(t1, t2, 0, c_sync, True) == []
        results = port.delay_pair(t3, t4, 0, c_dresp)
        assert [r.kind for r in results] == ["rt", "delay"]
        assert results[0].value == truth["ms"] + truth["sm"]
        # the split loses at most one LSB on each side of the asymmetry factor
        assert abs(port.delay_ms - truth["ms"]) <= 2 + (fiber_ms >> 28)
        out = port.sync_pair(t1, t2, 0, c_sync, True)
        assert out[0].kind == "offset" and out[0].value == offset + truth["ms"] - port.delay_ms


def test_delay_engine_checks_and_windows():
    config = delay.PortConfig(rt_limit_ns=10_000, rt_threshold=100 * FRAC,
                              offset_threshold=50 * FRAC)
    port = delay.DelayPort(config)
    base = Timestamp(1_800_000_000, 999_999_000)
    t2 = add_interval(base, 500 * FRAC)
    # t4 not after t1, t3 before t2, round trip over the limit, epoch change
    assert port.delay_pair(t2, base, 0, 0) == [delay.Result("discard", detail="no sync")]
    port.sync_pair(base, t2, 0, 0, True)
    assert port.delay_pair(add_interval(t2, 10 * FRAC), base, 0, 0)[0].detail == "order t4-t1"
    assert port.delay_pair(add_interval(t2, -FRAC), add_interval(base, 2000 * FRAC), 0, 0)[0].detail == "order t3-t2"
    assert port.delay_pair(add_interval(t2, 10 * FRAC), add_interval(base, 20_000 * FRAC), 0, 0)[0].detail == "round trip"
    assert port.delay_pair(add_interval(t2, 10 * FRAC), add_interval(base, 1010 * FRAC), 1, 0)[0].detail == "epoch"
    assert port.discarded_epoch == 1 and not port.delay_valid
    # rt of 1000 ns, then the median window
    for rt_ns, used in ((1000, True), (1010, True), (5000, True), (1005, True), (2000, False),
                        (990, True)):
        t4 = add_interval(base, (rt_ns + 10) * FRAC)
        result = port.delay_pair(add_interval(t2, 10 * FRAC), t4, 0, 0)
        assert result[0].kind == "rt" and result[0].used == used, (rt_ns, result)
    assert port.rt_window.samples == [1010 * FRAC, 5000 * FRAC, 1005 * FRAC, 2000 * FRAC, 990 * FRAC]
    # a real step is rejected three times, then the median has moved with it
    window = delay.MedianWindow(50)
    seen = [window.offer(v) for v in (0, 1, 2, 400, 401, 402, 403)]
    assert seen == [True, True, True, False, False, False, True]


def test_coarse_and_forward_set():
    config = delay.PortConfig()
    port = delay.DelayPort(config)
    t1 = Timestamp(1_800_000_000, 999_999_990)
    t2 = Timestamp(0, 1000, 123)
    assert port.sync_pair(t1, t2, 0, 5 * FRAC, False)[0].detail == "coarse"
    value = port.set_value(t1, t2, 5 * FRAC, Timestamp(0, 1100, 0))
    # 999,999,990 + 5 + 99.998 ns = 1,000,000,094.998 ns, rounded down to 16
    assert value == Timestamp(1_800_000_001, 80, 0)
    # valid time: forward differences must agree three times, backward ones never set
    kinds = [port.sync_pair(Timestamp(1_800_000_000 + i, 0), Timestamp(i, 0), 0, 0, True)[0].detail
             for i in range(3)]
    assert kinds == ["range forward", "range forward", "forward"]
    kinds = [port.sync_pair(Timestamp(i, 0), Timestamp(1_800_000_000 + i, 0), 0, 0, True)[0].detail
             for i in range(4)]
    assert kinds == ["range backward"] * 4
    port.forward_run = 0
    kinds = [port.sync_pair(Timestamp(1_800_000_000 + i, 2_000_000 * (i == 1)), Timestamp(i, 0), 0, 0,
                            True)[0].detail for i in range(3)]
    assert kinds == ["range forward"] * 3


def test_delay_engine_rules():
    assert delay.asymmetry_factor(-(1 << 31)) == 0
    assert delay.asymmetry_factor(-(1 << 30)) == 0
    config = delay.PortConfig(rt_threshold=100 * FRAC)
    port = delay.DelayPort(config)
    t1 = Timestamp(1000, 0)
    t2 = Timestamp(1000, 500)

    # the round trip follows used samples only
    port.sync_pair(t1, t2, 0, 0, True)
    for rt_ns in (1000, 1002, 1001, 9000):
        port.delay_pair(Timestamp(1000, 600), Timestamp(1000, rt_ns + 100), 0, 0)
    assert port.round_trip == 1001 * FRAC

    # a round trip at or below zero is an order error, t4 - t3 out of range a range fault
    result = port.delay_pair(Timestamp(1000, 600), Timestamp(1000, 50), 0, 0)[0]
    assert (result.detail, result.code) == ("order round trip", delay.ORDER_ROUND_TRIP)
    far = Timestamp(200_000, 0)
    result = port.delay_pair(Timestamp(1000, 600), far, 0, 0, time_valid=True)[0]
    assert (result.kind, result.code) == ("fault", delay.RANGE_DELAY)
    assert port.delay_pair(Timestamp(1000, 600), far, 0, 0, time_valid=False)[0].kind == "discard"

    # a clear drops the Sync pair with the delay
    port.clear()
    assert port.delay_pair(Timestamp(1000, 600), Timestamp(1000, 1100), 0, 0)[0].detail == "no sync"

    # each forward jump is compared with the one before, so a slow drift still sets
    kinds = [port.sync_pair(Timestamp(1_800_000_000, 900_000 * i), Timestamp(5, 0), 0, 0, True)[0].detail
             for i in range(3)]
    assert kinds == ["range forward", "range forward", "forward"]


def test_ptp_messages():
    rng = random.Random(6)
    for msg_type in (ptp.SYNC, ptp.DELAY_REQ, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE):
        msg = ptp.Message(msg_type, rng.randrange(1 << 16), rng.getrandbits(64),
                          correction=rng.randrange(-(1 << 63), 1 << 63),
                          timestamp=(rng.getrandbits(48), rng.randrange(NS_PER_SEC)),
                          requesting_identity=rng.getrandbits(64), requesting_port=7)
        data = msg.pack()
        assert len(data) == ptp.LENGTH[msg_type]
        back = ptp.parse(data)
        assert (back.msg_type, back.sequence_id, back.correction, back.timestamp) == \
            (msg_type, msg.sequence_id, msg.correction, msg.timestamp)


def test_model_frames_decode_in_tshark():
    messages = []
    for transport in ("l2", "udp", "udp6"):
        for msg_type in (ptp.SYNC, ptp.FOLLOW_UP, ptp.DELAY_REQ, ptp.DELAY_RESP, ptp.ANNOUNCE):
            msg = ptp.Message(msg_type, 65535, 0x0011_22FF_FE33_4455, correction=-12345 * FRAC,
                              timestamp=(1_800_000_000, 999_999_999), flags=ptp.FLAG_TWO_STEP,
                              requesting_identity=0x0200_00FF_FE00_0001, requesting_port=1)
            messages.append((transport, msg))
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "model.pcap"
        pcap = eth.PcapWriter(path)
        for n, (transport, msg) in enumerate(messages):
            pcap.write(n * 1000, eth.ptp_frame(bytes.fromhex("001122334455"), msg.pack(),
                                               msg.msg_type in ptp.EVENT_TYPES, transport,
                                               src_ip6=IP6_SOURCE, scope=5))
        pcap.close()
        packets = tshark_decode(path)
    assert len(packets) == len(messages)
    for layers, (transport, msg) in zip(packets, messages):
        assert expert_warnings(layers) == [] or msg.msg_type == ptp.SYNC, expert_warnings(layers)
        assert frame_flags(layers) == [], frame_flags(layers)
        fields = ptp_fields(layers)
        assert int(fields["ptp.v2.messagetype"], 0) == msg.msg_type, fields
        assert int(fields["ptp.v2.sequenceid"]) == 65535
        assert int(fields["ptp.v2.versionptp"]) == 2
        assert ("udp" in layers) == (transport != "l2")
        assert ("ipv6" in layers) == (transport == "udp6")
        assert int(fields["ptp.v2.correction.ns"]) == -12345
        if transport == "udp6":
            assert layers["ipv6"]["ipv6.dst"] == "ff05::181"
            assert layers["ipv6"]["ipv6.src"] == "2001:db8::1:2"
            assert layers["udp"]["udp.checksum.status"] == "1"


IP6_SOURCE = bytes.fromhex("20010db8000000000000000000010002")


def _udp6_words(msg, scope, mac):
    """The UDP/IPv6 frame of one message as 16-bit words, written out from the frame layout."""
    event = msg.msg_type in ptp.EVENT_TYPES
    body = msg.pack() + (bytes(2) if event else b"")
    udp_length = 8 + len(body)
    port = 319 if event else 320
    source = [int.from_bytes(IP6_SOURCE[i:i + 2], "big") for i in range(0, 16, 2)]
    mac_words = [int.from_bytes(mac[i:i + 2], "big") for i in range(0, 6, 2)]
    words = ([0x3333, 0x0000, 0x0181] + mac_words + [0x86DD, 0x6000, 0x0000, udp_length, 0x1101]
             + source + [0xFF00 | scope] + [0] * 6 + [0x0181, port, port, udp_length, None]
             + [int.from_bytes(body[i:i + 2], "big") for i in range(0, len(body), 2)])

    # checksum over the pseudo-header and the datagram, written out word by word
    terms = source + [0xFF00 | scope] + [0] * 6 + [0x0181, 0, udp_length, 0, 17]
    terms += [port, port, udp_length, 0] + words[31:]
    total = sum(terms)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    words[30] = (~total & 0xFFFF) or 0xFFFF
    return words


def test_udp6_frame_layout():
    rng = random.Random(21)
    mac = bytes.fromhex("0a1b2c3d4e5f")
    zero_checksum = None
    for msg_type in (ptp.SYNC, ptp.DELAY_REQ, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE):
        for _ in range(20):
            scope = rng.randrange(16)
            msg = ptp.Message(msg_type, rng.randrange(1 << 16), rng.getrandbits(64),
                              domain=rng.randrange(256),
                              correction=rng.randrange(-(1 << 63), 1 << 63),
                              timestamp=(rng.getrandbits(48), rng.randrange(NS_PER_SEC)))
            frame = eth.ptp_frame(mac, msg.pack(), msg_type in ptp.EVENT_TYPES, "udp6",
                                  src_ip6=IP6_SOURCE, scope=scope)
            words = [int.from_bytes(frame[i:i + 2], "big") for i in range(0, len(frame), 2)]
            assert words == _udp6_words(msg, scope, mac)
            assert len(frame) + 4 == {ptp.SYNC: 112, ptp.DELAY_REQ: 112, ptp.FOLLOW_UP: 110,
                                      ptp.DELAY_RESP: 120, ptp.ANNOUNCE: 130}[msg_type]
            decision = ptp.receive(frame, "udp6", msg.domain)
            assert decision.handled and not decision.counted
            assert decision.message.sequence_id == msg.sequence_id
            assert eth.ptp_payload(frame)[0] == "udp6"

    # a Sync whose sum is 0xFFFF is sent with 0xFFFF, and zero in the field is refused
    msg = ptp.Message(ptp.SYNC, 0, 0x0011_22FF_FE33_4455, domain=4, flags=ptp.FLAG_TWO_STEP)
    for seq in range(1 << 16):
        msg.sequence_id = seq
        frame = eth.ptp_frame(mac, msg.pack(), True, "udp6", src_ip6=IP6_SOURCE)
        if frame[60:62] == b"\xff\xff":
            zero_checksum = frame
            break
    assert zero_checksum is not None
    assert ptp.receive(zero_checksum, "udp6", 4).handled
    cleared = zero_checksum[:60] + bytes(2) + zero_checksum[62:]
    assert ptp.receive(cleared, "udp6", 4) == ptp.RxDecision(False, True)


def _udp6_case(msg, **options):
    """A UDP/IPv6 frame of `msg` with the header options of eth.ipv6_udp."""
    trailer = options.pop("trailer", msg.msg_type in ptp.EVENT_TYPES)
    port = options.pop("port", 319 if msg.msg_type in ptp.EVENT_TYPES else 320)
    tail = options.pop("tail", b"")
    payload = msg.pack() + (bytes(2) if trailer else b"") + options.pop("payload_extra", b"")
    ip = eth.ipv6_udp(IP6_SOURCE, eth.ipv6_ptp_dst(), port, port, payload, **options)
    return eth.PTP_IPV6_DST_MAC + bytes(6) + b"\x86\xdd" + ip + tail


def test_udp6_receive_rules():
    sync = ptp.Message(ptp.SYNC, 7, 0x1122_3344_5566_7788, domain=9, flags=ptp.FLAG_TWO_STEP)
    announce = ptp.Message(ptp.ANNOUNCE, 8, 0x1122_3344_5566_7788, domain=9)
    good = _udp6_case(sync)
    datagram = len(good) - 54
    hop_by_hop = bytes([17, 0, 1, 4, 0, 0, 0, 0])
    odd = _udp6_case(announce, payload_extra=b"\x55")
    short_ml = ptp.Message(ptp.DELAY_RESP, 3, 1, domain=9)
    # messageLength 44 in a Delay_Resp, with a checksum that is right for those bytes
    short_ml_frame = bytearray(_udp6_case(short_ml, checksum=0))
    short_ml_frame[64:66] = (44).to_bytes(2, "big")
    checksum = eth.udp6_checksum(short_ml_frame[22:38], short_ml_frame[38:54],
                                 bytes(short_ml_frame[54:]))
    short_ml_frame[60:62] = checksum.to_bytes(2, "big")
    assert eth.udp6_read(bytes(short_ml_frame)).checksum_ok
    cases = [
        ("good", good, (True, False)),
        ("no trailer", _udp6_case(sync, trailer=False), (True, False)),
        ("trailer on a general message", _udp6_case(announce, trailer=True), (True, False)),
        ("bad checksum", _udp6_case(sync, checksum=0x1234), (False, True)),
        ("zero checksum", _udp6_case(sync, checksum=0), (False, True)),
        ("hop-by-hop header", _udp6_case(sync, extension=hop_by_hop), (False, False)),
        ("odd UDP length", odd, (True, False)),
        ("bytes past the UDP length inside the payload", _udp6_case(sync, after_udp=bytes(5)),
         (True, False)),
        ("bytes past the payload", _udp6_case(sync, tail=bytes(range(9))), (True, False)),
        ("UDP length below 8 + messageLength", _udp6_case(sync, trailer=False, udp_length=8 + 42),
         (False, True)),
        ("payload length below UDP length", _udp6_case(sync, payload_length=datagram - 2),
         (False, True)),
        ("frame shorter than the payload length", _udp6_case(sync, payload_length=datagram + 2),
         (False, True)),
        ("messageLength below the fixed length", bytes(short_ml_frame), (False, True)),
        ("general port for an event message", _udp6_case(sync, port=320), (False, False)),
        ("event port for a general message", _udp6_case(announce, port=319), (False, False)),
        ("other port", _udp6_case(sync, port=1319), (False, False)),
        ("version 4 in the IPv6 header", _udp6_case(sync, version=4), (False, False)),
        ("other domain", _udp6_case(ptp.Message(ptp.SYNC, 1, 1, domain=10)), (False, False)),
    ]
    for name, frame, want in cases:
        decision = ptp.receive(frame, "udp6", 9)
        assert (decision.handled, decision.counted) == want, name
        # a bad status never gives a record nor a count
        bad = ptp.receive(frame, "udp6", 9, status=1)
        assert (bad.handled, bad.counted, bad.message) == (want[0], False, None), name
        # another transport never handles nor counts an IPv6 frame
        for other in ("l2", "udp", 3):
            assert ptp.receive(frame, other, 9) == ptp.RxDecision(False), name
    assert ptp.receive(odd, "udp6", 9).message.announce == \
        ptp.parse(announce.pack()).announce


def test_udp6_checksum_agrees_with_tshark():
    """The receiver's checksum verdict against tshark's, on frames whose lengths nest."""
    rng = random.Random(22)
    frames = []
    for n in range(60):
        msg = ptp.Message(rng.choice([ptp.SYNC, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE]),
                          rng.randrange(1 << 16), rng.getrandbits(64), domain=rng.randrange(256))
        options = {}
        after = bytes(rng.randrange(256) for _ in range(rng.randrange(0, 6)))
        if after:
            options["after_udp"] = after
            if rng.random() < 0.5:
                options["udp_length"] = 8 + len(msg.pack()) + 2 * (msg.msg_type == ptp.SYNC) + 1
        if n % 4 == 1:
            options["checksum"] = rng.choice([0, rng.randrange(1, 1 << 16)])
        frames.append(eth.ptp_frame(bytes.fromhex("021122334455"), msg.pack(),
                                    msg.msg_type in ptp.EVENT_TYPES, "udp6",
                                    src_ip6=rng.getrandbits(128).to_bytes(16, "big"),
                                    scope=rng.randrange(16), **options))
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "checksums.pcap"
        pcap = eth.PcapWriter(path)
        for n, frame in enumerate(frames):
            pcap.write(n * 1000, frame)
        pcap.close()
        packets = tshark_decode(path)
    verdicts = []
    for layers, frame in zip(packets, frames):
        udp = eth.udp6_read(frame)
        good = flatten(layers)["udp.checksum.status"] == ["1"]
        assert udp.checksum_ok == good, (frame.hex(), layers["udp"])
        verdicts.append(good)
    assert len(packets) == len(frames) and 0 < sum(verdicts) < len(verdicts)


def test_master_follow_up_and_delay_resp():
    rng = random.Random(8)
    link = LinkConfig(tx_peer=3 * FRAC, rx_local=4 * FRAC, tx_local=5 * FRAC, rx_peer=6 * FRAC,
                      fiber_sm_subns=700 * FRAC, asymmetry=1 << 22)
    master = MasterEnd(0, link, rng, EPOCH_FS, transport="udp")
    master.an.enabled = False
    master.an.restart()
    rx_phase = master.connect(divider=0)
    slave_tx = PcsTx()
    aligned, pcs = [], PcsRx()
    for k in range(10, 12000):
        edge = master.phase_fs + rx_phase + k * CYCLE_FS
        word = master.rx_word(edge - CYCLE_FS)
        for event in pcs.step(word, edge):
            if event[0] == "frame":
                aligned.append(event[1])
        if k == 6000:
            req = ptp.Message(ptp.DELAY_REQ, 77, 0x0200_00FF_FE00_0001, correction=-777)
            slave_tx.queue(eth.add_fcs(eth.ptp_frame(bytes(6), req.pack(), True, "udp")), "req")
        word, sfd = slave_tx.word()
        ref_edge = k * CYCLE_FS + 3_000_000
        if sfd:
            req_fs = ref_edge + LANE_FS
        master.tx_word(word, ref_edge)
    messages = [ptp.parse(eth.ptp_payload(bytes(f["data"][:-4]))[1]) for f in aligned]
    syncs = {m.sequence_id for m in messages if m.msg_type == ptp.SYNC}
    follow_ups = [m for m in messages if m.msg_type == ptp.FOLLOW_UP]
    assert len(syncs) >= 2 and {m.sequence_id for m in follow_ups} <= syncs
    for m in follow_ups:
        plane_fs, t1 = master.sent_syncs[m.sequence_id]
        assert m.timestamp == (t1.sec, t1.ns) and m.correction == t1.frac >= 0
        assert fs_to_subns(EPOCH_FS + plane_fs) == Timestamp(*m.timestamp).to_subns() + m.correction
    responses = [m for m in messages if m.msg_type == ptp.DELAY_RESP]
    assert len(responses) == 1 and responses[0].sequence_id == 77
    t4_subns = Timestamp(*responses[0].timestamp).to_subns() - responses[0].correction - 777
    assert t4_subns == fs_to_subns(EPOCH_FS + req_fs + link.slave_to_master_fs())
    assert responses[0].correction <= 0

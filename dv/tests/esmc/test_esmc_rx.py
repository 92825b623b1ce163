"""ESMC parser: each acceptance rule, line rate, reset in the middle of a PDU."""

import cocotb

from esmc_tb import PARTNER, Harness, random_ext, random_ql, words
from sqmodel.esmc import QL_PRC, QL_SEC, QL_SSU_A, ExtTlv, build_pdu, parse
from sqmodel.mac import STATUS_CODE, STATUS_CRC, STATUS_LONG, STATUS_RUNT

EXT = ExtTlv(0x22, 0x0011223344556677, 0x03, 4, 1)


def parser_cases():
    """(name, frame, MAC status), each breaking at most one rule."""
    plain = build_pdu(PARTNER, QL_PRC)
    with_ext = build_pdu(PARTNER, QL_SEC, ext=EXT)
    cases = [
        ("plain PDU", plain, 0),
        ("event flag, reserved bits, high SSM nibble",
         build_pdu(PARTNER, QL_SSU_A, event=True, low_flags=5, reserved=0xABCDEF, ssm_high=0xC), 0),
        ("extended TLV", with_ext, 0),
        ("unlisted code", build_pdu(PARTNER, 0x7), 0),
        ("odd length", plain + b"\x5a", 0),
        ("long frame", plain + bytes(range(140)), 0),
        ("wrong destination", build_pdu(PARTNER, QL_PRC, dst=bytes.fromhex("0180c2000003")), 0),
        ("wrong OUI", build_pdu(PARTNER, QL_PRC, oui=bytes.fromhex("0019a8")), 0),
        ("wrong first OUI byte", build_pdu(PARTNER, QL_PRC, oui=bytes.fromhex("8019a7")), 0),
        ("wrong ITU subtype", build_pdu(PARTNER, QL_PRC, itu_subtype=0x0101), 0),
        ("version 2", build_pdu(PARTNER, QL_PRC, version=2), 0),
        ("version 0", build_pdu(PARTNER, QL_PRC, version=0), 0),
        ("no QL TLV", build_pdu(PARTNER, QL_PRC, ql_type=0x02), 0),
        ("QL TLV of length 5", build_pdu(PARTNER, QL_PRC, ql_length=5), 0),
        ("QL TLV of length 0x0104", build_pdu(PARTNER, QL_PRC, ql_length=0x0104), 0),
        ("extended TLV of length 19", build_pdu(PARTNER, QL_SEC, ext=EXT, ext_length=19), 0),
        ("extended TLV of length 0x0114", build_pdu(PARTNER, QL_SEC, ext=EXT, ext_length=0x114), 0),
        ("extended TLV cut after byte 46", with_ext[:47], 0),
        ("extended TLV ending at byte 47", with_ext[:48], 0),
        ("unknown TLV after the QL TLV",
         build_pdu(PARTNER, QL_SSU_A, after=bytes.fromhex("0500060102030405")), 0),
        ("TLV type 0x02 with high length byte",
         build_pdu(PARTNER, QL_SSU_A, after=bytes.fromhex("02011400")), 0),
        ("frame ends at byte 26", plain[:27], 0),
        ("frame ends at byte 27", plain[:28], 0),
        ("bad CRC", plain, STATUS_CRC),
        ("code error", with_ext, STATUS_CODE),
        ("too long", plain + bytes(100), STATUS_LONG),
        ("runt holding byte 27", plain[:40], STATUS_RUNT),
        ("runt holding byte 14", plain[:15], STATUS_RUNT),
        ("runt ending at byte 13", plain[:14], STATUS_RUNT),
        ("another slow protocol (LACP)", build_pdu(PARTNER, QL_PRC, subtype=0x01), 0),
        ("another slow protocol (OAM)", build_pdu(PARTNER, QL_PRC, subtype=0x03), 0),
        ("another Ethertype", build_pdu(PARTNER, QL_PRC, ethertype=0x88F7), 0),
        ("Ethertype 0x8809 cut before the subtype", plain[:14], 0),
    ]
    return cases


async def start(dut, seed, **options):
    h = Harness(dut, seed, **options)
    h.ticks = False
    await h.start()
    h.set_config(rx_enable=True)
    h.set_link(True)
    await h.run(4)
    return h


@cocotb.test()
async def parser_cases_each(dut):
    """Every rule alone, with the decision, the counters and the state after each frame."""
    h = await start(dut, 1)
    expected_kinds = {}
    for enabled in (True, False):
        h.set_config(rx_enable=enabled)
        await h.run(4)
        for name, frame, status in parser_cases():
            accepts, decided = len(h.accepts), len(h.decided)
            h.rx_send(frame, status)
            await h.run(len(words(frame)) + 8)
            parsed = parse(frame, status)
            expected_kinds[name] = parsed.kind
            assert len(h.decided) == decided + 1, f"{name}: no decision recorded"
            assert len(h.accepts) - accepts == int(enabled and parsed.accepted), \
                f"{name}: {len(h.accepts) - accepts} accepts, model {parsed.kind} ({parsed.reason})"
            if enabled and parsed.accepted:
                assert h.accepts[-1] == h.decided[-1][0]
            h.check()
    # the cases reach every verdict the description names
    kinds = expected_kinds
    assert kinds["plain PDU"] == "pdu" and kinds["bad CRC"] == "format"
    assert kinds["another slow protocol (LACP)"] == "other"
    assert kinds["extended TLV of length 19"] == "pdu"
    assert parse(build_pdu(PARTNER, QL_SEC, ext=EXT, ext_length=19)).ext is None
    assert kinds["unknown TLV after the QL TLV"] == "pdu"
    assert kinds["runt holding byte 14"] == "format" and kinds["runt ending at byte 13"] == "other"
    counters = h.model.counters
    assert counters["format_err"] > 10 and counters["rx"] > 8, counters
    h.check()


@cocotb.test()
async def extended_tlv_fields(dut):
    """The extended TLV of an accepted PDU is read, and a PDU without one clears its valid."""
    h = await start(dut, 2)
    for n in range(12):
        ext = random_ext(h.rng) if n % 3 != 2 else None
        frame = build_pdu(PARTNER, random_ql(h.rng), event=bool(n & 1), ext=ext)
        h.rx_send(frame)
        await h.run(40)
        h.check()
        assert int(dut.sts_rx_ext_valid.value) == int(ext is not None)
        if ext is not None:
            assert int(dut.sts_rx_identity.value) == ext.identity
    h.check()


def random_frame(rng):
    """A random frame for the line-rate run, and its MAC status."""
    kind = rng.choices(["pdu", "ext", "broken", "slow", "other", "status", "short"],
                       weights=[30, 20, 20, 6, 10, 8, 6])[0]
    ext = random_ext(rng) if kind == "ext" or rng.random() < 0.2 else None
    options = {}
    if kind == "broken":
        field = rng.choice(["dst", "oui", "itu_subtype", "version", "ql_type", "ql_length",
                            "ext_length", "ext_type"])
        if field == "dst":
            options["dst"] = bytes([0x01, 0x80, 0xC2, 0, 0, rng.choice([0, 1, 3, 0x0E])])
        elif field == "oui":
            options["oui"] = rng.randbytes(3)
        elif field == "itu_subtype":
            options["itu_subtype"] = rng.randrange(2, 1 << 16)
        elif field == "version":
            options["version"] = rng.choice([0, 2, 3, 0xF])
        elif field == "ql_type":
            options["ql_type"] = rng.choice([0, 2, 3, 0x81])
        elif field == "ql_length":
            options["ql_length"] = rng.choice([0, 3, 5, 0x104])
        elif field == "ext_length":
            ext = ext or random_ext(rng)
            options["ext_length"] = rng.choice([0, 4, 19, 21, 0x114])
        else:
            ext = ext or random_ext(rng)
            options["ext_type"] = rng.choice([0, 1, 3, 0x82])
    if kind == "slow":
        options["subtype"] = rng.choice([1, 2, 3, 0x0B, 0x8A])
    frame = build_pdu(PARTNER, random_ql(rng, 0.2), event=rng.random() < 0.3, ext=ext,
                      low_flags=rng.randrange(8), reserved=rng.randrange(1 << 24),
                      ssm_high=rng.randrange(16) if rng.random() < 0.2 else 0,
                      after=rng.randbytes(rng.randrange(0, 12)) if rng.random() < 0.3 else b"",
                      **options)
    if rng.random() < 0.3:
        frame += rng.randbytes(rng.randrange(1, 60))
    status = 0
    if kind == "other":
        frame = rng.randbytes(12) + rng.choice([b"\x88\xf7", b"\x08\x00", b"\x88\x09\x0b",
                                                b"\x86\xdd"]) + rng.randbytes(rng.randrange(46, 90))
    elif kind == "status":
        status = rng.choice([STATUS_CRC, STATUS_CODE, STATUS_LONG, STATUS_CRC | STATUS_CODE])
    elif kind == "short":
        frame = frame[:rng.randrange(1, 50)]
        status = STATUS_RUNT if rng.random() < 0.7 else 0
    return frame, status


@cocotb.test()
async def random_line_rate(dut):
    """400 random frames, most back-to-back, some with gaps inside, against the model."""
    h = await start(dut, 3)
    count = 400
    for n in range(count):
        frame, status = random_frame(h.rng)
        gap = 0.1 if n % 7 == 3 else 0.0
        h.rx_send(frame, status, gap_chance=gap)
        if n % 11 == 0:
            h.rx_gap(h.rng.randrange(1, 4))
    await h.run_until(lambda: h.rx_quiet(), 60 * count, "the last decision")
    await h.run(8)
    h.check()
    assert len(h.decided) == count, f"{len(h.decided)} decisions for {count} frames"
    accepted = sum(want for _, _, _, want in h.decided)
    assert accepted == len(h.accepts) and accepted > 100, (accepted, len(h.accepts))
    assert h.model.counters["format_err"] > 50, h.model.counters
    # a frame every cycle for a while, so some decisions sit one frame apart
    spacing = min(b - a for a, b in zip(h.accepts, h.accepts[1:]))
    assert spacing <= 31, spacing


@cocotb.test()
async def reset_mid_pdu(dut):
    """A reset cuts a PDU at several words, and a PDU in the first cycle after reset is taken."""
    h = await start(dut, 4)
    pdu = build_pdu(PARTNER, QL_SSU_A)
    after = build_pdu(PARTNER, QL_PRC, ext=EXT)
    # words into the PDU at which the reset starts, the last two in its decision cycles
    for cut in (3, 13, 29, 30, 31):
        h.rx_send(pdu)
        await h.run(cut)
        accepts = len(h.accepts)
        h.rx_queue.clear()
        h.reset(2)
        # two reset cycles, then the next PDU in the first cycle after reset
        h.rx_gap(2)
        h.rx_send(after)
        await h.run(2)
        assert int(dut.rst.value) == 1
        await h.run(1)
        assert int(dut.rst.value) == 0 and int(dut.s_rx_first.value) == 1
        await h.run(len(words(after)) + 6)
        h.check()
        assert len(h.accepts) == accepts + 1, f"cut at word {cut}: {len(h.accepts) - accepts}"
        assert int(dut.sts_rx_ql.value) == QL_PRC and int(dut.sts_rx_ext_valid.value) == 1
        assert int(dut.cnt_rx.value) == 1, int(dut.cnt_rx.value)
    h.check()

"""ESMC model checks against the unit description, and its PDUs decoded by tshark."""

import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import esmc  # noqa: E402
from sqmodel.esmc import (QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU, EsmcConfig,  # noqa: E402
                          EsmcPort, EsmcBlock, ExtTlv, build_pdu, parse)
from sqmodel.tshark import esmc_problems, tshark_decode, write_pcap  # noqa: E402

MAC = bytes.fromhex("020000000001")
PARTNER = bytes.fromhex("001122334455")
CLOCK_ID = 0x020000FFFE000001
LISTED = (QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU)


def test_ql_rank_and_minimum():
    assert [esmc.rank(ql) for ql in LISTED] == [0, 1, 2, 3, 4]
    for ql in range(16):
        if ql not in LISTED:
            assert esmc.rank(ql) == 4
    # the reset minimum QL-SEC takes the four listed codes above QL-DNU
    assert [ql for ql in range(16) if esmc.acceptable(ql, True, QL_SEC)] == \
        [QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC]
    assert [ql for ql in range(16) if esmc.acceptable(ql, True, QL_SSU_A)] == [QL_PRC, QL_SSU_A]
    assert not esmc.acceptable(QL_PRC, False, QL_SEC)
    # a minimum of QL-DNU or of an unlisted code never accepts QL-DNU
    for minimum in (QL_DNU, 0x0, 0x1, 0xE):
        assert not esmc.acceptable(QL_DNU, True, minimum)
        assert [ql for ql in range(16) if esmc.acceptable(ql, True, minimum)] == \
            [QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC]


def test_pdu_bytes():
    # written out from the PDU table of the unit description
    info = bytes.fromhex("0180c2000002" "020000000001" "8809" "0a" "0019a7" "0001" "10" "000000"
                         "01" "0004" "0b") + bytes(32)
    assert build_pdu(MAC, QL_SEC) == info
    assert len(info) == 60
    event = build_pdu(MAC, QL_DNU, event=True)
    assert event[20] == 0x18 and event[27] == 0x0F and event[:20] == info[:20]
    ext = build_pdu(MAC, QL_SEC, ext=ExtTlv(0x22, 0x0123456789ABCDEF, 0x03, 7, 2))
    assert ext[28:48] == bytes.fromhex("020014" "22" "0123456789abcdef" "03" "07" "02" "0000000000")
    assert ext[48:] == bytes(12) and len(ext) == 60
    assert esmc.pdu_words(info)[0] == (0x8001, 3) and len(esmc.pdu_words(info)) == 30


def test_extended_tlv_rules():
    assert esmc.transmit_tlv(False, QL_SEC, CLOCK_ID) is None
    assert esmc.transmit_tlv(True, QL_SEC, CLOCK_ID) == ExtTlv(0x22, CLOCK_ID, 0, 1, 0)
    for ql in (QL_PRC, QL_SSU_A, QL_SSU_B, QL_DNU, 0x0):
        assert esmc.transmit_tlv(True, ql, CLOCK_ID) == ExtTlv(0xFF, CLOCK_ID, 0, 1, 0)
    received = ExtTlv(0x20, 0x0011223344556677, 0x02, 4, 3)
    assert esmc.transmit_tlv(True, QL_PRC, CLOCK_ID, received) == \
        ExtTlv(0x20, 0x0011223344556677, 0x02, 5, 3)
    assert esmc.transmit_tlv(True, QL_PRC, CLOCK_ID, ExtTlv(0x20, 1, 0, 254, 0)).eeec == 255
    assert esmc.transmit_tlv(True, QL_PRC, CLOCK_ID, ExtTlv(0x20, 1, 0, 255, 0)).eeec == 255
    # QL-DNU always goes out with the originated TLV and 0xFF
    assert esmc.transmit_tlv(True, QL_DNU, CLOCK_ID, received) == ExtTlv(0xFF, CLOCK_ID, 0, 1, 0)


def parser_cases():
    """(name, frame without FCS, MAC status, verdict, QL, extended TLV) of every parser rule."""
    ext = ExtTlv(0x20, 0x0011223344556677, 0x01, 3, 1)
    good = build_pdu(PARTNER, QL_PRC)
    runt = build_pdu(PARTNER, QL_PRC, pad=False)
    return [
        ("good", good, 0, "pdu", QL_PRC, None),
        ("good with extended TLV", build_pdu(PARTNER, QL_SSU_A, True, ext), 0, "pdu", QL_SSU_A, ext),
        ("event flag and reserved bits ignored",
         build_pdu(PARTNER, QL_SEC, True, low_flags=7, reserved=0xABCDEF, ssm_high=0xA),
         0, "pdu", QL_SEC, None),
        ("unlisted code", build_pdu(PARTNER, 0x0), 0, "pdu", 0x0, None),
        ("wrong destination", build_pdu(PARTNER, QL_PRC, dst=bytes.fromhex("0180c2000003")), 0,
         "format", None, None),
        ("wrong OUI", build_pdu(PARTNER, QL_PRC, oui=bytes.fromhex("0019a8")), 0, "format",
         None, None),
        ("wrong ITU subtype", build_pdu(PARTNER, QL_PRC, itu_subtype=2), 0, "format", None, None),
        ("wrong version", build_pdu(PARTNER, QL_PRC, version=2), 0, "format", None, None),
        ("no QL TLV", build_pdu(PARTNER, QL_PRC, ql_type=0x02), 0, "format", None, None),
        ("wrong QL TLV length", build_pdu(PARTNER, QL_PRC, ql_length=5), 0, "format", None, None),
        ("wrong extended TLV length", build_pdu(PARTNER, QL_PRC, ext=ext, ext_length=21), 0, "pdu",
         QL_PRC, None),
        ("unknown TLV after the QL TLV", build_pdu(PARTNER, QL_SSU_B, ext=ext, ext_type=0x05),
         0, "pdu", QL_SSU_B, None),
        ("runt", runt, esmc.STATUS_RUNT, "format", None, None),
        ("bad CRC", good, esmc.STATUS_CRC, "format", None, None),
        ("too short for the SSM code", good[:27], 0, "format", None, None),
        ("extended TLV cut before byte 47", build_pdu(PARTNER, QL_PRC, ext=ext)[:47], 0, "pdu",
         QL_PRC, None),
        ("another slow protocol", good[:14] + b"\x01" + good[15:], 0, "other", None, None),
        ("another Ethertype", good[:12] + b"\x88\xf7" + good[14:], 0, "other", None, None),
    ]


def test_parser_rules():
    for name, frame, status, kind, ql, ext in parser_cases():
        parsed = parse(frame, status)
        assert parsed.kind == kind, (name, parsed)
        if kind == "pdu":
            assert (parsed.ql, parsed.ext) == (ql, ext), (name, parsed)
    # the host gets every frame except an accepted PDU, and nothing with a bad status
    assert not esmc.host_gets(parse(build_pdu(PARTNER, QL_PRC)), True, 0)
    assert esmc.host_gets(parse(build_pdu(PARTNER, QL_PRC)), False, 0)
    assert esmc.host_gets(parse(build_pdu(PARTNER, QL_PRC, version=2)), True, 0)
    assert not esmc.host_gets(parse(build_pdu(PARTNER, QL_PRC), esmc.STATUS_CRC), True,
                              esmc.STATUS_CRC)


def model_pdus():
    ext = ExtTlv(0x20, 0x0011223344556677, 0x03, 255, 9)
    pdus = [build_pdu(MAC, ql, event) for ql in LISTED for event in (False, True)]
    pdus += [build_pdu(MAC, ql, event, esmc.transmit_tlv(True, ql, CLOCK_ID))
             for ql in LISTED for event in (False, True)]
    pdus += [build_pdu(MAC, QL_PRC, True, esmc.transmit_tlv(True, QL_PRC, CLOCK_ID, ext)),
             build_pdu(bytes.fromhex("0a1b2c3d4e5f"), QL_PRC, False,
                       ExtTlv(0x23, (1 << 64) - 1, 0x01, 0, 255))]
    return pdus


def test_model_pdus_decode_in_tshark():
    pdus = model_pdus()
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "esmc.pcap"
        write_pcap(path, pdus)
        packets = tshark_decode(path, merge_keys=True)
    assert len(packets) == len(pdus)
    for layers, pdu in zip(packets, pdus):
        assert esmc_problems(layers, pdu) == [], (pdu.hex(), esmc_problems(layers, pdu))


def test_tshark_check_catches_bad_pdus():
    bad = [build_pdu(MAC, QL_SEC, version=2), build_pdu(MAC, QL_SEC, ql_length=5),
           build_pdu(MAC, 0x0), build_pdu(MAC, QL_SEC, oui=bytes.fromhex("0019a8"))]
    with tempfile.TemporaryDirectory() as tmp:
        path = Path(tmp) / "bad.pcap"
        write_pcap(path, bad)
        packets = tshark_decode(path, merge_keys=True)
    for layers, pdu in zip(packets, bad):
        assert esmc_problems(layers, pdu), pdu.hex()


def test_block_and_transmit_ql():
    cfg = dict(locked_ql=QL_SSU_A, holdover_ql=QL_SSU_B, free_run_ql=QL_DNU)
    assert esmc.block_ql(esmc.LOCKED, True, True, True, QL_PRC, **cfg) == QL_PRC
    assert esmc.block_ql(esmc.LOCKED, False, False, False, 0, **cfg) == QL_SSU_A
    assert esmc.block_ql(esmc.HOLDOVER, False, True, True, QL_PRC, **cfg) == QL_SSU_B
    for stage in (esmc.HELPER_ACQUIRE, esmc.MAIN_ACQUIRE, esmc.TIME_ACQUIRE):
        assert esmc.block_ql(stage, True, True, True, QL_PRC, **cfg) == QL_SSU_B
        assert esmc.block_ql(stage, False, True, True, QL_PRC, **cfg) == QL_DNU
    assert esmc.block_ql(esmc.FREE_RUN, True, True, True, QL_PRC, **cfg) == QL_DNU
    assert esmc.transmit_ql(True, QL_PRC) == QL_DNU
    assert esmc.transmit_ql(False, QL_PRC) == QL_PRC
    # the recovery port's QL counts only with RX_ENABLE set and the QL valid, and a
    # port with RX_ENABLE set that has no valid QL gives the holdover QL
    ports = [EsmcPort(0, EsmcConfig(rx_enable=True)), EsmcPort(1)]
    block = EsmcBlock(ports, stage=esmc.LOCKED, recovery_valid=True, recovery_port=1,
                      ref_port=1, locked_ql=QL_SSU_A)
    assert block.update() == QL_SSU_A
    block.recovery_port = block.ref_port = 0
    assert block.update() == QL_SEC
    ports[0].set_link(True)
    ports[0].receive(build_pdu(PARTNER, QL_PRC, ext=ExtTlv(0x20, 5, 0, 2, 0)))
    assert block.update() == QL_PRC
    assert (ports[0].tx_ql, ports[1].tx_ql) == (QL_DNU, QL_PRC)
    assert ports[1].forward == ExtTlv(0x20, 5, 0, 2, 0)
    block.stage = esmc.HOLDOVER
    assert block.update() == QL_SEC and ports[1].forward is None


def test_block_ql_of_the_locked_port():
    cfg = dict(locked_ql=QL_SSU_A, holdover_ql=QL_SSU_B, free_run_ql=QL_DNU)
    # a locked port that is not eligible gives the holdover QL, whatever it receives
    assert esmc.block_ql(esmc.LOCKED, True, True, True, QL_PRC, False, **cfg) == QL_SSU_B
    assert esmc.block_ql(esmc.LOCKED, False, False, False, 0, False, **cfg) == QL_SSU_B
    assert esmc.block_ql(esmc.LOCKED, False, True, True, QL_PRC, True, **cfg) == QL_PRC
    # the locked QL needs QUALIFY clear as well as RX_ENABLE clear
    assert esmc.block_ql(esmc.LOCKED, False, False, False, 0, True, qualify=False, **cfg) == QL_SSU_A
    assert esmc.block_ql(esmc.LOCKED, False, False, False, 0, True, qualify=True, **cfg) == QL_SSU_B
    assert esmc.block_ql(esmc.LOCKED, False, True, True, QL_PRC, True, qualify=True, **cfg) == QL_PRC
    assert esmc.block_ql(esmc.FREE_RUN, False, False, False, 0, False, **cfg) == QL_DNU

    ext = ExtTlv(0x20, 9, 0, 2, 0)
    ports = [up_port(rx_enable=True, qualify=True), up_port(rx_enable=True, qualify=True)]
    ports[0].receive(build_pdu(PARTNER, QL_SSU_A))
    ports[1].receive(build_pdu(PARTNER, QL_PRC, ext=ext))
    block = EsmcBlock(ports, stage=esmc.LOCKED, recovery_valid=True, recovery_port=1, ref_port=1,
                      locked_ql=QL_SEC, holdover_ql=QL_SSU_B, free_run_ql=QL_DNU)
    assert block.update() == QL_PRC and ports[0].tx_ql == QL_PRC
    assert ports[0].forward == ext
    # a new recovery port before the sequencer leaves LOCKED: still the locked port's QL and TLV
    block.recovery_port = 0
    assert block.update() == QL_PRC and ports[1].tx_ql == QL_PRC and ports[1].forward == ext
    block.recovery_port = 1
    # the qualified locked port falls to QL-DNU: the fallen QL never becomes the block QL
    ports[1].receive(build_pdu(PARTNER, QL_DNU))
    assert not ports[1].eligible
    assert block.update() == QL_SSU_B and ports[0].tx_ql == QL_SSU_B
    # without qualification the locked port stays eligible and its QL-DNU passes on
    ports[1].set_config(qualify=False)
    assert ports[1].eligible and block.update() == QL_DNU
    # a timeout with qualification: not eligible, holdover QL
    ports[1].set_config(qualify=True)
    ports[1].receive(build_pdu(PARTNER, QL_PRC))
    assert block.update() == QL_PRC
    for _ in range(5):
        ports[1].pps()
    assert not ports[1].rx_valid and not ports[1].eligible
    assert block.update() == QL_SSU_B and ports[0].forward is None
    # a failed QL without qualification: eligible, but RX_ENABLE is set, so the holdover QL
    ports[1].set_config(qualify=False)
    assert block.update() == QL_SSU_B
    # no ESMC received at all: the locked QL
    ports[1].set_config(rx_enable=False)
    assert block.update() == QL_SEC
    ports[1].set_config(rx_enable=True)
    # the recovery port's QL counts for nothing outside LOCKED
    block.stage = esmc.TIME_ACQUIRE
    ports[1].receive(build_pdu(PARTNER, QL_PRC, ext=ext))
    assert block.update() == QL_DNU and ports[0].forward is None


def test_block_ql_of_a_failed_locked_port():
    cfg = dict(locked_ql=QL_SSU_A, holdover_ql=QL_SSU_B, free_run_ql=QL_DNU)
    # (RX_ENABLE, QL valid, eligible): the rows of the block QL table in LOCKED
    table = {(True, True, True): (QL_PRC, True), (False, False, True): (QL_SSU_A, False),
             (True, False, True): (QL_SSU_B, False), (True, True, False): (QL_SSU_B, False),
             (True, False, False): (QL_SSU_B, False), (False, False, False): (QL_SSU_B, False)}
    for (rx_enable, valid, eligible), want in table.items():
        got = esmc.block_state(esmc.LOCKED, True, rx_enable, valid, QL_PRC, eligible, **cfg)
        assert got == want, (rx_enable, valid, eligible, got)
    for stage in range(6):
        if stage != esmc.LOCKED:
            assert not esmc.block_state(stage, True, True, True, QL_PRC, True, **cfg)[1]

    # the locked port with RX_ENABLE set: holdover QL until its first PDU, after a
    # timeout and while its link is down, never the locked QL
    ports = [up_port(rx_enable=True, timeout=2), up_port(tx_enable=True)]
    block = EsmcBlock(ports, stage=esmc.LOCKED, recovery_valid=True, recovery_port=0, ref_port=0,
                      **cfg)
    assert block.update() == QL_SSU_B and ports[1].tx_ql == QL_SSU_B
    ports[0].receive(build_pdu(PARTNER, QL_PRC))
    assert block.update() == QL_PRC and block.block_state() == (QL_PRC, True)
    ports[0].pps()
    ports[0].pps()
    assert not ports[0].rx_valid and block.block_state() == (QL_SSU_B, False)
    ports[0].receive(build_pdu(PARTNER, QL_SSU_A))
    assert block.update() == QL_SSU_A
    ports[0].set_link(False)
    assert block.block_state() == (QL_SSU_B, False)
    # RX_ENABLE cleared: the port receives no ESMC, the locked QL
    ports[0].set_link(True)
    ports[0].receive(build_pdu(PARTNER, QL_PRC))
    ports[0].set_config(rx_enable=False)
    assert block.block_state() == (QL_SSU_A, False)
    # the other port: each change of the locked port's RX_ENABLE is an event PDU
    ports[0].set_config(rx_enable=True)
    ports[0].receive(build_pdu(PARTNER, QL_PRC))
    block.update()
    ports[1].drain()
    sent = []
    for rx_enable in (False, True):
        ports[0].set_config(rx_enable=rx_enable)
        block.update()
        sent += [(p.ql, p.event) for p in ports[1].drain()]
    assert sent == [(QL_SSU_A, True), (QL_SSU_B, True)]


def test_forwarded_tlv_only_beside_the_received_ql():
    ext = ExtTlv(0x20, 0x0011223344556677, 0x01, 3, 1)
    other = ExtTlv(0x21, 0x8899AABBCCDDEEFF, 0x02, 7, 2)
    locked = up_port(rx_enable=True, qualify=True, min_ql=QL_SSU_A, wait_to_restore=1)
    out = up_port(tx_enable=True, ext_enable=True)
    out.drain()
    block = EsmcBlock([locked, out], stage=esmc.LOCKED, recovery_valid=True, recovery_port=0,
                      ref_port=0, holdover_ql=QL_SSU_B)

    def pdus():
        block.update()
        return [(p.ql, p.ext) for p in out.drain()]
    originated = ExtTlv(0xFF, CLOCK_ID, 0, 1, 0)

    # a valid QL waiting to restore: the holdover QL goes out with our own TLV
    locked.receive(build_pdu(PARTNER, QL_PRC, ext=ext))
    assert locked.rx_ext_valid and not locked.eligible
    assert block.forward() is None and pdus() == [(QL_SSU_B, originated)]
    # eligible: the received QL with its TLV, one eEEC further
    locked.pps()
    locked.receive(build_pdu(PARTNER, QL_PRC, ext=ext))
    assert block.forward() == ext and pdus() == [(QL_PRC, ext.forwarded())]
    # each PDU's TLV beside its own QL
    locked.receive(build_pdu(PARTNER, QL_PRC, ext=other))
    block.update()
    out.pps()
    assert [(p.ql, p.ext) for p in out.drain()] == [(QL_PRC, other.forwarded())]
    # a PDU without the extended TLV: the received QL with our own TLV
    locked.receive(build_pdu(PARTNER, QL_SSU_A))
    assert block.block_state() == (QL_SSU_A, True) and block.forward() is None
    assert pdus() == [(QL_SSU_A, originated)]
    # a fall below the minimum with a TLV: the holdover QL, never the TLV beside it
    locked.receive(build_pdu(PARTNER, QL_SSU_A, ext=ext))
    assert block.forward() == ext
    out.pps()
    out.drain()
    locked.receive(build_pdu(PARTNER, QL_SSU_B, ext=other))
    assert locked.rx_ext_valid and not locked.eligible
    assert block.forward() is None and pdus() == [(QL_SSU_B, originated)]
    # RX_ENABLE clear: the locked QL and our own TLV
    locked.set_config(rx_enable=False, qualify=False)
    assert block.block_state() == (QL_SEC, False) and block.forward() is None
    # a ref_port that is no longer the recovery port still gives the block QL and TLV
    locked.set_config(rx_enable=True)
    locked.receive(build_pdu(PARTNER, QL_PRC, ext=ext))
    block.recovery_port = 1
    assert block.block_state() == (QL_PRC, True) and block.forward() == ext
    # out of LOCKED nothing is forwarded
    block.stage = esmc.HOLDOVER
    assert block.forward() is None


def test_transmit_ql_and_tlv_of_one_cycle():
    first = ExtTlv(0x20, 0x0011223344556677, 0x01, 3, 1)
    second = ExtTlv(0x21, 0x8899AABBCCDDEEFF, 0x02, 7, 2)
    port = up_port(tx_enable=True, ext_enable=True)
    port.drain(time=0)
    # block QL and TLV reach the builder one cycle after they reach the port
    port.set_block(QL_PRC, first, time=100)
    assert port.pending(100) is None and port.tx_register(100) == (QL_SEC, None)
    assert port.tx_register(101) == (QL_PRC, first)
    pdus = port.drain(time=101)
    assert [(p.ql, p.event, p.ext) for p in pdus] == [(QL_PRC, True, first.forwarded())]
    # an information PDU taken in the cycle of a change pairs the QL and TLV before it
    port.pps(time=200)
    port.set_block(QL_SSU_A, second, time=203)
    record = port.accept(time=203)
    assert (record.ql, record.event, record.ext) == (QL_PRC, False, first.forwarded())
    port.first_word(time=204)
    pdus = port.drain(time=205)
    assert [(p.ql, p.event, p.ext) for p in pdus] == [(QL_SSU_A, True, second.forwarded())]
    # a new TLV with the same QL changes no QL, so it waits for the next PDU
    port.set_block(QL_SSU_A, first, time=300)
    assert port.pending(301) is None
    port.pps(time=400)
    assert port.drain(time=403)[0].ext == first.forwarded()
    # the recovery input passes the same register
    port.pps(time=500)
    port.set_recovery(True, time=503)
    record = port.accept(time=503)
    assert (record.ql, record.ext) == (QL_SSU_A, first.forwarded())
    port.first_word(time=504)
    pdus = port.drain(time=505)
    assert [(p.ql, p.event, p.ext) for p in pdus] == [(QL_DNU, True, ExtTlv(0xFF, CLOCK_ID, 0, 1, 0))]
    # without times a change reaches the builder at once
    port.set_recovery(False)
    assert port.tx_register() == (QL_SSU_A, first)


def up_port(**cfg):
    port = EsmcPort(0, EsmcConfig(**cfg))
    port.set_link(True)
    return port


def test_receive_timeout_and_link():
    port = up_port(rx_enable=True)
    assert not port.rx_valid
    port.receive(build_pdu(PARTNER, QL_PRC))
    assert (port.rx_ql, port.rx_valid) == (QL_PRC, True)
    # with the reset timeout of 5 the QL fails at the fifth tick after the last PDU
    for tick in range(1, 6):
        port.pps()
        assert port.rx_valid == (tick < 5), tick
    assert port.counters["timeout"] == 1
    assert [e.code for e in port.events] == [esmc.EVT_ESMC_TIMEOUT]
    assert esmc.event_fields(port.events[0].data) == dict(new_ql=QL_PRC, new_valid=0,
                                                          old_ql=QL_PRC, old_valid=1,
                                                          new_eligible=1, old_eligible=1)
    # a timeout of 0 is taken as 1
    port.set_config(timeout=0)
    port.receive(build_pdu(PARTNER, QL_SSU_A))
    port.pps()
    assert not port.rx_valid and port.counters["timeout"] == 2
    # link down fails the QL at once, without an event
    port.receive(build_pdu(PARTNER, QL_SSU_A))
    events = len(port.events)
    port.set_link(False)
    assert not port.rx_valid and len(port.events) == events
    # RX_ENABLE clear: nothing is parsed or counted
    off = up_port()
    assert off.receive(build_pdu(PARTNER, QL_PRC)) is None
    assert off.counters == dict(tx_info=0, tx_event=0, rx=0, format_err=0, timeout=0)


def test_tick_in_the_cycle_of_an_accepted_pdu():
    # with a timeout of 1 every tick without a PDU fails the QL
    port = up_port(rx_enable=True, qualify=True, timeout=1, wait_to_restore=2)
    port.receive(build_pdu(PARTNER, QL_PRC), time=0)
    # the PDU of the tick's cycle restarts the timer, and the tick is not counted
    port.pps(time=100)
    port.receive(build_pdu(PARTNER, QL_SSU_A), time=100)
    assert (port.rx_ql, port.rx_valid) == (QL_SSU_A, True)
    assert port.counters["timeout"] == 0 and port.events == []
    # the tick still counts toward the wait-to-restore, as the QL stays acceptable
    assert port.wtr_count == 1 and not port.eligible
    # a tick one cycle later is counted
    port.pps(time=201)
    assert not port.rx_valid and port.counters["timeout"] == 1
    assert [(e.code, e.time) for e in port.events] == [(esmc.EVT_ESMC_TIMEOUT, 201)]
    # a format error in the cycle of a tick does not restart the timer
    port.receive(build_pdu(PARTNER, QL_PRC), time=300)
    port.pps(time=400)
    port.receive(build_pdu(PARTNER, QL_PRC, version=2), time=400)
    assert not port.rx_valid and port.counters["timeout"] == 2
    # the tick of a cycle comes before its frame decision
    port.receive(build_pdu(PARTNER, QL_PRC), time=500)
    try:
        port.pps(time=500)
    except AssertionError:
        pass
    else:
        raise AssertionError("a tick after the frame decision of its cycle was taken")


def test_counters_of_parser_cases():
    port = up_port(rx_enable=True)
    cases = parser_cases()
    for _, frame, status, _, _, _ in cases:
        port.receive(frame, status)
    assert port.counters["rx"] == sum(1 for c in cases if c[3] == "pdu")
    assert port.counters["format_err"] == sum(1 for c in cases if c[3] == "format")


def test_eligibility_and_events():
    # first PDU after link up and changes between acceptable codes: no event
    port = up_port(rx_enable=True, qualify=True)
    assert not port.eligible
    port.receive(build_pdu(PARTNER, QL_PRC))
    assert port.eligible and port.events == []
    port.receive(build_pdu(PARTNER, QL_SSU_B))
    assert port.eligible and port.events == []
    changes = port.ql_changes
    # a fall to QL-DNU on a qualified port that is not the recovery port
    port.receive(build_pdu(PARTNER, QL_DNU))
    assert not port.eligible
    assert [e.code for e in port.events] == [esmc.EVT_ESMC_QL_FALL]
    assert port.ql_changes == changes + 1
    assert esmc.event_fields(port.events[0].data) == dict(new_ql=QL_DNU, new_valid=1,
                                                          old_ql=QL_SSU_B, old_valid=1,
                                                          new_eligible=0, old_eligible=1)
    # the recovery port falling below the minimum: QL fall and loss of eligibility
    port = up_port(rx_enable=True, qualify=True, min_ql=QL_SSU_A)
    port.receive(build_pdu(PARTNER, QL_PRC))
    port.set_recovery(True)
    port.receive(build_pdu(PARTNER, QL_SSU_B))
    assert [e.code for e in port.events] == [esmc.EVT_ESMC_QL_FALL, esmc.EVT_ESMC_INELIGIBLE]
    assert port.events[0].data == port.events[1].data
    # a timeout on the recovery port
    port = up_port(rx_enable=True, qualify=True)
    port.receive(build_pdu(PARTNER, QL_PRC))
    port.set_recovery(True)
    for _ in range(5):
        port.pps()
    assert [e.code for e in port.events] == [esmc.EVT_ESMC_TIMEOUT, esmc.EVT_ESMC_INELIGIBLE]
    # without qualification: always eligible and no QL fall
    port = up_port(rx_enable=True)
    port.set_recovery(True)
    port.receive(build_pdu(PARTNER, QL_PRC))
    port.receive(build_pdu(PARTNER, QL_DNU))
    assert port.eligible and port.events == []
    # a minimum of QL-DNU or 0x0 never makes a QL-DNU port eligible
    for minimum in (QL_DNU, 0x0):
        port = up_port(rx_enable=True, qualify=True, min_ql=minimum)
        port.receive(build_pdu(PARTNER, QL_DNU))
        for _ in range(3):
            port.pps()
            port.receive(build_pdu(PARTNER, QL_DNU))
            assert not port.eligible


def test_ineligible_judged_the_cycle_before_the_fall():
    def fall(cause, recovery):
        """Cause in cycle 0, recovery input changes as {cycle: value}; the codes raised."""
        port = up_port(rx_enable=True, qualify=True)
        port.receive(build_pdu(PARTNER, QL_SSU_A), time=-20)
        port.set_recovery(recovery.pop("before"), time=-10)
        for cycle in sorted(c for c in recovery if c < 0):
            port.set_recovery(recovery.pop(cycle), time=cycle)
        if cause == "link":
            port.set_link(False, time=0)
        elif cause == "pdu":
            port.receive(build_pdu(PARTNER, QL_DNU), time=0)
        else:
            port.set_config(min_ql=QL_PRC, time=0)
        for cycle in sorted(recovery):
            port.set_recovery(recovery[cycle], time=cycle)
        return [e.code for e in port.events if e.code == esmc.EVT_ESMC_INELIGIBLE]

    ineligible = [esmc.EVT_ESMC_INELIGIBLE]
    # a fall of the received QL is judged one cycle after its cause
    for cause in ("link", "pdu"):
        assert fall(cause, {"before": True}) == ineligible
        assert fall(cause, {"before": True, -1: False}) == []
        assert fall(cause, {"before": True, 0: False}) == []
        assert fall(cause, {"before": True, 1: False}) == []
        assert fall(cause, {"before": True, 2: False}) == ineligible
        assert fall(cause, {"before": False, 1: True}) == ineligible
        assert fall(cause, {"before": False, 2: True}) == []
        assert fall(cause, {"before": True, 0: False, 1: True}) == ineligible
    # a new minimum takes the eligibility in the next cycle, so it is judged at once
    assert fall("minimum", {"before": True}) == ineligible
    assert fall("minimum", {"before": True, 0: False}) == []
    assert fall("minimum", {"before": True, 1: False}) == ineligible
    assert fall("minimum", {"before": False, 0: True}) == ineligible
    # without times the recovery input at the call decides
    port = up_port(rx_enable=True, qualify=True)
    port.receive(build_pdu(PARTNER, QL_PRC))
    port.set_recovery(True)
    port.set_link(False)
    port.set_recovery(False)
    assert [e.code for e in port.events] == ineligible


def test_wait_to_restore():
    port = up_port(rx_enable=True, qualify=True, wait_to_restore=3)
    port.receive(build_pdu(PARTNER, QL_PRC))
    seen = []
    for _ in range(4):
        seen.append(port.eligible)
        port.pps()
        port.receive(build_pdu(PARTNER, QL_PRC))
    assert seen == [False, False, False, True]
    # a fall restarts the wait
    port.receive(build_pdu(PARTNER, QL_DNU))
    port.receive(build_pdu(PARTNER, QL_PRC))
    assert not port.eligible
    # the counter runs without qualification too
    port = up_port(rx_enable=True, wait_to_restore=2)
    port.receive(build_pdu(PARTNER, QL_PRC))
    port.pps()
    port.pps()
    port.set_config(qualify=True)
    assert port.eligible


def test_transmit_schedule():
    port = up_port(tx_enable=True)
    first = port.drain()
    assert [(p.ql, p.event) for p in first] == [(QL_SEC, False)]
    assert first[0].pdu == build_pdu(MAC, QL_SEC)
    assert port.drain() == []
    # one information PDU a tick with the reset interval
    port.pps()
    assert [(p.ql, p.event) for p in port.drain()] == [(QL_SEC, False)]
    # an event PDU on a change, which restarts the information timer
    port.set_config(interval=2)
    port.set_recovery(True)
    assert [(p.ql, p.event) for p in port.drain()] == [(QL_DNU, True)]
    port.pps()
    assert port.drain() == []
    port.pps()
    assert [(p.ql, p.event) for p in port.drain()] == [(QL_DNU, False)]
    assert port.counters["tx_info"] == 3 and port.counters["tx_event"] == 1
    # nothing while the link is down, a waiting request is cancelled, and the first
    # PDU after link up is an information PDU
    port.pps()
    port.pps()
    assert port.pending() is not None
    port.set_link(False)
    assert port.pending() is None
    port.set_recovery(False)
    port.set_link(True)
    assert [(p.ql, p.event) for p in port.drain()] == [(QL_SEC, False)]
    # extended TLV in every PDU once enabled
    port.set_config(ext_enable=True)
    port.pps()
    port.pps()
    assert port.drain()[0].pdu == build_pdu(MAC, QL_SEC, False, ExtTlv(0x22, CLOCK_ID, 0, 1, 0))


def test_snapshot_at_acceptance():
    port = up_port(tx_enable=True, interval=1)
    other_mac = bytes.fromhex("020000000002")
    forward = ExtTlv(0x20, 5, 0, 2, 0)
    first = port.accept(time=10)
    # every field changes between acceptance and the first word
    port.set_block(QL_PRC, forward)
    port.set_config(mac=other_mac, ext_enable=True, clock_identity=CLOCK_ID + 1, time=11)
    assert port.pending() is None and port.counters["tx_info"] == 0
    assert port.first_word(time=14) is first
    assert first.pdu == build_pdu(MAC, QL_SEC) and (first.ql, first.event) == (QL_SEC, False)
    assert (first.accepted, first.time) == (10, 14)
    # the first word records the QL of the snapshot, so the change is an event
    assert port.last_ql == QL_SEC and port.counters["tx_info"] == 1
    event = port.accept(time=40)
    assert event.pdu == build_pdu(other_mac, QL_PRC, True, forward.forwarded())
    # a QL change after acceptance: the PDU keeps the old QL, an event follows with the new
    port.set_recovery(True, time=41)
    port.first_word(time=42)
    assert port.last_ql == QL_PRC and port.event_due()
    follow = port.drain(time=80)
    assert [(p.ql, p.event) for p in follow] == [(QL_DNU, True)]
    assert follow[0].pdu == build_pdu(other_mac, QL_DNU, True,
                                      ExtTlv(0xFF, CLOCK_ID + 1, 0, 1, 0))
    # a tick between acceptance and the first word: the first word restarts the
    # information timer and the PDU counts in the new period
    port.set_recovery(False, time=100)
    record = port.accept(time=101)
    index = port.period_index
    port.pps(time=102)
    port.first_word(time=103)
    assert record.period_index == index + 1 and port.period_count == 1
    assert port.pending() is None and not port.info_due
    # a tick in the cycle of the first word is not counted by the information timer
    port.pps(time=200)
    port.accept(time=203)
    port.pps(time=300)
    port.first_word(time=300)
    assert port.pending() is None
    port.pps(time=400)
    assert [(p.ql, p.event) for p in port.drain(time=403)] == [(QL_PRC, False)]
    # the first PDU after link up is an information PDU even when the QL changes before
    # its first word, and the event follows
    port.set_link(False, time=500)
    port.set_link(True, time=510)
    port.accept(time=510)
    port.set_block(QL_SSU_A)
    info = port.first_word(time=512)
    assert (info.ql, info.event) == (QL_PRC, False)
    assert [(p.ql, p.event) for p in port.drain(time=520)] == [(QL_SSU_A, True)]


def test_pdu_accepted_before_a_link_drop():
    # up in cycle 0 with the request taken, down in cycle 1: the PDU leaves and is counted
    port = EsmcPort(0, EsmcConfig(tx_enable=True))
    port.set_link(True, time=0)
    port.accept(time=0)
    port.set_link(False, time=1)
    assert port.pending() is None
    record = port.first_word(time=2)
    assert (record.ql, record.event) == (QL_SEC, False)
    assert port.counters["tx_info"] == 1 and port.period_count == 1
    # it does not stand for the first PDU of the next link up
    port.set_link(True, time=10)
    assert [p.event for p in port.drain(time=10)] == [False]
    assert port.counters["tx_info"] == 2
    # up again in cycle 2 before the first word: a second PDU follows the first
    port.set_link(False, time=20)
    port.set_link(True, time=30)
    port.accept(time=30)
    port.set_link(False, time=31)
    port.set_link(True, time=32)
    assert port.pending() is None
    port.first_word(time=32)
    assert port.pending() is not None and port.info_due
    assert [(p.ql, p.event) for p in port.drain(time=62)] == [(QL_SEC, False)]
    assert port.counters["tx_info"] == 4
    # an event PDU accepted before a drop counts as an event
    port.set_block(QL_PRC)
    port.accept(time=70)
    port.set_link(False, time=71)
    port.set_block(QL_SSU_A)
    assert port.first_word(time=72).event and port.counters["tx_event"] == 1
    # the same for TX_ENABLE cleared and set again before the first word
    port.set_link(True, time=80)
    port.drain(time=80)
    port.pps(time=90)
    port.accept(time=93)
    port.set_config(tx_enable=False, time=92)
    port.set_config(tx_enable=True, time=93)
    port.first_word(time=94)
    assert port.info_due and port.last_ql is None
    assert [p.event for p in port.drain(time=95)] == [False]


def test_no_request_taken_at_a_tick():
    port = up_port(tx_enable=True, ext_enable=True)
    port.drain(time=0)
    # a commit at the tick of cycle 100: the address and TLV fields in force in
    # cycle 101, the transmit QL in cycle 102
    port.pps(time=100)
    assert port.wants() and port.pending(100) is None
    other_mac = bytes.fromhex("020000000003")
    port.set_config(mac=other_mac, ext_enable=False, time=101)
    assert port.pending(101) is None
    port.set_block(QL_PRC)
    assert port.pending(102) is None
    try:
        port.accept(time=102)
    except AssertionError:
        pass
    else:
        raise AssertionError("a request was taken two cycles after a tick")
    # taken in the third cycle with every field of the commit, one PDU for the tick
    # and the change together
    pdus = port.drain(time=103)
    assert [(p.ql, p.event, p.accepted) for p in pdus] == [(QL_PRC, True, 103)]
    assert pdus[0].pdu == build_pdu(other_mac, QL_PRC, True)
    assert port.pending(104) is None
    # an event due before the tick and held by the builder leaves after the hold
    port.set_block(QL_SSU_A)
    port.pps(time=200)
    assert port.pending(200) is None and port.pending(202) is None
    assert [(p.ql, p.event) for p in port.drain(time=203)] == [(QL_SSU_A, True)]
    # a request taken before the tick is not held back at its first word
    port.set_block(QL_SSU_B)
    port.accept(time=299)
    port.pps(time=300)
    assert port.first_word(time=301).ql == QL_SSU_B


def test_tick_of_a_time_jump():
    # 64 us period: 4,000 cycles, a tick counts 2,000 cycles after the last counted one
    port = EsmcPort(0, EsmcConfig(tx_enable=True, rx_enable=True, timeout=1), pps_period_ns=64000)
    port.set_link(True, time=0)
    port.drain(time=0)
    port.receive(build_pdu(PARTNER, QL_PRC), time=10)
    port.pps(time=4000)
    assert port.rx_valid is False and port.counters["timeout"] == 1
    port.drain(time=4003)
    port.receive(build_pdu(PARTNER, QL_PRC), time=4010)
    port.set_recovery(True, time=4124)
    assert [(p.ql, p.event) for p in port.drain(time=4125)] == [(QL_DNU, True)]
    # the coarse set 247 cycles after the tick: no information PDU, no new period and
    # no timeout, but the builder still holds requests
    index = port.period_index
    port.pps(time=4247)
    assert port.period_index == index and port.rx_valid and port.pending(4300) is None
    port.set_recovery(False, time=4248)
    assert port.pending(4249) is None and port.pending(4250) is not None
    port.drain(time=4250)
    # the next tick on the moved grid counts
    port.pps(time=8247)
    assert port.period_index == index + 1 and not port.rx_valid
    assert [(p.ql, p.event) for p in port.drain(time=8250)] == [(QL_SEC, False)]
    # a tick exactly half a period after the last counted one counts
    port.pps(time=10247)
    assert port.period_index == index + 2
    # without a period every tick counts
    port = up_port(tx_enable=True)
    port.pps(time=100)
    port.pps(time=101)
    assert port.period_index == 2


def test_rate_limit():
    port = up_port(tx_enable=True)
    port.pps()
    codes = [QL_PRC, QL_SSU_A] * 10 + [QL_SSU_B]
    sent = port.drain()
    for ql in codes:
        port.set_block(ql)
        sent += port.drain()
    # nine PDUs, then the changes wait
    assert len(sent) == 9
    assert port.pending() is None and port.wants()
    # the tenth is kept for QL-DNU, which still leaves at once
    port.set_recovery(True)
    tenth = port.drain()
    assert [(p.ql, p.event) for p in tenth] == [(QL_DNU, True)]
    port.set_recovery(False)
    port.set_block(QL_SSU_B)
    assert port.drain() == [] and port.wants()
    # the held request leaves at the tick with the QL current then
    port.set_block(QL_PRC)
    port.pps()
    out = port.drain()
    assert [(p.ql, p.event) for p in out] == [(QL_PRC, True)]
    # a period never holds more than ten
    per_period = {}
    for p in port.sent_pdus:
        per_period[p.period_index] = per_period.get(p.period_index, 0) + 1
    assert max(per_period.values()) == 10
    # QL-DNU as an information PDU does not get the tenth
    port = up_port(tx_enable=True)
    for ql in [QL_PRC, QL_SEC] * 4 + [QL_PRC]:
        port.set_block(ql)
        port.drain()
    assert len(port.sent_pdus) == 9
    port.set_recovery(True)
    port.set_link(False)
    port.set_link(True)
    assert port.wants() and port.pending() is None


def test_partner_round_trip():
    partner = esmc.EsmcPartner(ql=QL_SSU_A, ext=ExtTlv(0x20, 7, 0, 1, 0))
    received = parse(partner.pdu())
    assert received.accepted and received.ql == QL_SSU_A and received.ext.identity == 7
    partner.on_pdu(build_pdu(MAC, QL_DNU, True), 100, 50)
    assert partner.received[0].parsed.ql == QL_DNU and partner.received[0].parsed.event

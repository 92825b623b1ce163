"""Parser on a UDP/IPv6 port: each acceptance rule, the error pulse, a random mix at line rate."""

import cocotb

from ptp_tb import HANDLED, PEER_IP6, PEER_MAC, frame_of, random_ts
from sqmodel import eth, ptp
from test_ptp_rx import check, random_message, start

HOP_BY_HOP = bytes([17, 0, 1, 4, 0, 0, 0, 0])


def with_checksum(frame):
    """The frame with its UDP checksum recomputed over exactly UDP-length bytes."""
    data = bytearray(frame)
    length = int.from_bytes(data[58:60], "big")
    data[60:62] = bytes(2)
    datagram = bytes(data[eth.IP6_UDP:eth.IP6_UDP + length])
    data[60:62] = eth.udp6_checksum(data[22:38], data[38:54], datagram).to_bytes(2, "big")
    return bytes(data)


def parser_cases(rng, domain):
    """(name, frame) for every rule, each as the only fault of an otherwise good frame."""
    def message(msg_type):
        return random_message(rng, msg_type, domain)

    sync = message(ptp.SYNC)
    announce = message(ptp.ANNOUNCE)
    resp = message(ptp.DELAY_RESP)
    good = frame_of(sync, "udp6")
    datagram = len(good) - eth.IP6_UDP
    short_length = bytearray(frame_of(resp, "udp6"))
    short_length[eth.IP6_MESSAGE + 2:eth.IP6_MESSAGE + 4] = (44).to_bytes(2, "big")
    version_1 = message(ptp.FOLLOW_UP)
    version_1.version = 1
    cases = [
        ("good Sync with trailer", good),
        ("Sync without trailer", frame_of(sync, "udp6", trailer=False)),
        ("Delay_Req with trailer", frame_of(message(ptp.DELAY_REQ), "udp6")),
        ("Follow_Up without trailer", frame_of(message(ptp.FOLLOW_UP), "udp6")),
        ("Delay_Resp with a trailer", frame_of(resp, "udp6", trailer=True)),
        ("Announce", frame_of(announce, "udp6")),
        ("bad checksum", frame_of(sync, "udp6", checksum=rng.randrange(1, 1 << 16))),
        ("zero checksum", frame_of(announce, "udp6", checksum=0)),
        ("hop-by-hop extension header", frame_of(sync, "udp6", extension=HOP_BY_HOP)),
        ("next header 6", frame_of(sync, "udp6", next_header=6)),
        ("odd UDP length", frame_of(announce, "udp6", udp_length=8 + 64 + 1,
                                    after_udp=bytes([rng.randrange(1, 256)]))),
        ("odd UDP length, bytes behind it", frame_of(announce, "udp6", udp_length=8 + 64 + 1,
                                                     after_udp=bytes([0xA5] * 5))),
        ("bytes past the UDP length in the payload",
         frame_of(sync, "udp6", after_udp=bytes(rng.randrange(256) for _ in range(7)))),
        ("bytes past the payload", good + bytes(rng.randrange(256) for _ in range(9))),
        ("UDP length below 8 + messageLength", frame_of(resp, "udp6", udp_length=8 + 52)),
        ("payload length below UDP length", frame_of(sync, "udp6", payload_length=datagram - 1)),
        ("frame shorter than the payload length", good[:-2]),
        ("payload length beyond the frame", frame_of(sync, "udp6", payload_length=datagram + 2)),
        ("messageLength below the fixed length", with_checksum(bytes(short_length))),
        ("event message on port 320", frame_of(sync, "udp6", udp_port=320)),
        ("general message on port 319", frame_of(announce, "udp6", udp_port=319)),
        ("port 1319", frame_of(sync, "udp6", udp_port=1319)),
        ("IPv6 version 4", frame_of(sync, "udp6", version=4)),
        ("Ethertype 0x0800", frame_of(sync, "udp6", ethertype=0x0800)),
        ("PTP version 1", frame_of(version_1, "udp6")),
        ("other domain", frame_of(random_message(rng, ptp.SYNC, (domain + 1) % 256), "udp6")),
        ("Pdelay_Req", frame_of(random_message(rng, 0x2, domain), "udp6")),
        ("bad checksum on port 320 for an event message",
         frame_of(sync, "udp6", udp_port=320, checksum=0x1234)),
        ("L2 frame", frame_of(sync, "l2")),
        ("IPv4 frame", frame_of(announce, "udp")),
    ]
    # datagrams that end before messageLength, each with a correct checksum
    for name, head, event in (("UDP header only, 62 bytes", b"", False),
                              ("one PTP byte, 63 bytes", bytes([0x05]), True),
                              ("three PTP bytes, 65 bytes", bytes([0x0B, 0x02, 0x00]), False)):
        cases.append((name, eth.ptp_frame(PEER_MAC, head, event, "udp6", src_ip6=PEER_IP6,
                                          trailer=False)))

    # a bad checksum on top of a length fault still counts once
    both = bytearray(frame_of(resp, "udp6", udp_length=8 + 52))
    both[60] ^= 0x40
    cases.append(("UDP length and checksum", bytes(both)))
    return cases


async def run_cases(dut, driver, rng, cases, domain, transport="udp6", statuses=(0,)):
    meta = []
    for status in statuses:
        for name, frame in cases:
            ts = random_ts(rng)
            meta.append((transport, domain, ts, 3, 1, f"{name}, status {status}"))
            await driver.send(frame, status, ts, 3, 1)
            await driver.gap(rng.randrange(1, 4))
    return meta


@cocotb.test()
async def parser_rules(dut):
    """Every acceptance and counting rule once, with clean and bad MAC status."""
    rng, clock, driver, host, msgs = await start(dut, 21)
    domain = 0x5A
    dut.cfg_transport.value = ptp.TRANSPORTS["udp6"]
    dut.cfg_domain.value = domain
    await driver.gap(3)
    cases = parser_cases(rng, domain)
    outcomes = {name: (ptp.receive(frame, "udp6", domain).handled,
                       ptp.receive(frame, "udp6", domain).counted) for name, frame in cases}
    dut._log.info("model outcomes: " + "; ".join(f"{name} {int(h)}{int(c)}"
                                                 for name, (h, c) in outcomes.items()))
    # the model itself must see both outcomes of each kind, or the cases test nothing
    assert outcomes["good Sync with trailer"] == (True, False)
    assert outcomes["Sync without trailer"] == (True, False)
    assert outcomes["bad checksum"] == (False, True)
    assert outcomes["zero checksum"] == (False, True)
    assert outcomes["hop-by-hop extension header"] == (False, False)
    assert outcomes["odd UDP length"] == (True, False)
    assert outcomes["odd UDP length, bytes behind it"] == (True, False)
    assert outcomes["bytes past the UDP length in the payload"] == (True, False)
    assert outcomes["bytes past the payload"] == (True, False)
    assert outcomes["UDP length below 8 + messageLength"] == (False, True)
    assert outcomes["payload length below UDP length"] == (False, True)
    assert outcomes["frame shorter than the payload length"] == (False, True)
    assert outcomes["messageLength below the fixed length"] == (False, True)
    assert outcomes["event message on port 320"] == (False, False)
    assert outcomes["IPv6 version 4"] == (False, False)
    assert outcomes["UDP header only, 62 bytes"] == (False, True)
    assert outcomes["one PTP byte, 63 bytes"] == (False, True)
    assert outcomes["three PTP bytes, 65 bytes"] == (False, True)
    meta = await run_cases(dut, driver, rng, cases, domain, statuses=(0, 1, 4))
    await driver.gap(8)
    errors = check(driver, host, msgs, meta)
    assert not errors, "\n".join(errors[:30])


@cocotb.test()
async def other_transports_never_count(dut):
    """The same frames on an L2, IPv4 and reserved-code port: no record from IPv6, no count."""
    rng, clock, driver, host, msgs = await start(dut, 22)
    domain = 0x33
    dut.cfg_domain.value = domain
    meta = []
    for code in (0, 1, 3):
        dut.cfg_transport.value = code
        await driver.gap(3)
        meta += await run_cases(dut, driver, rng, parser_cases(rng, domain), domain, transport=code)
    await driver.gap(8)
    errors = check(driver, host, msgs, meta)
    assert not errors, "\n".join(errors[:30])


def random_frame6(rng, domain):
    """One frame for a UDP/IPv6 port, of a random kind; returns (bytes, kind)."""
    kind = rng.choices(
        ["good", "no_trailer", "checksum", "zero_checksum", "extension", "odd", "after_udp",
         "tail", "udp_short", "payload_short", "frame_short", "message_length", "port",
         "version", "domain", "ptp_version", "unhandled", "l2", "ipv4", "non_ptp"],
        weights=[30, 8, 5, 3, 3, 4, 4, 4, 3, 3, 3, 3, 3, 2, 3, 2, 3, 2, 2, 3])[0]
    m = random_message(rng, rng.choice(HANDLED), domain)
    event = m.msg_type in ptp.EVENT_TYPES
    length = ptp.LENGTH[m.msg_type]
    if kind == "domain":
        m.domain = (domain + rng.randrange(1, 256)) % 256
    elif kind == "ptp_version":
        m.version = rng.choice([1, 3])
    elif kind == "unhandled":
        m.msg_type = rng.choice([0x2, 0x3, 0xA, 0xC, 0xD])
    elif kind == "message_length":
        m.length = length - rng.randrange(1, 20)
    elif kind == "good" and rng.random() < 0.3:
        m.length = length + 2 * rng.randrange(1, 4)
        m.extra = bytes(rng.randrange(256) for _ in range(m.length - length))
    options = {}
    if kind == "no_trailer":
        options["trailer"] = not event
    elif kind == "checksum":
        options["checksum"] = rng.randrange(1, 1 << 16)
    elif kind == "zero_checksum":
        options["checksum"] = 0
    elif kind == "extension":
        options["extension"] = HOP_BY_HOP
    elif kind == "odd":
        options["after_udp"] = bytes([rng.randrange(256)])
        options["udp_length"] = 8 + len(m.pack()) + 2 * event + 1
    elif kind == "after_udp":
        options["after_udp"] = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 9)))
    elif kind == "udp_short":
        options["udp_length"] = 8 + len(m.pack()) - rng.randrange(1, 12)
    elif kind == "payload_short":
        options["payload_length"] = 8 + len(m.pack()) + 2 * event - rng.randrange(1, 6)
    elif kind == "port":
        options["udp_port"] = rng.choice([53, 320 if m.msg_type < 8 else 319])
    elif kind == "version":
        options["version"] = rng.choice([4, 7])
    if kind == "non_ptp":
        data = bytes(rng.randrange(256) for _ in range(12)) + b"\x86\xdd"
        data += bytes(rng.randrange(256) for _ in range(rng.randrange(46, 120)))
        return data, kind
    if kind in ("l2", "ipv4"):
        return frame_of(m, "l2" if kind == "l2" else "udp"), kind
    data = frame_of(m, "udp6", src_ip6=rng.choice([PEER_IP6, bytes(rng.randrange(256)
                                                                   for _ in range(16))]),
                    scope=rng.randrange(16), **options)
    if kind == "tail":
        data += bytes(rng.randrange(256) for _ in range(rng.randrange(1, 12)))
    elif kind == "frame_short":
        data = data[:len(data) - rng.randrange(1, 8)]
    return data, kind


@cocotb.test()
async def random_line_rate(dut):
    """Random UDP/IPv6 frames back-to-back with no idle cycle, some with bad status."""
    rng, clock, driver, host, msgs = await start(dut, 23)
    domain = rng.randrange(256)
    dut.cfg_transport.value = ptp.TRANSPORTS["udp6"]
    dut.cfg_domain.value = domain
    await driver.gap(3)
    meta = []
    counts = {}
    for n in range(400):
        data, kind = random_frame6(rng, domain)
        counts[kind] = counts.get(kind, 0) + 1
        status = rng.choice([1, 2, 4, 8]) if rng.random() < 0.08 else 0
        ts = random_ts(rng)
        meta.append(("udp6", domain, ts, n % 16, 1, kind))
        # no idle cycle between frames, except a short gap now and then
        await driver.send(data, status, ts, n % 16, 1)
        if rng.random() < 0.1:
            await driver.gap(rng.randrange(1, 4))
    await driver.gap(8)
    model = [ptp.receive(data, "udp6", domain, status) for data, status, _ in driver.sent]
    handled = sum(d.handled for d in model)
    counted = sum(d.counted for d in model)
    dut._log.info(f"frame kinds {counts}, model: {handled} handled, {counted} counted")
    assert handled > 100 and counted > 40
    errors = check(driver, host, msgs, meta)
    assert not errors, "\n".join(errors[:30])

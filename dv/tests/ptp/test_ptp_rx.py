"""Parser against the reference model: random messages, foreign frames, line rate."""

import random

import cocotb
from cocotb.clock import Clock as ClockGen
from cocotb.triggers import ReadOnly, RisingEdge

from ptp_tb import HANDLED, Clock, HostMonitor, RxDriver, frame_of, random_ts, reset, words
from sqmodel import ptp

MASK64 = (1 << 64) - 1


def random_message(rng, msg_type, domain):
    m = ptp.Message(msg_type, rng.randrange(1 << 16), 0, domain=domain)
    m.source = rng.randrange(1 << 80)
    m.flags = rng.randrange(1 << 16)
    m.correction = rng.randrange(-(1 << 63), 1 << 63)
    m.log_interval = rng.randrange(256)
    m.timestamp = (rng.randrange(1 << 48), rng.randrange(1 << 32))
    m.requesting = rng.randrange(1 << 80)
    m.announce = dict(utc_offset=rng.randrange(1 << 16), priority1=rng.randrange(256),
                      clock_class=rng.randrange(256), accuracy=rng.randrange(256),
                      variance=rng.randrange(1 << 16), priority2=rng.randrange(256),
                      gm_identity=rng.randrange(1 << 64), steps_removed=rng.randrange(1 << 16),
                      time_source=rng.randrange(256))
    return m


def random_frame(rng, transport, domain):
    """One frame of a random kind; returns (bytes, kind)."""
    kind = rng.choices(
        ["ptp", "other_transport", "domain", "version", "unhandled", "non_ptp", "udp_bad",
         "short", "length_field", "vlan"],
        weights=[50, 6, 5, 4, 6, 8, 8, 5, 3, 2])[0]
    msg_type = rng.choice(HANDLED)
    m = random_message(rng, msg_type, domain)
    if rng.random() < 0.3:
        m.extra = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 12)))
    options = {}
    use_transport = transport
    if kind == "other_transport":
        use_transport = "udp" if transport == "l2" else "l2"
    elif kind == "domain":
        m.domain = (domain + rng.randrange(1, 256)) % 256
    elif kind == "version":
        m.version = rng.choice([1, 3, 0xF])
    elif kind == "unhandled":
        m.msg_type = rng.choice([0x2, 0x3, 0xA, 0xC, 0xD])
    elif kind == "udp_bad":
        if transport == "l2":
            options["ethertype"] = rng.choice([0x88F8, 0x0800])
        else:
            bad = rng.choice(["checksum", "port", "fragment", "protocol", "ihl"])
            if bad == "checksum":
                options["checksum_error"] = True
            elif bad == "port":
                options["udp_port"] = rng.choice([53, 123, 320 if msg_type & 8 == 0 else 319])
            elif bad == "fragment":
                options["fragment"] = rng.choice([0x2000, 0x0001, 0x4010])
            elif bad == "protocol":
                options["protocol"] = 6
            else:
                options["ihl"] = 6
    elif kind == "length_field":
        m.length = ptp.LENGTH[msg_type] - rng.randrange(1, 20)
    if kind == "non_ptp":
        data = bytes(rng.randrange(256) for _ in range(12))
        data += rng.choice([b"\x08\x06", b"\x86\xdd", b"\x08\x00", b"\x88\xf8"])
        data += bytes(rng.randrange(256) for _ in range(rng.randrange(46, 80)))
        return data, kind
    if kind == "vlan":
        inner = frame_of(m, "l2")
        return inner[:12] + b"\x81\x00\x00\x05" + inner[12:], kind
    data = frame_of(m, use_transport, **options)
    if kind == "short":
        data = data[:len(data) - len(m.extra) - rng.randrange(1, 12)]
    return data, kind


class MsgMonitor:
    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.records = []

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            if d.msg_valid.value:
                self.records.append({
                    "cycle": self.clock.cycle,
                    "type": int(d.msg_type.value),
                    "seq": int(d.msg_seq.value),
                    "source": int(d.msg_source.value),
                    "correction": int(d.msg_correction.value),
                    "ts_sec": int(d.msg_ts_sec.value),
                    "ts_ns": int(d.msg_ts_ns.value),
                    "requesting": int(d.msg_requesting.value),
                    "announce": int(d.msg_announce.value),
                    "rx_ts": int(d.msg_rx_ts.value),
                    "rx_epoch": int(d.msg_rx_epoch.value),
                    "rx_ts_valid": int(d.msg_rx_ts_valid.value),
                })


def expected_record(m, ts, epoch, ts_valid):
    rec = {
        "type": m.msg_type,
        "seq": m.sequence_id,
        "source": m.source,
        "correction": m.correction & MASK64,
        "ts_sec": m.timestamp[0],
        "ts_ns": m.timestamp[1],
        "rx_ts": ts,
        "rx_epoch": epoch,
        "rx_ts_valid": ts_valid,
    }
    if m.msg_type == ptp.DELAY_RESP:
        rec["requesting"] = m.requesting
    if m.msg_type == ptp.ANNOUNCE:
        rec["announce"] = m.announce_record()
    return rec


async def start(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(ClockGen(dut.clk, 16, unit="ns").start())
    clock = Clock(dut)
    cocotb.start_soon(clock.run())
    driver = RxDriver(dut, clock, rng)
    host = HostMonitor(dut, clock, ip6_error=True)
    msgs = MsgMonitor(dut, clock)
    cocotb.start_soon(host.run())
    cocotb.start_soon(msgs.run())
    dut.cfg_transport.value = 0
    dut.cfg_domain.value = 0
    await reset(dut)
    return rng, clock, driver, host, msgs


def check(driver, host, msgs, sent_meta):
    """Compare decisions, error pulses and records with the model, frame by frame."""
    errors = []
    if len(host.decisions) != len(driver.sent):
        errors.append(f"{len(host.decisions)} host decisions for {len(driver.sent)} frames")
    if host.stray:
        errors.append(f"ip6_error outside a decision at cycles {host.stray[:5]}")
    expected_msgs = []
    for i, ((data, status, last_cycle), meta, decision) in enumerate(
            zip(driver.sent, sent_meta, host.decisions)):
        transport, domain, ts, epoch, ts_valid, kind = meta
        model = ptp.receive(data, transport, domain, status)
        cycle, forward, ip6_error = decision
        if not 1 <= cycle - last_cycle <= 4:
            errors.append(f"frame {i}: decision {cycle - last_cycle} cycles after last")
        if forward != int(not model.handled):
            errors.append(f"frame {i} ({kind}): host_fwd {forward}, model {int(not model.handled)}")
        if ip6_error != int(model.counted):
            errors.append(f"frame {i} ({kind}): ip6_error {ip6_error}, model {int(model.counted)}")
        if model.message is not None:
            record = expected_record(model.message, ts, epoch, ts_valid)
            expected_msgs.append((i, last_cycle, record))
    if len(msgs.records) != len(expected_msgs):
        errors.append(f"{len(msgs.records)} records, model {len(expected_msgs)}")
    for (i, last_cycle, want), got in zip(expected_msgs, msgs.records):
        if got["cycle"] - last_cycle != 2:
            errors.append(f"frame {i}: record {got['cycle'] - last_cycle} cycles after last")
        for key, value in want.items():
            if got[key] != value:
                errors.append(f"frame {i}: {key} {got[key]:#x}, model {value:#x}")
    return errors


@cocotb.test()
async def random_frames(dut):
    """Random PTP and foreign frames over both transports, with gaps and errors."""
    rng, clock, driver, host, msgs = await start(dut, 1)
    meta = []
    counts = {}
    for transport in ("l2", "udp"):
        domain = rng.randrange(256)
        await driver.gap(3)
        dut.cfg_transport.value = ptp.TRANSPORTS[transport]
        dut.cfg_domain.value = domain
        await driver.gap(3)
        for _ in range(160):
            data, kind = random_frame(rng, transport, domain)
            counts[kind] = counts.get(kind, 0) + 1
            status = rng.choice([1, 2, 4, 8, 3]) if rng.random() < 0.1 else 0
            ts = random_ts(rng)
            epoch = rng.randrange(16)
            ts_valid = int(rng.random() < 0.9)
            meta.append((transport, domain, ts, epoch, ts_valid, kind))
            await driver.send(data, status, ts, epoch, ts_valid,
                              gap_chance=0.2 if rng.random() < 0.2 else 0.0)
            if rng.random() < 0.6:
                await driver.gap(rng.randrange(1, 6))
        await driver.gap(8)
    await driver.gap(8)
    dut._log.info(f"frame kinds: {counts}, records {len(msgs.records)}")
    errors = check(driver, host, msgs, meta)
    assert not errors, "\n".join(errors[:20])
    assert len(msgs.records) > 100


@cocotb.test()
async def line_rate(dut):
    """Back-to-back minimum-size frames with no idle cycle between them."""
    rng, clock, driver, host, msgs = await start(dut, 2)
    meta = []
    for transport in ("l2", "udp"):
        domain = rng.randrange(256)
        await driver.gap(3)
        dut.cfg_transport.value = ptp.TRANSPORTS[transport]
        dut.cfg_domain.value = domain
        await driver.gap(3)
        for n in range(60):
            m = random_message(rng, rng.choice(HANDLED), domain)
            data = frame_of(m, transport)
            if n % 5 == 4:
                data = bytes(60)
            data = data + bytes(max(0, 60 - len(data)))
            ts = random_ts(rng)
            meta.append((transport, domain, ts, n % 16, 1, "line"))
            await driver.send(data, 0, ts, n % 16, 1)
        await driver.gap(8)
    errors = check(driver, host, msgs, meta)
    assert not errors, "\n".join(errors[:20])
    assert len(msgs.records) == 96


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset cuts the frame in flight; a frame in the first cycle after it is parsed."""
    rng, clock, driver, host, msgs = await start(dut, 3)
    domain = 77
    dut.cfg_domain.value = domain
    meta = []
    for transport in ("l2", "udp"):
        dut.cfg_transport.value = ptp.TRANSPORTS[transport]
        for cut in (3, 10, 25):
            m = random_message(rng, ptp.ANNOUNCE, domain)
            data = frame_of(m, transport)
            # first part of a frame, then reset with the bus idle
            for i, (word, keep) in enumerate(words(data)[:cut]):
                await RisingEdge(dut.clk)
                dut.s_rx_valid.value = 1
                dut.s_rx_first.value = int(i == 0)
                dut.s_rx_data.value = word
                dut.s_rx_keep.value = keep
            await RisingEdge(dut.clk)
            driver.idle()
            dut.rst.value = 1
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            dut.rst.value = 0
            # the next frame starts in the first cycle out of reset
            before = len(host.decisions)
            m = random_message(rng, rng.choice(HANDLED), domain)
            ts = random_ts(rng)
            driver.sent.clear()
            await driver.send(frame_of(m, transport), 0, ts, 5, 1)
            await driver.gap(6)
            assert len(host.decisions) == before + 1, "decision for the cut frame"
            meta_one = [(transport, domain, ts, 5, 1, "after_reset")]
            host_one = type(host)(dut, clock)
            host_one.decisions = host.decisions[-1:]
            msgs_one = type(msgs)(dut, clock)
            msgs_one.records = msgs.records[-1:]
            errors = check(driver, host_one, msgs_one, meta_one)
            assert not errors, "\n".join(errors)

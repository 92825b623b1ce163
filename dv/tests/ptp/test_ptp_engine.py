"""Frame engine of one port: master and slave exchanges, built frames checked by tshark."""

import ipaddress
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock as ClockGen
from cocotb.triggers import ReadOnly, RisingEdge

from ptp_tb import (NS_PER_SEC, Clock, HostMonitor, RxDriver, TxSink, frame_of, random_ts, reset,
                    ts_unpack)
from sqmodel import eth, ptp
from sqmodel.tshark import flatten, frame_flags, tshark_decode, write_pcap

MASK64 = (1 << 64) - 1
PORT_NUMBER = 1
PS_MASTER, PS_UNCALIBRATED, PS_SLAVE, PS_LISTENING = 6, 8, 9, 4
SYNC_INTERVAL = 700
ANNOUNCE_INTERVAL = 1600
DELAY_REQ_DELAY = 90
LOG_SYNC, LOG_ANNOUNCE = 0xF2, 0xF4
DOMAIN = 24


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class OutputMonitor:
    """Everything the engine reports besides frames, stamped with its cycle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.xr = []
        self.ann = []
        self.seen = []
        self.pairs = []
        self.events = []

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            c = self.clock.cycle
            if d.xr_valid.value:
                self.xr.append({
                    "cycle": c,
                    "port": int(d.xr_port.value),
                    "kind": int(d.xr_kind.value),
                    "master_ts": int(d.xr_master_ts.value),
                    "slave_ts": int(d.xr_slave_ts.value),
                    "epoch": int(d.xr_slave_epoch.value),
                    "correction": int(d.xr_correction.value),
                })
            if d.ann_valid.value:
                self.ann.append(int(d.ann_record.value))
            if d.sync_seen_valid.value:
                self.seen.append(int(d.sync_seen_src.value))
            if d.sync_pair_valid.value:
                self.pairs.append(int(d.sync_pair_src.value))
            if d.evt_followup_lost.value:
                self.events.append(("followup_lost", c, int(d.evt_followup_lost_data.value)))
            if d.evt_seq_gap.value:
                self.events.append(("seq_gap", c, int(d.evt_seq_gap_data.value)))
            if d.evt_dresp_queue_full.value:
                self.events.append(("dresp_queue_full", c, 0))
            if d.evt_delay_resp_lost.value:
                self.events.append(("delay_resp_lost", c, 0))

    def count(self, name):
        return sum(1 for e in self.events if e[0] == name)


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock = Clock(dut)
        self.rx = RxDriver(dut, self.clock, self.rng)
        self.sink = TxSink(dut, self.clock, self.rng)
        self.host = HostMonitor(dut, self.clock)
        self.out = OutputMonitor(dut, self.clock)
        self.clock_identity = self.rng.randrange(1 << 64)
        # a unicast source MAC, since tshark flags a group address
        self.mac = self.rng.randrange(1 << 48) & ~(1 << 40)
        self.ip = self.rng.randrange(1 << 32)
        # never a multicast source address
        self.ip6 = self.rng.randrange(1 << 127)
        self.scope = self.rng.randrange(16)
        self.ds = {
            "priority1": self.rng.randrange(256), "clock_class": self.rng.randrange(256),
            "clock_accuracy": self.rng.randrange(256), "variance": self.rng.randrange(1 << 16),
            "priority2": self.rng.randrange(256), "gm_identity": self.rng.randrange(1 << 64),
            "steps_removed": self.rng.randrange(1 << 16), "utc_offset": self.rng.randrange(1 << 16),
            "time_source": self.rng.randrange(256), "flags": self.rng.randrange(1 << 16),
        }

    @property
    def own_id(self):
        return (self.clock_identity << 16) | PORT_NUMBER

    async def start(self, transport, state, parent=0, sink=True):
        d = self.dut
        cocotb.start_soon(ClockGen(d.clk, 16, unit="ns").start())
        cocotb.start_soon(self.clock.run())
        cocotb.start_soon(self.host.run())
        cocotb.start_soon(self.out.run())
        if sink:
            cocotb.start_soon(self.sink.run())
        d.cnt_clear.value = 0
        self.configure(transport, state, parent)
        await reset(d)

    def configure(self, transport, state, parent=0):
        d = self.dut
        self.transport = transport
        d.cfg_transport.value = ptp.TRANSPORTS[transport]
        d.cfg_domain.value = DOMAIN
        d.cfg_mac_addr.value = self.mac
        d.cfg_ip_addr.value = self.ip
        d.cfg_ip6_addr.value = self.ip6
        d.cfg_ip6_scope.value = self.scope
        d.cfg_clock_identity.value = self.clock_identity
        d.cfg_sync_interval.value = SYNC_INTERVAL
        d.cfg_announce_interval.value = ANNOUNCE_INTERVAL
        d.cfg_log_sync_interval.value = LOG_SYNC
        d.cfg_log_announce_interval.value = LOG_ANNOUNCE
        d.cfg_delay_req_delay.value = DELAY_REQ_DELAY
        d.port_state.value = state
        d.parent_port_id.value = parent
        d.ds_priority1.value = self.ds["priority1"]
        d.ds_clock_class.value = self.ds["clock_class"]
        d.ds_clock_accuracy.value = self.ds["clock_accuracy"]
        d.ds_variance.value = self.ds["variance"]
        d.ds_priority2.value = self.ds["priority2"]
        d.ds_gm_identity.value = self.ds["gm_identity"]
        d.ds_steps_removed.value = self.ds["steps_removed"]
        d.ds_utc_offset.value = self.ds["utc_offset"]
        d.ds_time_source.value = self.ds["time_source"]
        d.ds_flags.value = self.ds["flags"]

    async def send(self, m, ts=None, epoch=0, ts_valid=1, status=0):
        if ts is None:
            ts = random_ts(self.rng)
        await self.rx.send(frame_of(m, self.transport), status, ts, epoch, ts_valid)
        await self.rx.gap(self.rng.randrange(2, 12))
        return ts

    async def wait(self, cycles):
        await self.rx.gap(cycles)

    def message(self, msg_type, **fields):
        m = ptp.Message(msg_type, 0, 0, domain=DOMAIN, log_interval=0)
        for key, value in fields.items():
            setattr(m, key, value)
        return m

    def model_frame(self, m, transport=None):
        """The frame the model builds for a message from this configuration."""
        return eth.ptp_frame(self.mac.to_bytes(6, "big"), m.pack(), m.msg_type in ptp.EVENT_TYPES,
                             transport or self.transport, src_ip=self.ip.to_bytes(4, "big"),
                             src_ip6=self.ip6.to_bytes(16, "big"), scope=self.scope)

    def built(self, msg_type=None):
        """Frames the engine sent, parsed by the model as a receiver of our transport.

        Every frame must also equal, byte for byte, the frame the model builds
        from the message it carries and the configuration.
        """
        out = []
        for cycle, data, tag in self.sink.frames:
            decision = ptp.receive(data, self.transport, DOMAIN)
            assert decision.handled, f"built frame not accepted by the model: {data.hex()}"
            m = decision.message
            assert data == self.model_frame(m), \
                f"built frame {data.hex()}\nmodel frame {self.model_frame(m).hex()}"
            if msg_type is None or m.msg_type == msg_type:
                out.append((cycle, m, tag, data))
        return out

    def counters(self):
        d = self.dut
        return {name: int(getattr(d, "cnt_" + name).value) for name in
                ("rx_ptp", "tx_ptp", "followup_lost", "seq_gap", "dresp_drop", "tx_abort")}


def pcap_path(name):
    folder = Path(os.environ.get("SQ_ROOT", ".")) / "build" / "ptp_engine"
    folder.mkdir(parents=True, exist_ok=True)
    return folder / name


def correction_from_tshark(fields):
    ns = int(fields["ptp.v2.correction.ns"][0])
    subns = round(float(fields["ptp.v2.correction.subns"][0]) * 65536)
    return ns * 65536 + subns


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def announce_dataset(ds):
    """The Announce body of the ds_* inputs, as the model's Message holds it."""
    return dict(utc_offset=signed(ds["utc_offset"], 16), priority1=ds["priority1"],
                clock_class=ds["clock_class"], accuracy=ds["clock_accuracy"],
                variance=ds["variance"], priority2=ds["priority2"],
                gm_identity=ds["gm_identity"], steps_removed=ds["steps_removed"],
                time_source=ds["time_source"])


def ipv6_text(value):
    groups = [f"{(value >> (112 - 16 * i)) & 0xFFFF:x}" for i in range(8)]
    return str(ipaddress.IPv6Address(":".join(groups)))


def tshark_check(env, frames, name):
    """Decode built frames with tshark and compare every field it shows with the model."""
    path = pcap_path(f"{name}_{env.transport}.pcap")
    write_pcap(path, [data for _, _, _, data in frames])
    packets = tshark_decode_checked(path, len(frames))
    errors = []
    for (cycle, m, tag, data), fields in zip(frames, packets):
        def want(key, value):
            got = fields.get(key, [None])[0]
            if got != str(value):
                errors.append(f"{name} seq {m.sequence_id} type {m.msg_type}: {key} {got}, "
                              f"expected {value}")
        event = m.msg_type in ptp.EVENT_TYPES
        want("ptp.v2.messagetype", f"0x{m.msg_type:02x}")
        want("ptp.v2.versionptp", 2)
        want("ptp.v2.domainnumber", DOMAIN)
        want("ptp.v2.messagelength", ptp.LENGTH[m.msg_type])
        want("ptp.v2.sequenceid", m.sequence_id)
        want("ptp.v2.clockidentity", f"0x{env.clock_identity:016x}")
        want("ptp.v2.sourceportid", PORT_NUMBER)
        want("ptp.v2.controlfield", {0: 0, 1: 1, 8: 2, 9: 3}.get(m.msg_type, 5))
        if m.msg_type == ptp.ANNOUNCE:
            want("ptp.v2.flags.twostep", (env.ds["flags"] >> 9) & 1)
        else:
            want("ptp.v2.flags.twostep", int(m.msg_type == ptp.SYNC))
        want("eth.src", ":".join(f"{b:02x}" for b in env.mac.to_bytes(6, "big")))
        if correction_from_tshark(fields) != m.correction:
            errors.append(f"{name} seq {m.sequence_id}: tshark correction "
                          f"{correction_from_tshark(fields)}, model {m.correction}")
        if env.transport == "udp":
            want("eth.dst", "01:00:5e:00:01:81")
            want("ip.dst", "224.0.1.129")
            want("ip.src", ".".join(str(b) for b in env.ip.to_bytes(4, "big")))
            want("ip.ttl", 1)
            want("ip.checksum.status", 1)
            want("udp.dstport", 320 if m.msg_type & 8 else 319)
            want("udp.checksum", "0x0000")
        elif env.transport == "udp6":
            want("eth.dst", "33:33:00:00:01:81")
            want("eth.type", "0x86dd")
            want("ipv6.src", ipv6_text(env.ip6))
            want("ipv6.dst", f"ff0{env.scope:x}::181")
            want("ipv6.hlim", 1)
            want("ipv6.nxt", 17)
            want("ipv6.version", 6)
            want("ipv6.tclass", "0x00000000")
            want("ipv6.flow", "0x000000")
            want("ipv6.plen", 8 + ptp.LENGTH[m.msg_type] + 2 * event)
            want("udp.srcport", 319 if event else 320)
            want("udp.dstport", 319 if event else 320)
            want("udp.length", 8 + ptp.LENGTH[m.msg_type] + 2 * event)
            want("udp.checksum", f"0x{int.from_bytes(data[60:62], 'big'):04x}")
            want("udp.checksum.status", 1)
        else:
            want("eth.dst", "01:1b:19:00:00:00")
            want("eth.type", "0x88f7")
        if m.msg_type == ptp.FOLLOW_UP:
            want("ptp.v2.fu.preciseorigintimestamp.seconds", m.timestamp[0])
            want("ptp.v2.fu.preciseorigintimestamp.nanoseconds", m.timestamp[1])
        if m.msg_type == ptp.DELAY_RESP:
            want("ptp.v2.dr.receivetimestamp.seconds", m.timestamp[0])
            want("ptp.v2.dr.receivetimestamp.nanoseconds", m.timestamp[1])
            want("ptp.v2.dr.requestingsourceportidentity", f"0x{m.requesting_identity:016x}")
            want("ptp.v2.dr.requestingsourceportid", m.requesting_port)
        if m.msg_type == ptp.ANNOUNCE:
            want("ptp.v2.an.priority1", env.ds["priority1"])
            want("ptp.v2.an.grandmasterclockclass", env.ds["clock_class"])
            want("ptp.v2.an.grandmasterclockaccuracy", f"0x{env.ds['clock_accuracy']:02x}")
            want("ptp.v2.an.grandmasterclockvariance", env.ds["variance"])
            want("ptp.v2.an.priority2", env.ds["priority2"])
            want("ptp.v2.an.grandmasterclockidentity", f"0x{env.ds['gm_identity']:016x}")
            want("ptp.v2.an.localstepsremoved", env.ds["steps_removed"])
            want("ptp.v2.an.origincurrentutcoffset", signed(env.ds["utc_offset"], 16))
            want("ptp.v2.timesource", f"0x{env.ds['time_source']:02x}")
            want("ptp.v2.flags", f"0x{env.ds['flags']:04x}")
    return errors


def tshark_decode_checked(path, count):
    """Flattened fields of every packet; a frame tshark flags fails the test."""
    packets = tshark_decode(path)
    assert len(packets) == count, f"tshark decoded {len(packets)} of {count} frames"
    out = []
    for n, layers in enumerate(packets):
        fields = flatten(layers)
        assert "ptp" in fields.get("frame.protocols", [""])[0], "tshark did not see PTP"
        assert not frame_flags(layers), f"tshark flags frame {n}: {frame_flags(layers)}"
        out.append(fields)
    return out


async def run_master(env, delay_reqs=6, cycles=3600, slave_id=None):
    """Master with a model slave sending Delay_Req; returns the Delay_Reqs sent."""
    requests = []
    slave_id = slave_id if slave_id is not None else env.rng.randrange(1 << 80)
    start = env.clock.cycle
    for n in range(delay_reqs):
        await env.wait(env.rng.randrange(150, 450))
        correction = env.rng.choice([0, -env.rng.randrange(1, 1 << 40), env.rng.randrange(1 << 40)])
        m = env.message(ptp.DELAY_REQ, sequence_id=n, source=slave_id, correction=correction)
        ts = await env.send(m, epoch=n % 16)
        requests.append((m, ts))
    await env.wait(max(0, cycles - (env.clock.cycle - start)))
    await env.wait(300)
    return requests


def check_master(env, requests):
    errors = []
    syncs = env.built(ptp.SYNC)
    follow_ups = {m.sequence_id: m for _, m, _, _ in env.built(ptp.FOLLOW_UP)}
    for n, (cycle, m, tag, _) in enumerate(syncs):
        if (m.sequence_id != n or m.flags != 0x0200 or m.source != env.own_id
                or m.log_interval & 0xFF != LOG_SYNC or m.correction != 0 or m.timestamp != (0, 0)):
            errors.append(f"Sync {n}: seq {m.sequence_id} flags {m.flags:#x} log "
                          f"{m.log_interval & 0xFF:#x} correction {m.correction} "
                          f"origin {m.timestamp}")
        if tag is None or tag >= 4:
            errors.append(f"Sync {n}: tag {tag}")
        if n and not SYNC_INTERVAL - 120 <= cycle - syncs[n - 1][0] <= SYNC_INTERVAL + 120:
            errors.append(f"Sync {n}: {cycle - syncs[n - 1][0]} cycles after the previous one")
        cpl = env.sink.completion_for(tag, cycle)
        if cpl is None:
            errors.append(f"Sync {n}: no completion")
            continue
        sec, ns, frac = ts_unpack(cpl[3])
        fu = follow_ups.get(m.sequence_id)
        if cpl[2]:
            if fu is not None:
                errors.append(f"Sync {n}: aborted but Follow_Up sent")
            continue
        if fu is None:
            errors.append(f"Sync {n}: no Follow_Up")
        elif (fu.timestamp, fu.correction) != ((sec, ns), frac):
            errors.append(f"Follow_Up {n}: {fu.timestamp} corr {fu.correction}, "
                          f"expected {sec}.{ns} corr {frac}")
        elif fu.source != env.own_id or fu.log_interval & 0xFF != LOG_SYNC:
            errors.append(f"Follow_Up {n}: header")
    announces = env.built(ptp.ANNOUNCE)
    for n, (_, m, tag, _) in enumerate(announces):
        if (m.announce != announce_dataset(env.ds) or m.flags != env.ds["flags"]
                or m.sequence_id != n or tag is not None or m.log_interval & 0xFF != LOG_ANNOUNCE
                or m.correction != 0 or m.source != env.own_id):
            errors.append(f"Announce {n}: {m.announce} flags {m.flags:#x} seq {m.sequence_id}")
    responses = env.built(ptp.DELAY_RESP)
    if len(responses) != len(requests):
        errors.append(f"{len(responses)} Delay_Resp for {len(requests)} Delay_Req")
    for (req, t4), (_, m, tag, _) in zip(requests, responses):
        sec, ns, frac = ts_unpack(t4)
        want = (req.sequence_id, req.source, (sec, ns), signed64(req.correction - frac))
        got = (m.sequence_id, m.requesting, m.timestamp, m.correction)
        if got != want or tag is not None:
            errors.append(f"Delay_Resp: {got}, expected {want}")
    return errors, syncs, announces, responses


@cocotb.test()
async def master_frames(dut):
    """Sync, Follow_Up, Announce and Delay_Resp over both transports, decoded by tshark."""
    env = Env(dut, 11)
    await env.start("l2", PS_MASTER)
    for transport in ("l2", "udp"):
        env.sink.frames.clear()
        env.configure(transport, PS_MASTER)
        await reset(dut)
        requests = await run_master(env)
        errors, syncs, announces, responses = check_master(env, requests)
        assert len(syncs) >= 5 and len(announces) >= 2 and len(responses) == 6
        errors += tshark_check(env, env.built(), "master")
        assert not env.sink.protocol_errors, env.sink.protocol_errors
        assert not errors, "\n".join(errors[:20])
        counts = env.counters()
        assert counts["tx_ptp"] == len(env.sink.frames), counts
        assert counts["rx_ptp"] == len(requests), counts
        assert all(fwd == 0 for _, fwd, _ in env.host.decisions[-len(requests):])


async def slave_exchange(env, seq, t1, sync_correction, fu_correction, resp_correction,
                         follow_up=True, sync_ts_valid=1):
    """One Sync (and Follow_Up) from the parent; returns what the delay engine must see."""
    parent = env.parent
    t2 = random_ts(env.rng)
    epoch = env.rng.randrange(16)
    sync = env.message(ptp.SYNC, sequence_id=seq, source=parent, flags=0x0200,
                       correction=sync_correction)
    await env.send(sync, ts=t2, epoch=epoch, ts_valid=sync_ts_valid)
    if not follow_up:
        return []
    fu = env.message(ptp.FOLLOW_UP, sequence_id=seq, source=parent, correction=fu_correction,
                     timestamp=(t1[0], t1[1]))
    await env.send(fu)
    expected = []
    if sync_ts_valid:
        expected.append({"kind": 0, "master_ts": (t1[0] << 30) | t1[1], "slave_ts": t2,
                         "epoch": epoch, "correction": (sync_correction + fu_correction) & MASK64})
    return expected


@cocotb.test()
async def slave_side(dut):
    """Sync pairs, Delay_Req and Delay_Resp, wrap, gap and lost Follow_Up."""
    env = Env(dut, 12)
    env.parent = env.rng.randrange(1 << 80)
    await env.start("l2", PS_SLAVE, env.parent)
    for transport in ("l2", "udp"):
        env.sink.frames.clear()
        env.sink.sent_completions.clear()
        env.out.xr.clear()
        env.out.events.clear()
        env.configure(transport, PS_SLAVE, env.parent)
        await reset(dut)
        expected = []
        delay_reqs = 0
        # sequence crosses 65535 -> 0, then one gap, then lost Follow_Ups
        plan = [(65533, True), (65534, True), (65535, True), (0, True), (1, True),
                (3, True), (4, False), (5, True), (6, True)]
        for seq, with_fu in plan:
            t1 = (env.rng.randrange(1 << 48), env.rng.randrange(NS_PER_SEC))
            sync_corr = env.rng.randrange(-(1 << 30), 1 << 30)
            fu_corr = env.rng.randrange(0, 1 << 16)
            expected += await slave_exchange(env, seq, t1, sync_corr, fu_corr, 0, follow_up=with_fu)
            if not with_fu:
                continue
            # the Delay_Req leaves after the programmed delay; answer it
            await env.wait(DELAY_REQ_DELAY + 60)
            dreqs = env.built(ptp.DELAY_REQ)
            assert len(dreqs) == delay_reqs + 1, f"{len(dreqs)} Delay_Req after Sync {seq}"
            cycle, req, tag, _ = dreqs[-1]
            delay_reqs += 1
            assert req.sequence_id == delay_reqs - 1 and req.source == env.own_id and tag >= 4
            assert req.log_interval == 0x7F and req.correction == 0
            await env.wait(40)
            cpl = env.sink.completion_for(tag, cycle)
            assert cpl is not None and not cpl[2]
            t4 = (env.rng.randrange(1 << 48), env.rng.randrange(NS_PER_SEC))
            resp_corr = -env.rng.randrange(1, 1 << 16)
            # one answer names another port and must be ignored first
            wrong = env.message(ptp.DELAY_RESP, sequence_id=req.sequence_id, source=env.parent,
                                requesting=env.own_id ^ 1, timestamp=(t4[0], t4[1]))
            await env.send(wrong)
            resp = env.message(ptp.DELAY_RESP, sequence_id=req.sequence_id, source=env.parent,
                               requesting=env.own_id, correction=resp_corr,
                               timestamp=(t4[0], t4[1]))
            await env.send(resp)
            expected.append({"kind": 1, "master_ts": (t4[0] << 30) | t4[1], "slave_ts": cpl[3],
                             "epoch": cpl[4], "correction": resp_corr & MASK64})
            env.sink.epoch = (env.sink.epoch + 1) % 16
        # a Sync whose Follow_Up never comes times out after one interval
        await slave_exchange(env, 7, (0, 0), 0, 0, 0, follow_up=False)
        await env.wait(SYNC_INTERVAL + 50)
        # a Sync without bound timestamp pairs but sends no record
        await slave_exchange(env, 8, (5, 6), 0, 0, 0, sync_ts_valid=0)
        await env.wait(DELAY_REQ_DELAY + 100)

        got = [{k: x[k] for k in ("kind", "master_ts", "slave_ts", "epoch", "correction")}
               for x in env.out.xr]
        assert all(x["port"] == 0 for x in env.out.xr)
        assert got == expected, f"records\n{got}\nexpected\n{expected}"
        gaps = [e for e in env.out.events if e[0] == "seq_gap"]
        assert [e[2] for e in gaps] == [(2 << 16) | 3], gaps
        lost = [e for e in env.out.events if e[0] == "followup_lost"]
        assert [e[2] for e in lost] == [4, 7], lost
        counts = env.counters()
        assert counts["seq_gap"] == 1 and counts["followup_lost"] == 2, counts
        errors = tshark_check(env, env.built(), "slave")
        assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def foreign_sync_and_states(dut):
    """Syncs of any source feed port selection; records only from the parent as slave."""
    env = Env(dut, 13)
    env.parent = env.rng.randrange(1 << 80)
    other = env.rng.randrange(1 << 80)
    await env.start("udp", PS_LISTENING, env.parent)
    env.configure("udp", PS_LISTENING, env.parent)
    for state, source in ((PS_LISTENING, env.parent), (PS_SLAVE, other),
                          (PS_UNCALIBRATED, env.parent)):
        env.dut.port_state.value = state
        for seq in range(3):
            await env.send(env.message(ptp.SYNC, sequence_id=seq, source=source))
            await env.send(env.message(ptp.FOLLOW_UP, sequence_id=seq, source=source,
                                       timestamp=(1, 2)))
            await env.wait(DELAY_REQ_DELAY + 80)
    ann = env.message(ptp.ANNOUNCE, sequence_id=1, source=other, flags=env.ds["flags"],
                      announce=announce_dataset(env.ds))
    await env.send(ann)
    await env.wait(10)
    assert env.out.seen == [env.parent] * 3 + [other] * 3 + [env.parent] * 3
    assert env.out.pairs == env.out.seen
    assert [x["kind"] for x in env.out.xr] == [0, 0, 0], env.out.xr
    assert len(env.built(ptp.DELAY_REQ)) == 3
    assert env.out.ann == [ann.announce_record()]
    # the unanswered Delay_Reqs are reported as each next one leaves
    assert [e[0] for e in env.out.events] == ["delay_resp_lost"] * 2, env.out.events


@cocotb.test()
async def delay_resp_wait_parent_change(dut):
    """A change of parent ends the wait for a Delay_Resp; with one parent a loss is reported."""
    env = Env(dut, 17)
    master_a = env.rng.randrange(1 << 80)
    master_b = env.rng.randrange(1 << 80)
    env.parent = master_a
    await env.start("l2", PS_UNCALIBRATED, master_a)

    async def pair_and_delay_req(seq):
        """A Sync pair of the parent and the Delay_Req it starts, left unanswered."""
        before = len(env.built(ptp.DELAY_REQ))
        await slave_exchange(env, seq, (1, 2), 0, 0, 0)
        await env.wait(DELAY_REQ_DELAY + 60)
        dreqs = env.built(ptp.DELAY_REQ)
        assert len(dreqs) == before + 1, f"{len(dreqs) - before} Delay_Req after Sync {seq}"
        cycle, req, tag, _ = dreqs[-1]
        await env.wait(40)
        cpl = env.sink.completion_for(tag, cycle)
        assert cpl is not None and not cpl[2]
        return req

    def lost():
        return [e for e in env.out.events if e[0] == "delay_resp_lost"]

    # A's Delay_Req waits for its answer when B becomes the parent
    req_a = await pair_and_delay_req(10)
    env.dut.parent_port_id.value = master_b
    env.parent = master_b
    await env.wait(20)
    # A's answer after the change no longer matches the parent
    await env.send(env.message(ptp.DELAY_RESP, sequence_id=req_a.sequence_id, source=master_a,
                               requesting=env.own_id, timestamp=(3, 4)))
    # B's first pair starts the next Delay_Req, which reports no loss for A's
    await pair_and_delay_req(500)
    assert not lost(), env.out.events

    # with B as parent throughout, its unanswered Delay_Req is reported at the next one
    await pair_and_delay_req(501)
    assert len(lost()) == 1, env.out.events

    # the parent flips to A for a few cycles and back while B's Delay_Req waits
    env.dut.parent_port_id.value = master_a
    await env.wait(6)
    env.dut.parent_port_id.value = master_b
    await env.wait(20)
    await pair_and_delay_req(502)
    await env.wait(50)
    assert len(lost()) == 1, env.out.events
    assert [e[0] for e in env.out.events] == ["delay_resp_lost"], env.out.events
    assert [x["kind"] for x in env.out.xr] == [0] * 4, env.out.xr
    assert env.counters()["seq_gap"] == 0


@cocotb.test()
async def built_frames_parse_back(dut):
    """Frames built as master are parsed as slave, and the reverse, on both transports."""
    env = Env(dut, 14)
    await env.start("l2", PS_MASTER)
    master_identity = env.clock_identity
    slave_identity = env.rng.randrange(1 << 64)
    for transport in ("l2", "udp"):
        # master run, answering a Delay_Req from the future slave identity
        env.clock_identity = master_identity
        env.sink.frames.clear()
        env.configure(transport, PS_MASTER)
        await reset(dut)
        slave_id = (slave_identity << 16) | PORT_NUMBER
        requests = await run_master(env, delay_reqs=1, cycles=1800, slave_id=slave_id)
        errors, syncs, announces, responses = check_master(env, requests)
        assert not errors, "\n".join(errors)
        master_frames_built = env.built()

        # the same engine as slave of that master takes the frames back
        master_id = (master_identity << 16) | PORT_NUMBER
        env.clock_identity = slave_identity
        env.sink.frames.clear()
        env.sink.sent_completions.clear()
        env.out.xr.clear()
        env.out.ann.clear()
        env.configure(transport, PS_SLAVE, master_id)
        await reset(dut)
        sync_cycle, sync_msg, _, sync_data = syncs[0]
        fu_data = [d for _, m, _, d in master_frames_built
                   if m.msg_type == ptp.FOLLOW_UP and m.sequence_id == sync_msg.sequence_id][0]
        fu_msg = ptp.receive(fu_data, transport, DOMAIN).message
        t2 = random_ts(env.rng)
        await env.rx.send(sync_data, 0, t2, 3, 1)
        await env.wait(20)
        await env.rx.send(fu_data, 0, random_ts(env.rng), 0, 1)
        await env.wait(DELAY_REQ_DELAY + 100)
        dreqs = env.built(ptp.DELAY_REQ)
        assert len(dreqs) == 1 and dreqs[0][1].sequence_id == 0
        resp_data = [d for _, m, _, d in master_frames_built if m.msg_type == ptp.DELAY_RESP][0]
        resp_msg = ptp.receive(resp_data, transport, DOMAIN).message
        await env.rx.send(resp_data, 0, random_ts(env.rng), 0, 1)
        ann_data = [d for _, m, _, d in master_frames_built if m.msg_type == ptp.ANNOUNCE][0]
        await env.rx.send(ann_data, 0, random_ts(env.rng), 0, 1)
        await env.wait(20)
        assert [x["kind"] for x in env.out.xr] == [0, 1], env.out.xr
        x0, x1 = env.out.xr
        assert x0["master_ts"] == (fu_msg.timestamp[0] << 30) | fu_msg.timestamp[1]
        assert x0["slave_ts"] == t2 and x0["epoch"] == 3
        assert x0["correction"] == fu_msg.correction & MASK64
        assert x1["master_ts"] == (resp_msg.timestamp[0] << 30) | resp_msg.timestamp[1]
        assert x1["correction"] == resp_msg.correction & MASK64
        ann = ptp.Message(ptp.ANNOUNCE, 0, 0, flags=env.ds["flags"],
                          announce=announce_dataset(env.ds))
        ann.source = master_id
        assert env.out.ann == [ann.announce_record()]
        dreq_data = dreqs[0][3]

        # and the slave's Delay_Req answered by the engine as master
        env.clock_identity = master_identity
        env.sink.frames.clear()
        env.configure(transport, PS_MASTER)
        await reset(dut)
        t4 = random_ts(env.rng)
        await env.rx.send(dreq_data, 0, t4, 0, 1)
        await env.wait(300)
        responses = env.built(ptp.DELAY_RESP)
        assert len(responses) == 1
        m = responses[0][1]
        sec, ns, frac = ts_unpack(t4)
        assert (m.requesting, m.sequence_id, m.timestamp, m.correction) == \
            ((slave_identity << 16) | PORT_NUMBER, 0, (sec, ns), -frac)


@cocotb.test()
async def delay_resp_queue_full(dut):
    """Five and six Delay_Req while the MAC stalls: four answered, two dropped and counted."""
    env = Env(dut, 15)
    env.sink.hold = True
    await env.start("udp", PS_MASTER)
    slave_id = env.rng.randrange(1 << 80)
    requests = []
    for n in range(6):
        m = env.message(ptp.DELAY_REQ, sequence_id=100 + n, source=slave_id)
        requests.append((m, await env.send(m)))
    await env.wait(10)
    assert int(dut.sts_dresp_level.value) == 4
    assert env.out.count("dresp_queue_full") == 2
    assert env.counters()["dresp_drop"] == 2
    env.sink.hold = False
    await env.wait(600)
    responses = env.built(ptp.DELAY_RESP)
    assert [m.sequence_id for _, m, _, _ in responses] == [100, 101, 102, 103]
    for (req, t4), (_, m, _, _) in zip(requests, responses):
        sec, ns, frac = ts_unpack(t4)
        assert (m.timestamp, m.correction, m.requesting) == ((sec, ns), -frac, slave_id)
    assert int(dut.sts_dresp_level.value) == 0


@cocotb.test()
async def sync_abort(dut):
    """An aborted Sync gets no Follow_Up and is counted; the next one is normal."""
    env = Env(dut, 16)
    env.sink.abort_next = 1
    await env.start("l2", PS_MASTER)
    await env.wait(2 * SYNC_INTERVAL + 200)
    requests = []
    errors, syncs, _, _ = check_master(env, requests)
    assert not errors, "\n".join(errors)
    follow_ups = [m.sequence_id for _, m, _, _ in env.built(ptp.FOLLOW_UP)]
    assert [m.sequence_id for _, m, _, _ in syncs] == [0, 1, 2] and follow_ups == [1, 2]
    assert env.counters()["tx_abort"] == 1


@cocotb.test()
async def counter_clear(dut):
    """A clear in the same cycle as an increment leaves the counter at one."""
    env = Env(dut, 17)
    await env.start("l2", PS_LISTENING, sink=False)
    dut.m_tx_ready.value = 1
    for n in range(3):
        await RisingEdge(dut.clk)
        dut.tx_cpl_valid.value = 1
        dut.tx_cpl_abort.value = 1
        dut.tx_cpl_tag.value = 5
        await RisingEdge(dut.clk)
        dut.tx_cpl_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cnt_tx_abort.value) == 3
    await RisingEdge(dut.clk)
    dut.tx_cpl_valid.value = 1
    dut.cnt_clear.value = 1
    await RisingEdge(dut.clk)
    dut.tx_cpl_valid.value = 0
    dut.cnt_clear.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cnt_tx_abort.value) == 1
    await RisingEdge(dut.clk)
    dut.cnt_clear.value = 1
    await RisingEdge(dut.clk)
    dut.cnt_clear.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cnt_tx_abort.value) == 0


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-frame on TX and with a Sync pending on RX; work resumes at once."""
    env = Env(dut, 18)
    env.parent = env.rng.randrange(1 << 80)
    await env.start("udp", PS_MASTER)

    # reset while a frame is on the TX bus, seen as a cut frame by the sink
    for _ in range(2 * SYNC_INTERVAL):
        if int(dut.m_tx_valid.value) and not int(dut.m_tx_first.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("no frame on the TX bus to cut")
    env.sink.frames.clear()
    await reset(dut, cycles=2)
    await env.wait(400)
    syncs = env.built(ptp.SYNC)
    assert syncs and syncs[0][1].sequence_id == 0, syncs
    assert syncs[0][0] - env.sink.frames[0][0] <= 0, "the Sync was not the first frame"
    assert not env.sink.protocol_errors, env.sink.protocol_errors

    # as slave, a Sync pending before reset is forgotten
    env.configure("udp", PS_SLAVE, env.parent)
    await reset(dut)
    await env.send(env.message(ptp.SYNC, sequence_id=9, source=env.parent))
    await reset(dut)
    await env.send(env.message(ptp.FOLLOW_UP, sequence_id=9, source=env.parent, timestamp=(1, 2)))
    await env.wait(DELAY_REQ_DELAY + 50)
    assert not env.out.xr and not env.out.pairs
    # and a full exchange right after reset works
    await reset(dut)
    await env.send(env.message(ptp.SYNC, sequence_id=10, source=env.parent))
    await env.send(env.message(ptp.FOLLOW_UP, sequence_id=10, source=env.parent, timestamp=(1, 2)))
    await env.wait(20)
    assert [(x["kind"], x["master_ts"]) for x in env.out.xr] == [(0, (1 << 30) | 2)]
    assert not env.out.events

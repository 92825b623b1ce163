"""Frame engine of one port: master and slave exchanges, built frames checked by tshark."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock as ClockGen
from cocotb.triggers import ReadOnly, RisingEdge

import ptp_model as pm
from ptp_tb import Clock, HostMonitor, RxDriver, TxSink, random_ts, reset, ts_unpack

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
                    "seq": int(d.xr_seq_id.value),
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
        self.mac = self.rng.randrange(1 << 48)
        self.ip = self.rng.randrange(1 << 32)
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
        d.cfg_transport.value = transport
        d.cfg_domain.value = DOMAIN
        d.cfg_mac_addr.value = self.mac
        d.cfg_ip_addr.value = self.ip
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
        await self.rx.send(pm.frame(m, self.transport), status, ts, epoch, ts_valid)
        await self.rx.gap(self.rng.randrange(2, 12))
        return ts

    async def wait(self, cycles):
        await self.rx.gap(cycles)

    def message(self, msg_type, **fields):
        m = pm.Message(msg_type, domain=DOMAIN)
        for key, value in fields.items():
            setattr(m, key, value)
        return m

    def built(self, msg_type=None):
        """Frames the engine sent, parsed by the model as a receiver of our transport."""
        out = []
        for cycle, data, tag in self.sink.frames:
            m = pm.parse(data, self.transport, DOMAIN)
            assert m is not None, f"built frame not accepted by the model: {data.hex()}"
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


def tshark_check(env, frames, name):
    """Decode built frames with tshark and compare every field it shows with the model."""
    path = pcap_path(f"{name}_{'udp' if env.transport else 'l2'}.pcap")
    pm.write_pcap(path, [data for _, _, _, data in frames])
    packets = tshark_decode_checked(path, len(frames))
    errors = []
    for (cycle, m, tag, data), fields in zip(frames, packets):
        def want(key, value):
            got = fields.get(key, [None])[0]
            if got != str(value):
                errors.append(f"{name} seq {m.seq} type {m.msg_type}: {key} {got}, expected {value}")
        want("ptp.v2.messagetype", f"0x{m.msg_type:02x}")
        want("ptp.v2.versionptp", 2)
        want("ptp.v2.domainnumber", DOMAIN)
        want("ptp.v2.messagelength", pm.MESSAGE_LENGTH[m.msg_type])
        want("ptp.v2.sequenceid", m.seq)
        want("ptp.v2.clockidentity", f"0x{env.clock_identity:016x}")
        want("ptp.v2.sourceportid", PORT_NUMBER)
        want("ptp.v2.controlfield", {0: 0, 1: 1, 8: 2, 9: 3}.get(m.msg_type, 5))
        if m.msg_type == pm.ANNOUNCE:
            want("ptp.v2.flags.twostep", (env.ds["flags"] >> 9) & 1)
        else:
            want("ptp.v2.flags.twostep", int(m.msg_type == pm.SYNC))
        want("eth.src", ":".join(f"{b:02x}" for b in env.mac.to_bytes(6, "big")))
        if correction_from_tshark(fields) != m.correction:
            errors.append(f"{name} seq {m.seq}: tshark correction {correction_from_tshark(fields)}, "
                          f"model {m.correction}")
        if env.transport == pm.UDP:
            want("eth.dst", "01:00:5e:00:01:81")
            want("ip.dst", "224.0.1.129")
            want("ip.src", ".".join(str(b) for b in env.ip.to_bytes(4, "big")))
            want("ip.ttl", 1)
            want("ip.checksum.status", 1)
            want("udp.dstport", 320 if m.msg_type & 8 else 319)
            want("udp.checksum", "0x0000")
        else:
            want("eth.dst", "01:1b:19:00:00:00")
            want("eth.type", "0x88f7")
        if m.msg_type == pm.FOLLOW_UP:
            want("ptp.v2.fu.preciseorigintimestamp.seconds", m.ts_sec)
            want("ptp.v2.fu.preciseorigintimestamp.nanoseconds", m.ts_ns)
        if m.msg_type == pm.DELAY_RESP:
            want("ptp.v2.dr.receivetimestamp.seconds", m.ts_sec)
            want("ptp.v2.dr.receivetimestamp.nanoseconds", m.ts_ns)
            want("ptp.v2.dr.requestingsourceportidentity", f"0x{m.requesting >> 16:016x}")
            want("ptp.v2.dr.requestingsourceportid", m.requesting & 0xFFFF)
        if m.msg_type == pm.ANNOUNCE:
            want("ptp.v2.an.priority1", env.ds["priority1"])
            want("ptp.v2.an.grandmasterclockclass", env.ds["clock_class"])
            want("ptp.v2.an.grandmasterclockaccuracy", f"0x{env.ds['clock_accuracy']:02x}")
            want("ptp.v2.an.grandmasterclockvariance", env.ds["variance"])
            want("ptp.v2.an.priority2", env.ds["priority2"])
            want("ptp.v2.an.grandmasterclockidentity", f"0x{env.ds['gm_identity']:016x}")
            want("ptp.v2.an.localstepsremoved", env.ds["steps_removed"])
            utc = env.ds["utc_offset"]
            want("ptp.v2.an.origincurrentutcoffset", utc - 65536 if utc >= 32768 else utc)
            want("ptp.v2.timesource", f"0x{env.ds['time_source']:02x}")
            want("ptp.v2.flags", f"0x{env.ds['flags']:04x}")
    return errors


def tshark_decode_checked(path, count):
    packets = pm.tshark_decode(path)
    assert len(packets) == count, f"tshark decoded {len(packets)} of {count} frames"
    for fields in packets:
        assert "ptp" in fields.get("frame.protocols", [""])[0], "tshark did not see PTP"
    return packets


async def run_master(env, delay_reqs=6, cycles=3600, slave_id=None):
    """Master with a model slave sending Delay_Req; returns the Delay_Reqs sent."""
    requests = []
    slave_id = slave_id if slave_id is not None else env.rng.randrange(1 << 80)
    start = env.clock.cycle
    for n in range(delay_reqs):
        await env.wait(env.rng.randrange(150, 450))
        correction = env.rng.choice([0, -env.rng.randrange(1, 1 << 40), env.rng.randrange(1 << 40)])
        m = env.message(pm.DELAY_REQ, seq=n, source=slave_id, correction=correction)
        ts = await env.send(m, epoch=n % 16)
        requests.append((m, ts))
    await env.wait(max(0, cycles - (env.clock.cycle - start)))
    await env.wait(300)
    return requests


def check_master(env, requests):
    errors = []
    syncs = env.built(pm.SYNC)
    follow_ups = {m.seq: m for _, m, _, _ in env.built(pm.FOLLOW_UP)}
    for n, (cycle, m, tag, _) in enumerate(syncs):
        if (m.seq != n or m.flags != 0x0200 or m.source != env.own_id or m.log_interval != LOG_SYNC
                or m.correction != 0 or (m.ts_sec, m.ts_ns) != (0, 0)):
            errors.append(f"Sync {n}: seq {m.seq} flags {m.flags:#x} log {m.log_interval:#x} "
                          f"correction {m.correction} origin {m.ts_sec}.{m.ts_ns}")
        if tag is None or tag >= 4:
            errors.append(f"Sync {n}: tag {tag}")
        if n and not SYNC_INTERVAL - 120 <= cycle - syncs[n - 1][0] <= SYNC_INTERVAL + 120:
            errors.append(f"Sync {n}: {cycle - syncs[n - 1][0]} cycles after the previous one")
        cpl = env.sink.completion_for(tag, cycle)
        if cpl is None:
            errors.append(f"Sync {n}: no completion")
            continue
        sec, ns, frac = ts_unpack(cpl[3])
        fu = follow_ups.get(m.seq)
        if cpl[2]:
            if fu is not None:
                errors.append(f"Sync {n}: aborted but Follow_Up sent")
            continue
        if fu is None:
            errors.append(f"Sync {n}: no Follow_Up")
        elif (fu.ts_sec, fu.ts_ns, fu.correction) != (sec, ns, frac):
            errors.append(f"Follow_Up {n}: {fu.ts_sec}.{fu.ts_ns} corr {fu.correction}, "
                          f"expected {sec}.{ns} corr {frac}")
        elif fu.source != env.own_id or fu.log_interval != LOG_SYNC:
            errors.append(f"Follow_Up {n}: header")
    announces = env.built(pm.ANNOUNCE)
    for n, (_, m, tag, _) in enumerate(announces):
        got = {k: getattr(m, k) for k in env.ds}
        if (got != env.ds or m.seq != n or tag is not None or m.log_interval != LOG_ANNOUNCE
                or m.correction != 0 or m.source != env.own_id):
            errors.append(f"Announce {n}: {got} seq {m.seq}")
    responses = env.built(pm.DELAY_RESP)
    if len(responses) != len(requests):
        errors.append(f"{len(responses)} Delay_Resp for {len(requests)} Delay_Req")
    for (req, t4), (_, m, tag, _) in zip(requests, responses):
        sec, ns, frac = ts_unpack(t4)
        want = (req.seq, req.source, sec, ns, signed64(req.correction - frac))
        got = (m.seq, m.requesting, m.ts_sec, m.ts_ns, m.correction)
        if got != want or tag is not None:
            errors.append(f"Delay_Resp: {got}, expected {want}")
    return errors, syncs, announces, responses


@cocotb.test()
async def master_frames(dut):
    """Sync, Follow_Up, Announce and Delay_Resp over both transports, decoded by tshark."""
    env = Env(dut, 11)
    await env.start(pm.L2, PS_MASTER)
    for transport in (pm.L2, pm.UDP):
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
        assert all(fwd == 0 for _, fwd in env.host.decisions[-len(requests):])


async def slave_exchange(env, seq, t1, sync_correction, fu_correction, resp_correction,
                         follow_up=True, sync_ts_valid=1):
    """One Sync (and Follow_Up) from the parent; returns what the delay engine must see."""
    parent = env.parent
    t2 = random_ts(env.rng)
    epoch = env.rng.randrange(16)
    sync = env.message(pm.SYNC, seq=seq, source=parent, flags=0x0200, correction=sync_correction)
    await env.send(sync, ts=t2, epoch=epoch, ts_valid=sync_ts_valid)
    if not follow_up:
        return []
    fu = env.message(pm.FOLLOW_UP, seq=seq, source=parent, correction=fu_correction,
                     ts_sec=t1[0], ts_ns=t1[1])
    await env.send(fu)
    expected = []
    if sync_ts_valid:
        expected.append({"kind": 0, "master_ts": (t1[0] << 30) | t1[1], "slave_ts": t2,
                         "epoch": epoch, "correction": (sync_correction + fu_correction) & MASK64,
                         "seq": seq})
    return expected


@cocotb.test()
async def slave_side(dut):
    """Sync pairs, Delay_Req and Delay_Resp, wrap, gap and lost Follow_Up."""
    env = Env(dut, 12)
    env.parent = env.rng.randrange(1 << 80)
    await env.start(pm.L2, PS_SLAVE, env.parent)
    for transport in (pm.L2, pm.UDP):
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
            t1 = (env.rng.randrange(1 << 48), env.rng.randrange(pm.NS_PER_SEC))
            sync_corr = env.rng.randrange(-(1 << 30), 1 << 30)
            fu_corr = env.rng.randrange(0, 1 << 16)
            expected += await slave_exchange(env, seq, t1, sync_corr, fu_corr, 0, follow_up=with_fu)
            if not with_fu:
                continue
            # the Delay_Req leaves after the programmed delay; answer it
            await env.wait(DELAY_REQ_DELAY + 60)
            dreqs = env.built(pm.DELAY_REQ)
            assert len(dreqs) == delay_reqs + 1, f"{len(dreqs)} Delay_Req after Sync {seq}"
            cycle, req, tag, _ = dreqs[-1]
            delay_reqs += 1
            assert req.seq == delay_reqs - 1 and req.source == env.own_id and tag >= 4
            assert req.log_interval == 0x7F and req.correction == 0
            await env.wait(40)
            cpl = env.sink.completion_for(tag, cycle)
            assert cpl is not None and not cpl[2]
            t4 = (env.rng.randrange(1 << 48), env.rng.randrange(pm.NS_PER_SEC))
            resp_corr = -env.rng.randrange(1, 1 << 16)
            # one answer names another port and must be ignored first
            wrong = env.message(pm.DELAY_RESP, seq=req.seq, source=env.parent,
                                requesting=env.own_id ^ 1, ts_sec=t4[0], ts_ns=t4[1])
            await env.send(wrong)
            resp = env.message(pm.DELAY_RESP, seq=req.seq, source=env.parent,
                               requesting=env.own_id, correction=resp_corr,
                               ts_sec=t4[0], ts_ns=t4[1])
            await env.send(resp)
            expected.append({"kind": 1, "master_ts": (t4[0] << 30) | t4[1], "slave_ts": cpl[3],
                             "epoch": cpl[4], "correction": resp_corr & MASK64, "seq": req.seq})
            env.sink.epoch = (env.sink.epoch + 1) % 16
        # a Sync whose Follow_Up never comes times out after one interval
        await slave_exchange(env, 7, (0, 0), 0, 0, 0, follow_up=False)
        await env.wait(SYNC_INTERVAL + 50)
        # a Sync without bound timestamp pairs but sends no record
        await slave_exchange(env, 8, (5, 6), 0, 0, 0, sync_ts_valid=0)
        await env.wait(DELAY_REQ_DELAY + 100)

        got = [{k: x[k] for k in ("kind", "master_ts", "slave_ts", "epoch", "correction", "seq")}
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
    await env.start(pm.UDP, PS_LISTENING, env.parent)
    env.configure(pm.UDP, PS_LISTENING, env.parent)
    for state, source in ((PS_LISTENING, env.parent), (PS_SLAVE, other),
                          (PS_UNCALIBRATED, env.parent)):
        env.dut.port_state.value = state
        for seq in range(3):
            await env.send(env.message(pm.SYNC, seq=seq, source=source))
            await env.send(env.message(pm.FOLLOW_UP, seq=seq, source=source, ts_sec=1, ts_ns=2))
            await env.wait(DELAY_REQ_DELAY + 80)
    ann = env.message(pm.ANNOUNCE, seq=1, source=other, **{k: v for k, v in env.ds.items()})
    await env.send(ann)
    await env.wait(10)
    assert env.out.seen == [env.parent] * 3 + [other] * 3 + [env.parent] * 3
    assert env.out.pairs == env.out.seen
    assert [x["kind"] for x in env.out.xr] == [0, 0, 0], env.out.xr
    assert len(env.built(pm.DELAY_REQ)) == 3
    assert env.out.ann == [ann.announce_record()]
    # the unanswered Delay_Reqs are reported as each next one leaves
    assert [e[0] for e in env.out.events] == ["delay_resp_lost"] * 2, env.out.events


@cocotb.test()
async def built_frames_parse_back(dut):
    """Frames built as master are parsed as slave, and the reverse, on both transports."""
    env = Env(dut, 14)
    await env.start(pm.L2, PS_MASTER)
    master_identity = env.clock_identity
    slave_identity = env.rng.randrange(1 << 64)
    for transport in (pm.L2, pm.UDP):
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
                   if m.msg_type == pm.FOLLOW_UP and m.seq == sync_msg.seq][0]
        fu_msg = pm.parse(fu_data, transport, DOMAIN)
        t2 = random_ts(env.rng)
        await env.rx.send(sync_data, 0, t2, 3, 1)
        await env.wait(20)
        await env.rx.send(fu_data, 0, random_ts(env.rng), 0, 1)
        await env.wait(DELAY_REQ_DELAY + 100)
        dreqs = env.built(pm.DELAY_REQ)
        assert len(dreqs) == 1 and dreqs[0][1].seq == 0
        resp_data = [d for _, m, _, d in master_frames_built if m.msg_type == pm.DELAY_RESP][0]
        resp_msg = pm.parse(resp_data, transport, DOMAIN)
        await env.rx.send(resp_data, 0, random_ts(env.rng), 0, 1)
        ann_data = [d for _, m, _, d in master_frames_built if m.msg_type == pm.ANNOUNCE][0]
        await env.rx.send(ann_data, 0, random_ts(env.rng), 0, 1)
        await env.wait(20)
        assert [x["kind"] for x in env.out.xr] == [0, 1], env.out.xr
        x0, x1 = env.out.xr
        assert x0["master_ts"] == (fu_msg.ts_sec << 30) | fu_msg.ts_ns
        assert x0["slave_ts"] == t2 and x0["epoch"] == 3 and x0["seq"] == sync_msg.seq
        assert x0["correction"] == fu_msg.correction & MASK64
        assert x1["master_ts"] == (resp_msg.ts_sec << 30) | resp_msg.ts_ns
        assert x1["correction"] == resp_msg.correction & MASK64
        ann = pm.Message(pm.ANNOUNCE, source=master_id, **env.ds)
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
        responses = env.built(pm.DELAY_RESP)
        assert len(responses) == 1
        m = responses[0][1]
        sec, ns, frac = ts_unpack(t4)
        assert (m.requesting, m.seq, m.ts_sec, m.ts_ns, m.correction) == \
            ((slave_identity << 16) | PORT_NUMBER, 0, sec, ns, -frac)


@cocotb.test()
async def delay_resp_queue_full(dut):
    """Five and six Delay_Req while the MAC stalls: four answered, two dropped and counted."""
    env = Env(dut, 15)
    env.sink.hold = True
    await env.start(pm.UDP, PS_MASTER)
    slave_id = env.rng.randrange(1 << 80)
    requests = []
    for n in range(6):
        m = env.message(pm.DELAY_REQ, seq=100 + n, source=slave_id)
        requests.append((m, await env.send(m)))
    await env.wait(10)
    assert int(dut.sts_dresp_level.value) == 4
    assert env.out.count("dresp_queue_full") == 2
    assert env.counters()["dresp_drop"] == 2
    env.sink.hold = False
    await env.wait(600)
    responses = env.built(pm.DELAY_RESP)
    assert [m.seq for _, m, _, _ in responses] == [100, 101, 102, 103]
    for (req, t4), (_, m, _, _) in zip(requests, responses):
        sec, ns, frac = ts_unpack(t4)
        assert (m.ts_sec, m.ts_ns, m.correction, m.requesting) == (sec, ns, -frac, slave_id)
    assert int(dut.sts_dresp_level.value) == 0


@cocotb.test()
async def sync_abort(dut):
    """An aborted Sync gets no Follow_Up and is counted; the next one is normal."""
    env = Env(dut, 16)
    env.sink.abort_next = 1
    await env.start(pm.L2, PS_MASTER)
    await env.wait(2 * SYNC_INTERVAL + 200)
    requests = []
    errors, syncs, _, _ = check_master(env, requests)
    assert not errors, "\n".join(errors)
    follow_ups = [m.seq for _, m, _, _ in env.built(pm.FOLLOW_UP)]
    assert [m.seq for _, m, _, _ in syncs] == [0, 1, 2] and follow_ups == [1, 2]
    assert env.counters()["tx_abort"] == 1


@cocotb.test()
async def counter_clear(dut):
    """A clear in the same cycle as an increment leaves the counter at one."""
    env = Env(dut, 17)
    await env.start(pm.L2, PS_LISTENING, sink=False)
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
    await env.start(pm.UDP, PS_MASTER)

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
    syncs = env.built(pm.SYNC)
    assert syncs and syncs[0][1].seq == 0, syncs
    assert syncs[0][0] - env.sink.frames[0][0] <= 0, "the Sync was not the first frame"
    assert not env.sink.protocol_errors, env.sink.protocol_errors

    # as slave, a Sync pending before reset is forgotten
    env.configure(pm.UDP, PS_SLAVE, env.parent)
    await reset(dut)
    await env.send(env.message(pm.SYNC, seq=9, source=env.parent))
    await reset(dut)
    await env.send(env.message(pm.FOLLOW_UP, seq=9, source=env.parent, ts_sec=1, ts_ns=2))
    await env.wait(DELAY_REQ_DELAY + 50)
    assert not env.out.xr and not env.out.pairs
    # and a full exchange right after reset works
    await reset(dut)
    await env.send(env.message(pm.SYNC, seq=10, source=env.parent))
    await env.send(env.message(pm.FOLLOW_UP, seq=10, source=env.parent, ts_sec=1, ts_ns=2))
    await env.wait(20)
    assert [x["seq"] for x in env.out.xr] == [10]
    assert not env.out.events

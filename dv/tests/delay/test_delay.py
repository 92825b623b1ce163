"""sq_delay_engine against the reference model, record by record."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.delay import ONE_MS, SEC_LOW, DelayEngine, Record, asymmetry_factor  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, SEC_MASK, Timestamp, signed  # noqa: E402

EVENTS = ["order_error", "rt_outlier", "off_outlier", "range_fault", "forward_set"]
CYCLE = 16 * FRAC


def stamp(total, with_frac=True):
    sec, low = divmod(total, SEC_LOW)
    return Timestamp(sec & SEC_MASK, low // FRAC, low % FRAC if with_frac else 0)


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.ports = int(dut.NUM_PORTS.value)
        self.model = DelayEngine(self.ports)
        self.rng = random.Random(seed)
        self.tod = 0
        self.tod_prev = 0
        self.epoch = 0
        self.valid = 0
        self.pending_set = None
        self.pending_step = None
        self.outputs = []
        self.cycle = 0
        self.clear_next = 0
        self.commit_next = 0

    async def start(self, tod=0, valid=0):
        d = self.dut
        self.tod, self.valid = tod, valid
        cocotb.start_soon(Clock(d.clk, 16, unit="ns").start())
        d.xr_valid.value = 0
        d.xr_port.value = 0
        d.xr_kind.value = 0
        d.xr_master_ts.value = 0
        d.xr_slave_ts.value = 0
        d.xr_slave_epoch.value = 0
        d.xr_correction.value = 0
        d.clear_port.value = 0
        d.cfg_commit.value = 0
        d.cnt_clear.value = 0
        self.drive_cfg()
        self.drive_time()
        d.rst.value = 1
        for _ in range(3):
            await FallingEdge(d.clk)
        d.rst.value = 0
        cocotb.start_soon(self.ticker())
        await self.idle()

    def drive_cfg(self):
        d, c = self.dut, self.model.cfg

        def pack(values):
            return sum((v & 0xFFFFFFFF) << (32 * i) for i, v in enumerate(values))
        d.cfg_tx_delay_local.value = pack(c["tx_local"])
        d.cfg_rx_delay_local.value = pack(c["rx_local"])
        d.cfg_tx_delay_peer.value = pack(c["tx_peer"])
        d.cfg_rx_delay_peer.value = pack(c["rx_peer"])
        d.cfg_asymmetry.value = pack(c["asymmetry"])
        d.cfg_rt_limit.value = c["rt_limit"]
        d.cfg_rt_outlier_thr.value = c["rt_thr"]
        d.cfg_off_outlier_thr.value = c["off_thr"]

    def drive_time(self):
        sec, low = divmod(self.tod, SEC_LOW)
        self.dut.tod.value = ((sec % (1 << 48)) << 46) | low
        self.dut.tod_epoch.value = self.epoch
        self.dut.time_valid.value = self.valid

    async def ticker(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1
            if int(d.off_valid.value):
                self.outputs.append(("off", int(d.off_port.value),
                                     signed(int(d.off_value.value), 64),
                                     int(d.off_outlier.value), int(d.off_epoch.value)))
            for name in EVENTS:
                if int(getattr(d, "evt_" + name).value):
                    self.outputs.append(("evt", name, int(getattr(d, f"evt_{name}_data").value)))
            # the time of day in this cycle: a set seen last cycle lands now
            self.tod_prev = self.tod
            if self.pending_set is not None:
                sec, ns = self.pending_set
                self.tod = sec * SEC_LOW + ns * FRAC
                self.epoch = (self.epoch + 1) % 16
                self.valid = 1
                self.pending_set = None
            elif self.pending_step is not None:
                self.tod += self.pending_step + CYCLE
                self.epoch = (self.epoch + 1) % 16
                self.pending_step = None
            else:
                self.tod += CYCLE
            if int(d.set_valid.value):
                sec, ns = int(d.set_sec.value), int(d.set_ns.value)
                # set in the cycle after set_valid; the engine counted from two cycles before it
                self.outputs.append(("set", sec, ns, self.tod_prev + 2 * CYCLE))
                self.pending_set = (sec, ns)
            self.drive_time()
            d.clear_port.value = self.clear_next
            d.cfg_commit.value = self.commit_next
            self.clear_next = 0
            self.commit_next = 0

    async def idle(self, limit=5000):
        quiet = 0
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            quiet = quiet + 1 if not int(self.dut.sts_busy.value) and self.pending_set is None else 0
            if quiet == 4:
                return
        raise AssertionError(f"the engine was still busy after {limit} cycles")

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    def drive_record(self, rec):
        d = self.dut
        d.xr_valid.value = 1
        d.xr_port.value = rec.port
        d.xr_kind.value = rec.kind
        d.xr_master_ts.value = (rec.master.sec << 30) | rec.master.ns
        d.xr_slave_ts.value = (rec.slave.sec << 46) | (rec.slave.ns << 16) | rec.slave.frac
        d.xr_slave_epoch.value = rec.epoch
        d.xr_correction.value = rec.correction & ((1 << 64) - 1)
        # The engine has no sequenceId input. The draw stays so that the
        # records of a seed remain the same.
        self.rng.randrange(1 << 16)

    async def send(self, recs, now=False):
        """Send records back to back, then check the outputs of all of them."""
        start = len(self.outputs)
        if not now:
            await FallingEdge(self.dut.clk)
        for rec in recs:
            self.drive_record(rec)
            await FallingEdge(self.dut.clk)
        self.dut.xr_valid.value = 0
        expected = []
        for rec in recs:
            expected += self.model.process(rec, self.valid)
        await self.idle()
        got = self.outputs[start:]
        self.compare(expected, got)
        self.check_state()
        return got

    async def exchange(self, rec):
        return await self.send([rec])

    def compare(self, expected, got):
        want = []
        for item in expected:
            if item[0] == "set":
                sets = [g for g in got if g[0] == "set"]
                assert sets, f"no set request, expected one ({got})"
                sec, ns = item[1].value(sets[0][3])
                want.append(("set", sec, ns, sets[0][3]))
            else:
                want.append(item)
        assert sorted(map(repr, got)) == sorted(map(repr, want)), f"\n got  {got}\n want {want}"

    def check_state(self):
        d = self.dut
        for n, p in enumerate(self.model.ports):
            valid = (int(d.delay_valid.value) >> n) & 1
            assert valid == int(p.delay is not None), f"port {n} delay_valid {valid}"
            if p.delay is not None:
                got = signed(int(d.delay_ms.value) >> (64 * n), 64)
                assert got == p.delay, f"port {n} delay {got} model {p.delay}"
            rt = signed(int(d.round_trip.value) >> (64 * n), 64)
            assert rt == p.round_trip, f"port {n} round trip {rt} model {p.round_trip}"
            off = signed(int(d.sts_offset.value) >> (64 * n), 64)
            assert off == p.offset, f"port {n} offset {off} model {p.offset}"
        for name, value in self.model.cnt.items():
            got = int(getattr(d, "cnt_" + name).value)
            assert got == value, f"cnt_{name} {got} model {value}"

    async def commit(self, **cfg):
        self.model.cfg.update(cfg)
        self.drive_cfg()
        self.commit_next = 1
        self.model.commit()
        await self.idle()
        for n in range(self.ports):
            got = (int(self.dut.sts_factor.value) >> (32 * n)) & 0xFFFFFFFF
            assert got == self.model.q[n], f"port {n} factor {got:#x} model {self.model.q[n]:#x}"

    async def clear(self, port):
        self.clear_next = 1 << port
        self.model.clear(port)
        await self.cycles(2)

    async def step_time(self, delta):
        await self.idle()
        self.pending_step = delta
        self.model.step()
        await self.cycles(3)

    # master and link
    def sync(self, port, offset, delay, extra=0, epoch=None, frac=None):
        """offset = slave minus master, delay = master to slave, both in 2^-16 ns."""
        t2 = self.tod + (self.rng.randrange(FRAC) if frac is None else frac)
        t1_exact = t2 - delay - offset
        t1 = (t1_exact // FRAC) * FRAC
        return Record(port, 0, stamp(t1, False), stamp(t2), self.epoch if epoch is None else epoch,
                      t1_exact - t1 + extra)

    def delay_pair(self, port, offset, delay, extra=0, ahead=0, epoch=None):
        t3 = self.tod + ahead + self.rng.randrange(FRAC)
        t4_exact = t3 - offset + delay
        t4 = (t4_exact // FRAC) * FRAC
        return Record(port, 1, stamp(t4, False), stamp(t3), self.epoch if epoch is None else epoch,
                      -(t4_exact - t4) + extra)


async def setup(dut, **kw):
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start(**kw)
    return bench


def events(got, name=None):
    return [g for g in got if g[0] == "evt" and (name is None or g[1] == name)]


@cocotb.test()
async def test_factor(dut):
    """The asymmetry factor after reset and after commits, edge values included."""
    b = await setup(dut)
    values = [0, 1, -1, 1 << 20, -(1 << 20), (1 << 31) - 1, -(1 << 30) + 1, -(1 << 30),
              -(1 << 31), 0x12345678, -0x0ABCDEF0]
    for i in range(0, len(values), b.ports):
        chunk = values[i:i + b.ports] + [0] * (b.ports - len(values[i:i + b.ports]))
        await b.commit(asymmetry=[v & 0xFFFFFFFF for v in chunk])
    assert asymmetry_factor(0) == 1 << 31


@cocotb.test()
async def test_first_acquisition(dut):
    """Master near 1.8e9 s, time not valid: coarse set on the grid, then normal offsets."""
    start = 12_345 * FRAC
    b = await setup(dut, tod=start, valid=0)
    master_start = 1_800_000_123 * SEC_LOW + 456_789_012 * FRAC
    offset0 = start - master_start       # slave minus master before the set
    delay = 5_000 * FRAC + 1234
    got = await b.exchange(b.sync(0, offset0, delay, extra=0x3000))
    sets = [g for g in got if g[0] == "set"]
    assert len(sets) == 1 and not events(got), got
    _, sec, ns, t_set = sets[0]
    assert ns % 16 == 0
    # independent check: master time less the delay plus the correction, rounded down
    exact = t_set - offset0 - delay + 0x3000
    assert 0 <= exact - (sec * SEC_LOW + ns * FRAC) < CYCLE, (sec, ns)
    assert b.valid == 1
    # the Sync was stamped before the set, the next pair after it
    offset = sec * SEC_LOW + ns * FRAC - (t_set - offset0)
    got = await b.exchange(b.delay_pair(0, offset, delay))
    assert not got and b.model.cnt["epoch_discard"] == 1
    # normal exchanges from now on
    offsets = []
    for _ in range(6):
        await b.cycles(50)
        got = await b.exchange(b.sync(0, offset, delay))
        offsets += [g[2] for g in got if g[0] == "off"]
        await b.cycles(20)
        await b.exchange(b.delay_pair(0, offset, delay))
    assert len(offsets) == 5 and all(abs(o - offset) < FRAC for o in offsets), (offsets, offset)
    assert -delay - CYCLE < offset - 0x3000 <= -delay, offset


@cocotb.test()
async def test_epoch_straddle(dut):
    """A step between t2 and t3 discards the pair without an event and clears the offset window."""
    b = await setup(dut, tod=5 * SEC_LOW, valid=1)
    delay = 3_000 * FRAC
    for _ in range(4):
        await b.exchange(b.sync(0, 100 * FRAC, delay))
        await b.exchange(b.delay_pair(0, 100 * FRAC, delay))
    sync = b.sync(0, 100 * FRAC, delay)
    await b.exchange(sync)
    await b.step_time(64_000 * FRAC)
    got = await b.exchange(b.delay_pair(0, 100 * FRAC + 64_000 * FRAC, delay))
    assert not got and b.model.cnt["epoch_discard"] == 1
    # after the step the new offsets are used at once because the window was cleared
    for _ in range(3):
        got = await b.exchange(b.sync(0, 100 * FRAC + 64_000 * FRAC, delay))
        assert [g[3] for g in got if g[0] == "off"] == [0], got


@cocotb.test()
async def test_order_checks(dut):
    """A slave well ahead passes; only same-clock order and round-trip range fail."""
    b = await setup(dut, tod=40 * SEC_LOW, valid=1)
    delay = 2_000 * FRAC
    ahead = 90_000 * SEC_LOW // 1000     # slave 90 s ahead of the master
    for _ in range(4):
        got = await b.exchange(b.sync(0, ahead, delay))
        got += await b.exchange(b.delay_pair(0, ahead, delay, ahead=30 * CYCLE))
        assert not events(got), got
    sync = b.sync(0, ahead, delay)
    await b.exchange(sync)
    # t4 not after t1
    bad = b.delay_pair(0, ahead, delay)
    bad.master = Timestamp(sync.master.sec, sync.master.ns)
    got = await b.exchange(bad)
    assert events(got) == [("evt", "order_error", 1)], got
    # t3 before t2
    bad = b.delay_pair(0, ahead, delay)
    bad.slave = Timestamp(sync.slave.sec, sync.slave.ns, 0) if sync.slave.frac else \
        Timestamp(sync.slave.sec, sync.slave.ns - 1, 0)
    got = await b.exchange(bad)
    assert events(got) == [("evt", "order_error", 2)], got
    # t3 equal to t2 is in order
    same = b.delay_pair(0, ahead, delay)
    same.slave = sync.slave
    got = await b.exchange(same)
    assert not events(got, "order_error"), got
    # round trip not positive, then at the limit
    got = await b.exchange(b.delay_pair(0, ahead, delay, extra=10 * delay))
    assert events(got) == [("evt", "order_error", 3)], got
    await b.commit(rt_limit=3_000)
    got = await b.exchange(b.delay_pair(0, ahead, delay))
    assert events(got) == [("evt", "range_fault", 4)], got
    assert b.model.cnt["order_error"] == 3


@cocotb.test()
async def test_stale_delay_after_link_change(dut):
    """After a clear no offset appears until a new round trip, and queued records are dropped."""
    b = await setup(dut, tod=77 * SEC_LOW, valid=1)
    delay = 4_000 * FRAC
    for _ in range(3):
        await b.exchange(b.sync(0, 50 * FRAC, delay))
        await b.exchange(b.delay_pair(0, 50 * FRAC, delay))
    got = await b.exchange(b.sync(0, 50 * FRAC, delay))
    assert [g[0] for g in got] == ["off"]
    # a pair sent in the cycle of the clear belongs to the old link
    pair = b.delay_pair(0, 50 * FRAC, delay)
    b.clear_next = 1
    b.drive_record(pair)
    await FallingEdge(dut.clk)
    dut.xr_valid.value = 0
    b.model.clear(0)
    await b.idle()
    b.check_state()
    assert int(dut.delay_valid.value) == 0
    new_delay = delay + 700 * FRAC       # longer fiber after the re-patch
    got = await b.exchange(b.sync(0, 50 * FRAC, new_delay))
    assert not got, got
    await b.exchange(b.delay_pair(0, 50 * FRAC, new_delay))
    got = await b.exchange(b.sync(0, 50 * FRAC, new_delay))
    offs = [g for g in got if g[0] == "off"]
    assert len(offs) == 1 and abs(offs[0][2] - 50 * FRAC) < FRAC, offs


@cocotb.test()
async def test_master_jump(dut):
    """Forward jump of 1.8e9 s: three agreeing Syncs set the time; backward: faults only."""
    b = await setup(dut, tod=300 * SEC_LOW, valid=1)
    delay = 1_500 * FRAC
    for _ in range(3):
        await b.exchange(b.sync(0, 20 * FRAC, delay))
        await b.exchange(b.delay_pair(0, 20 * FRAC, delay))
    jump = 1_800_000_000 * SEC_LOW
    kinds = []
    for _ in range(3):
        await b.cycles(200)
        got = await b.exchange(b.sync(0, 20 * FRAC - jump, delay))
        kinds.append([g[1] if g[0] == "evt" else g[0] for g in got])
    assert kinds == [["range_fault"], ["range_fault"], ["forward_set", "set"]] or \
        kinds[2] == ["set", "forward_set"], kinds
    assert b.valid == 1
    # backward jump: never a set
    for _ in range(4):
        await b.cycles(200)
        got = await b.exchange(b.sync(0, 20 * FRAC + jump, delay))
        assert [g[1] for g in got] == ["range_fault"], got
    # a Sync that disagrees resets the count
    await b.cycles(200)
    await b.exchange(b.sync(0, 20 * FRAC - jump, delay))
    await b.exchange(b.sync(0, 20 * FRAC - jump - 2 * ONE_MS, delay))
    got = await b.exchange(b.sync(0, 20 * FRAC - jump - 2 * ONE_MS, delay))
    assert [g[1] for g in got] == ["range_fault"], got


@cocotb.test()
async def test_queue_burst(dut):
    """Both kinds on every port back to back are all processed in order."""
    b = await setup(dut, tod=9 * SEC_LOW, valid=1)
    delay = 2_500 * FRAC
    for _ in range(4):
        recs = []
        for port in range(b.ports):
            recs.append(b.sync(port, 10 * FRAC * (port + 1), delay))
            recs.append(b.delay_pair(port, 10 * FRAC * (port + 1), delay, ahead=CYCLE))
        await b.send(recs)
    assert int(dut.cnt_queue_drop.value) == 0
    assert int(dut.delay_valid.value) == (1 << b.ports) - 1


@cocotb.test()
async def test_random(dut):
    """Random timestamps, corrections, fixed delays, asymmetry, outliers, steps and clears."""
    b = await setup(dut, tod=1_234_567 * SEC_LOW, valid=1)
    rng = b.rng
    n = b.ports
    await b.commit(tx_local=[rng.randrange(1 << 26) for _ in range(n)],
                   rx_local=[rng.randrange(1 << 26) for _ in range(n)],
                   tx_peer=[rng.randrange(1 << 26) for _ in range(n)],
                   rx_peer=[rng.randrange(1 << 26) for _ in range(n)],
                   asymmetry=[rng.randrange(-(1 << 24), 1 << 24) & 0xFFFFFFFF for _ in range(n)],
                   rt_limit=rng.randrange(2_000_000, 1 << 32),
                   rt_thr=rng.randrange(1 << 16, 1 << 22), off_thr=rng.randrange(1 << 16, 1 << 22))
    links = []
    for port in range(n):
        fixed = sum(b.model.cfg[k][port] for k in ("tx_local", "rx_local", "tx_peer", "rx_peer"))
        links.append(dict(offset=rng.randrange(-(1 << 40), 1 << 40),
                          delay=fixed // 2 + rng.randrange(1 << 28)))
    for i in range(260):
        port = rng.randrange(n)
        link = links[port]
        noise = rng.randrange(-(1 << 14), 1 << 14)
        if rng.random() < 0.08:
            noise += rng.choice([-1, 1]) * rng.randrange(1 << 22, 1 << 30)
        extra = rng.randrange(-(1 << 40), 1 << 40)
        choice = rng.random()
        if choice < 0.45:
            await b.exchange(b.sync(port, link["offset"] + noise, link["delay"], extra=extra))
        elif choice < 0.9:
            await b.exchange(b.delay_pair(port, link["offset"], link["delay"] + noise, extra=extra,
                                          ahead=rng.randrange(0, 1 << 30)))
        elif choice < 0.94:
            link["offset"] += rng.randrange(-(1 << 36), 1 << 36)
        elif choice < 0.97:
            step = 16 * rng.randrange(1, 1 << 20) * FRAC
            await b.step_time(step)
            for l2 in links:
                l2["offset"] += step
        else:
            await b.clear(port)
        await b.cycles(rng.randrange(1, 30))
    # any record kind with wild values must still match
    for i in range(40):
        port = rng.randrange(n)
        master = Timestamp(rng.randrange(1 << 48), rng.randrange(NS_PER_SEC))
        slave = Timestamp(rng.randrange(1 << 48), rng.randrange(NS_PER_SEC), rng.randrange(FRAC))
        rec = Record(port, rng.randrange(2), master, slave, b.epoch, rng.randrange(1 << 64))
        b.valid = int(rng.random() < 0.7)
        await b.exchange(rec)
    assert b.model.cnt["outlier"] > 0


@cocotb.test()
async def test_lower_median_and_negative_fiber(dut):
    """Four samples held use the lower median; fixed delays above the round trip give a negative fiber."""
    b = await setup(dut, tod=600 * SEC_LOW, valid=1)
    await b.commit(tx_local=[900 * FRAC] * b.ports, rx_local=[700 * FRAC + 3] * b.ports,
                   tx_peer=[800 * FRAC] * b.ports, rx_peer=[650 * FRAC] * b.ports,
                   asymmetry=[0x00123457] * b.ports)
    delay = 1_000 * FRAC + 77            # round trip below the sum of the fixed delays
    await b.exchange(b.sync(0, 0, delay))
    await b.exchange(b.delay_pair(0, 0, delay))
    assert signed(int(dut.delay_ms.value) & ((1 << 64) - 1), 64) == b.model.ports[0].delay
    assert b.model.ports[0].delay < 1_000 * FRAC
    base = b.model.ports[0].delay
    flags = []
    # measured offset = true offset - extra - (stored delay - true delay)
    for value in (0, 10, 20, 1000, 120):
        got = await b.exchange(b.sync(0, 0, delay, extra=-(value * FRAC) + (delay - base)))
        flags += [(g[2], g[3]) for g in got if g[0] == "off"]
    assert flags == [(0, 0), (10 * FRAC, 0), (20 * FRAC, 0), (1000 * FRAC, 1), (120 * FRAC, 1)], flags


@cocotb.test()
async def test_reset_mid_record(dut):
    """Reset while a record is in work; a record in the first cycle after reset is kept."""
    b = await setup(dut, tod=3 * SEC_LOW, valid=1)
    delay = 2_000 * FRAC
    for _ in range(3):
        await b.exchange(b.sync(0, 5 * FRAC, delay))
        await b.exchange(b.delay_pair(0, 5 * FRAC, delay))
    b.drive_record(b.delay_pair(0, 5 * FRAC, delay))
    await FallingEdge(dut.clk)
    dut.xr_valid.value = 0
    await b.cycles(6)
    dut.rst.value = 1
    await b.cycles(2)
    cfg = dict(b.model.cfg)
    b.model = DelayEngine(b.ports)
    b.model.cfg = cfg
    b.model.commit()
    dut.rst.value = 0
    await b.send([b.sync(0, 5 * FRAC, delay)], now=True)
    assert int(dut.delay_valid.value) == 0
    for _ in range(2):
        await b.exchange(b.delay_pair(0, 5 * FRAC, delay))
        got = await b.exchange(b.sync(0, 5 * FRAC, delay))
        assert [g[0] for g in got] == ["off"], got

"""Port selection: state decisions, qualification, aging, receipt timeouts and failover."""

import itertools
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.bmca import Dataset, best, own_dataset, state_decision  # noqa: E402

INITIALIZING, FAULTY, DISABLED, LISTENING, PRE_MASTER, MASTER, PASSIVE, UNCALIBRATED, SLAVE = range(1, 10)
STATE_NAMES = {1: "INITIALIZING", 2: "FAULTY", 3: "DISABLED", 4: "LISTENING", 5: "PRE_MASTER",
               6: "MASTER", 7: "PASSIVE", 8: "UNCALIBRATED", 9: "SLAVE"}
LOSS_ANNOUNCE, LOSS_SYNC, LOSS_LINK, LOSS_DISABLED = 1, 2, 3, 4

ANNOUNCE_INTERVAL = 256
ANNOUNCE_TIMEOUT = 3
SYNC_INTERVAL = 128
OWN_ID = 0x0200_00FF_FE00_0001
ANN_FIELDS = (("priority1", 8), ("clock_class", 8), ("clock_accuracy", 8), ("variance", 16),
              ("priority2", 8), ("gm_identity", 64), ("steps_removed", 16), ("sender", 80),
              ("utc_offset", 16), ("time_source", 8), ("flags", 16))
ANN_W = sum(w for _, w in ANN_FIELDS)


class Master:
    """A foreign master as seen on one port."""

    def __init__(self, ds, utc_offset=37, time_source=0x20, flags=0x0008):
        self.ds = ds
        self.utc_offset = utc_offset
        self.time_source = time_source
        self.flags = flags
        self.announcing = True
        self.syncing = True
        self.pairing = True
        self.skip_syncs = 0

    def record(self):
        value = 0
        fields = dict(self.ds.__dict__, utc_offset=self.utc_offset, time_source=self.time_source,
                      flags=self.flags)
        for name, width in ANN_FIELDS:
            value = (value << width) | (fields[name] & ((1 << width) - 1))
        return value


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, ports):
        self.dut = dut
        self.ports = ports
        self.cycle = 0
        self.masters = [[] for _ in range(ports)]
        self.events = []
        self.ann_queue = [[] for _ in range(ports)]
        self.sync_queue = [[] for _ in range(ports)]
        self.link = [1] * ports
        self.locked = 0
        self.last_announce = [0] * ports
        self.last_sync = [0] * ports
        self.seen_sent = [0] * ports
        self.pairs_sent = [0] * ports

    async def start(self, **cfg):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
        mask = (1 << self.ports) - 1
        dut.cfg_port_enable.value = cfg.get("enable", mask)
        dut.cfg_slave_only.value = cfg.get("slave_only", 0)
        dut.cfg_master_only.value = cfg.get("master_only", 0)
        dut.cfg_transparent.value = cfg.get("transparent", 0)
        self.set_own(cfg.get("own", own_dataset(OWN_ID, 128, 248, 0xFE, 0xFFFF, 128)))
        dut.cfg_utc_offset.value = 37
        dut.cfg_time_source.value = 0xA0
        dut.cfg_announce_interval.value = ANNOUNCE_INTERVAL
        dut.cfg_announce_timeout.value = ANNOUNCE_TIMEOUT
        dut.cfg_sync_interval.value = SYNC_INTERVAL
        dut.link_up.value = mask
        dut.eligible.value = cfg.get("eligible", mask)
        dut.ann_valid.value = 0
        dut.ann_record.value = 0
        dut.sync_seen_valid.value = 0
        dut.sync_seen_src.value = 0
        dut.sync_pair_valid.value = 0
        dut.sync_pair_src.value = 0
        dut.locked.value = 0
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.tick())
        cocotb.start_soon(self.announcer())
        cocotb.start_soon(self.syncer())

    def set_own(self, own):
        self.own = own
        dut = self.dut
        dut.cfg_clock_identity.value = own.gm_identity
        dut.cfg_priority1.value = own.priority1
        dut.cfg_priority2.value = own.priority2
        dut.cfg_clock_class.value = own.clock_class
        dut.cfg_clock_accuracy.value = own.clock_accuracy
        dut.cfg_variance.value = own.variance

    async def tick(self):
        """Drive queued pulses and record events, once per cycle at the falling edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            # outputs of the last rising edge
            for p in range(self.ports):
                if field(int(dut.evt_master_loss.value), p, 1):
                    self.events.append((self.cycle, "loss", p, field(int(dut.evt_master_loss_data.value), p, 32)))
                if field(int(dut.evt_master_change.value), p, 1):
                    self.events.append((self.cycle, "change", p, field(int(dut.evt_master_change_data.value), p, 32)))
                if field(int(dut.clear_port.value), p, 1):
                    self.events.append((self.cycle, "clear", p, 0))
            if int(dut.evt_utc_offset_change.value):
                self.events.append((self.cycle, "utc", 0, int(dut.evt_utc_offset_change_data.value)))
            # inputs for the next rising edge
            ann_valid = 0
            ann_record = 0
            seen_valid = seen_src = pair_valid = pair_src = 0
            for p in range(self.ports):
                if self.ann_queue[p]:
                    self.last_announce[p] = self.cycle
                    ann_valid |= 1 << p
                    ann_record |= self.ann_queue[p].pop(0) << (p * ANN_W)
                if self.sync_queue[p]:
                    kind, src = self.sync_queue[p].pop(0)
                    if kind == "seen":
                        self.last_sync[p] = self.cycle
                        self.seen_sent[p] += 1
                        seen_valid |= 1 << p
                        seen_src |= src << (80 * p)
                    elif kind == "pair":
                        self.pairs_sent[p] += 1
                        pair_valid |= 1 << p
                        pair_src |= src << (80 * p)
            dut.ann_valid.value = ann_valid
            dut.ann_record.value = ann_record
            dut.sync_seen_valid.value = seen_valid
            dut.sync_seen_src.value = seen_src
            dut.sync_pair_valid.value = pair_valid
            dut.sync_pair_src.value = pair_src
            dut.link_up.value = sum(v << p for p, v in enumerate(self.link))
            dut.locked.value = self.locked

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return self.cycle
            await FallingEdge(self.dut.clk)
        assert condition(), f"{what} not reached within {limit} cycles"
        return self.cycle

    async def announcer(self):
        """Every master announces once per interval, spread over the interval."""
        while True:
            for p in range(self.ports):
                for index, master in enumerate(self.masters[p]):
                    if master.announcing:
                        self.ann_queue[p].append(master.record())
                    await self.wait(48)
            await self.wait(ANNOUNCE_INTERVAL - 48 * sum(len(m) for m in self.masters))

    async def syncer(self):
        """Every master sends Sync and Follow_Up once per Sync interval."""
        while True:
            for p in range(self.ports):
                for master in self.masters[p]:
                    if not master.syncing:
                        continue
                    if master.skip_syncs:
                        master.skip_syncs -= 1
                        continue
                    self.sync_queue[p].append(("seen", master.ds.sender))
                    self.sync_queue[p].append(("idle", 0))
                    if master.pairing:
                        self.sync_queue[p].append(("pair", master.ds.sender))
            await self.wait(SYNC_INTERVAL)

    async def wait(self, cycles):
        for _ in range(max(cycles, 1)):
            await FallingEdge(self.dut.clk)

    def state(self, port):
        return field(int(self.dut.port_state.value), port, 4)

    def states(self):
        return [self.state(p) for p in range(self.ports)]

    def parent(self, port):
        return field(int(self.dut.parent_port_id.value), port, 80)

    def events_of(self, kind, since=0):
        return [e for e in self.events if e[1] == kind and e[0] >= since]


def receiver_of(port):
    return (OWN_ID << 16) | (port + 1)


def master_ds(rng, port, gm_pool, sender_clock):
    return Dataset(
        priority1=rng.choice([127, 128]),
        clock_class=rng.choice([6, 248]),
        clock_accuracy=rng.choice([0x21, 0xFE]),
        variance=rng.choice([0x4E5D, 0xFFFF]),
        priority2=rng.choice([127, 128]),
        gm_identity=rng.choice(gm_pool),
        steps_removed=rng.choice([0, 1, 2]),
        sender=(sender_clock << 16) | rng.choice([1, 2]),
        receiver=receiver_of(port),
    )


def expected_states(decisions, slave_only, master_only):
    states = []
    for p, d in enumerate(decisions):
        if master_only[p]:
            states.append(MASTER)
        elif d == "S1":
            states.append(UNCALIBRATED)
        elif d in ("P1", "P2"):
            states.append(PASSIVE)
        elif slave_only[p]:
            states.append(LISTENING)
        else:
            states.append(MASTER)
    return states


def unique_best(entries):
    """None when the best entry depends on the order of comparison."""
    winners = set()
    for order in itertools.permutations(entries):
        winners.add(best(order).sender)
    return len(winners) == 1


@cocotb.test()
async def state_decisions(dut):
    """Random foreign masters on both ports against the model's decisions."""
    rng = random.Random(93)
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    covered = set()
    cases = 0
    required = {"M1", "M2", "M3", "P1", "P2", "S1"} if ports > 1 else {"M1", "M2", "P1", "S1"}
    while cases < 24 or not required <= covered:
        assert cases < 80, f"decisions not covered after {cases} cases: {covered}"
        gm_pool = [rng.getrandbits(64) for _ in range(2)]
        own_class = rng.choice([6, 248, 248])
        own = own_dataset(OWN_ID, rng.choice([127, 128]), own_class, rng.choice([0x21, 0xFE]),
                          rng.choice([0x4E5D, 0xFFFF]), 128)
        if rng.random() < 0.3:
            gm_pool.append(OWN_ID)
        masters = []
        for p in range(ports):
            count = rng.choice([0, 1, 2, 3, 4]) if ports > 1 else rng.choice([1, 2, 3, 4])
            clocks = rng.sample(range(1, 1 << 20), count)
            masters.append([Master(master_ds(rng, p, gm_pool, c + (p << 24))) for c in clocks])
        # a master seen on both ports exercises the receiver port tie-break
        if ports > 1 and masters[0] and rng.random() < 0.3:
            twin = Master(Dataset(**dict(masters[0][0].ds.__dict__, receiver=receiver_of(1))))
            masters[1].append(twin)
            masters[1] = masters[1][-4:]
        if not all(unique_best([m.ds for m in port_masters]) for port_masters in masters if port_masters):
            continue
        erbest = [best([m.ds for m in masters[p]]) for p in range(ports)]
        if ports > 1 and erbest[0] and erbest[1] and not unique_best(erbest):
            continue
        decisions, ebest, ebest_port = state_decision(own, erbest)
        cases += 1
        covered |= set(decisions)

        # start from a clean table: take the links down, then present the new masters
        bench.masters = [[] for _ in range(ports)]
        bench.link = [0] * ports
        await bench.wait(8)
        bench.set_own(own)
        bench.link = [1] * ports
        bench.masters = masters
        want = expected_states(decisions, [0] * ports, [0] * ports)
        steps = 0 if ebest_port is None else ebest.steps_removed + 1
        await bench.wait(ANNOUNCE_INTERVAL * (ANNOUNCE_TIMEOUT + steps + 4))
        got = bench.states()
        if got != want:
            for p in range(ports):
                for m in masters[p]:
                    dut._log.info(f"port {p}: {m.ds}")
            dut._log.info(f"own {own}")
            dut._log.info(f"events {bench.events[-20:]}")
        dut._log.info(f"case {cases}: decisions {decisions}, states "
                      f"{[STATE_NAMES[s] for s in got]}")
        assert got == want, f"case {cases}: got {[STATE_NAMES[s] for s in got]}, " \
                            f"want {[STATE_NAMES[s] for s in want]} for {decisions}"
        if ebest_port is not None and "S1" in decisions:
            assert bench.parent(ebest_port) == ebest.sender
            assert int(dut.recovery_valid.value) == 1
            assert int(dut.recovery_port.value) == ebest_port
            assert int(dut.ds_gm_identity.value) == ebest.gm_identity
            assert int(dut.ds_steps_removed.value) == ebest.steps_removed + 1
        else:
            assert int(dut.recovery_valid.value) == 0
            assert int(dut.ds_gm_identity.value) == OWN_ID
            assert int(dut.ds_steps_removed.value) == 0
    dut._log.info(f"{cases} cases, decisions covered: {sorted(covered)}")


def simple_master(port, clock, priority1=100, gm=None, steps=0, utc_offset=37):
    return Master(Dataset(priority1, 248, 0xFE, 0xFFFF, 128, gm if gm is not None else clock,
                          steps, (clock << 16) | 1, receiver_of(port)), utc_offset=utc_offset)


@cocotb.test()
async def cold_start(dut):
    """LISTENING, then UNCALIBRATED on a better master, then SLAVE once the sequencer locks."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    await bench.wait(8)
    assert bench.states() == [LISTENING] * ports
    master = simple_master(0, 0x1111, steps=2, utc_offset=18)
    bench.masters[0] = [master]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(4)
    assert int(dut.recovery_valid.value) == 1 and int(dut.recovery_port.value) == 0
    assert bench.parent(0) == master.ds.sender
    assert int(dut.ds_steps_removed.value) == 3
    assert int(dut.ds_gm_identity.value) == 0x1111
    assert int(dut.ds_priority1.value) == 100
    assert int(dut.ds_utc_offset.value) == 18
    assert int(dut.ds_time_source.value) == 0x20
    assert [e[2:] for e in bench.events_of("change")] == [(0, 0x1111 & 0xFFFFFFFF)]
    assert [e[3] for e in bench.events_of("utc")] == [(37 << 16) | 18]
    assert any(e[2] == 0 for e in bench.events_of("clear", 16))
    # stays UNCALIBRATED until the sequencer reports lock
    await bench.wait(3 * ANNOUNCE_INTERVAL)
    assert bench.state(0) == UNCALIBRATED
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    assert int(dut.recovery_valid.value) == 1
    bench.locked = 0
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 16, "UNCALIBRATED on unlock")
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE again")
    assert not bench.events_of("loss")


@cocotb.test()
async def qualification_and_aging(dut):
    """One Announce does not qualify, two do, and a silent master ages out as an announce timeout."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x2222)
    master.announcing = False
    bench.masters[0] = [master]
    bench.ann_queue[0].append(master.record())
    for _ in range(6 * ANNOUNCE_INTERVAL):
        await FallingEdge(dut.clk)
        assert bench.state(0) not in (UNCALIBRATED, SLAVE), "a single Announce qualified a master"
    # the entry has aged out, so a new pair two intervals apart is needed
    bench.ann_queue[0].append(master.record())
    await bench.wait(2 * ANNOUNCE_INTERVAL)
    bench.ann_queue[0].append(master.record())
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 64, "UNCALIBRATED after two Announces")
    # keep announcing for a while, then stop and time the loss
    master.announcing = True
    await bench.wait(4 * ANNOUNCE_INTERVAL)
    assert bench.state(0) == UNCALIBRATED
    master.announcing = False
    await bench.wait_for(lambda: bench.events_of("loss"), (ANNOUNCE_TIMEOUT + 1) * ANNOUNCE_INTERVAL, "loss")
    loss = bench.events_of("loss")
    assert [(e[2], e[3]) for e in loss] == [(0, LOSS_ANNOUNCE)]
    latency = loss[0][0] - bench.last_announce[0]
    dut._log.info(f"announce receipt timeout {latency} cycles after the last Announce")
    assert ANNOUNCE_TIMEOUT * ANNOUNCE_INTERVAL <= latency <= ANNOUNCE_TIMEOUT * ANNOUNCE_INTERVAL + 32
    assert bench.state(0) in (LISTENING, PRE_MASTER, MASTER)


@cocotb.test()
async def sync_receipt_timeout(dut):
    """One lost Sync is not master loss, a stopped Sync is, and the master stays excluded until three pairs."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x3333)
    bench.masters[0] = [master]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")

    # one Sync lost, several times over
    for _ in range(4):
        master.skip_syncs = 1
        await bench.wait(4 * SYNC_INTERVAL)
    assert not bench.events_of("loss"), "one lost Sync was taken for master loss"
    assert bench.state(0) == SLAVE

    # the master stops Sync but keeps announcing
    master.syncing = False
    await bench.wait_for(lambda: bench.events_of("loss"), 4 * SYNC_INTERVAL, "sync timeout")
    loss = bench.events_of("loss")
    assert [(e[2], e[3]) for e in loss] == [(0, LOSS_SYNC)]
    latency = loss[0][0] - bench.last_sync[0]
    dut._log.info(f"sync receipt timeout {latency} cycles after the last Sync")
    assert 2 * SYNC_INTERVAL <= latency <= 2.5 * SYNC_INTERVAL + 16
    bench.locked = 0
    await bench.wait(8 * ANNOUNCE_INTERVAL)
    assert bench.state(0) in (PRE_MASTER, MASTER), STATE_NAMES[bench.state(0)]

    # Syncs without Follow_Up do not readmit it
    master.syncing = True
    master.pairing = False
    await bench.wait(8 * SYNC_INTERVAL)
    assert bench.state(0) == MASTER
    # two pairs, one Follow_Up lost, two pairs: still excluded
    async def pairs(count):
        target = bench.pairs_sent[0] + count
        await bench.wait_for(lambda: bench.pairs_sent[0] >= target, (count + 1) * SYNC_INTERVAL, "pairs")

    master.pairing = True
    await pairs(2)
    master.pairing = False
    target = bench.seen_sent[0] + 1
    await bench.wait_for(lambda: bench.seen_sent[0] >= target, 2 * SYNC_INTERVAL, "an unpaired Sync")
    master.pairing = True
    await pairs(2)
    await bench.wait(32)
    assert bench.state(0) == MASTER, "readmitted without three consecutive pairs"
    # a third consecutive pair readmits it
    await pairs(1)
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 32, "readmission")
    assert bench.parent(0) == master.ds.sender


@cocotb.test()
async def link_down(dut):
    """Link down of the recovery port is master loss, and the port qualifies the master again after it."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x4444)
    bench.masters[0] = [master]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    since = bench.cycle
    bench.link[0] = 0
    await bench.wait_for(lambda: bench.state(0) == FAULTY, 16, "FAULTY")
    bench.locked = 0
    await bench.wait(4)
    assert [(e[2], e[3]) for e in bench.events_of("loss")] == [(0, LOSS_LINK)]
    assert any(e[2] == 0 for e in bench.events_of("clear", since))
    assert int(dut.recovery_valid.value) == 0
    assert bench.parent(0) == 0
    await bench.wait(ANNOUNCE_INTERVAL)
    assert bench.state(0) == FAULTY
    since = bench.cycle
    bench.link[0] = 1
    await bench.wait_for(lambda: bench.state(0) == LISTENING, 16, "LISTENING")
    up = await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    # the table was flushed, so two fresh Announces are needed
    assert up - since >= ANNOUNCE_INTERVAL - 48
    await bench.wait(2)
    assert [e[2] for e in bench.events_of("change", since)] == [0]


@cocotb.test()
async def port_options(dut):
    """Disabled, slave-only and master-only ports."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start(enable=0)
    await bench.wait(8)
    assert bench.states() == [DISABLED] * ports
    dut.cfg_port_enable.value = (1 << ports) - 1
    dut.cfg_slave_only.value = 1
    await bench.wait((ANNOUNCE_TIMEOUT + 4) * ANNOUNCE_INTERVAL)
    assert bench.state(0) == LISTENING, "a slave-only port with no master left LISTENING"
    dut.cfg_slave_only.value = 0
    dut.cfg_master_only.value = 1
    bench.masters[0] = [simple_master(0, 0x5555, priority1=1)]
    await bench.wait((ANNOUNCE_TIMEOUT + 4) * ANNOUNCE_INTERVAL)
    assert bench.state(0) == MASTER, "a master-only port did not become MASTER"
    assert int(dut.recovery_valid.value) == 0
    dut.cfg_master_only.value = 0
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")


@cocotb.test()
async def pre_master_qualification(dut):
    """PRE_MASTER lasts one announce interval after M1 or M2 and stepsRemoved + 1 intervals after M3."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()

    async def time_pre_master(port):
        entered = await bench.wait_for(lambda: bench.state(port) == PRE_MASTER,
                                       (ANNOUNCE_TIMEOUT + 3) * ANNOUNCE_INTERVAL, "PRE_MASTER")
        left = await bench.wait_for(lambda: bench.state(port) != PRE_MASTER, 16 * ANNOUNCE_INTERVAL, "MASTER")
        assert bench.state(port) == MASTER, STATE_NAMES[bench.state(port)]
        return left - entered

    # M2, no foreign master
    decisions, _, _ = state_decision(bench.own, [None] * ports)
    assert decisions == ["M2"] * ports
    spent = await time_pre_master(0)
    dut._log.info(f"M2: PRE_MASTER for {spent} cycles")
    assert ANNOUNCE_INTERVAL <= spent <= ANNOUNCE_INTERVAL + 16

    # M1, our own clockClass below 128
    bench.link = [0] * ports
    await bench.wait(8)
    bench.set_own(own_dataset(OWN_ID, 128, 6, 0xFE, 0xFFFF, 128))
    bench.link = [1] * ports
    decisions, _, _ = state_decision(bench.own, [None] * ports)
    assert decisions == ["M1"] * ports
    spent = await time_pre_master(0)
    dut._log.info(f"M1: PRE_MASTER for {spent} cycles")
    assert ANNOUNCE_INTERVAL <= spent <= ANNOUNCE_INTERVAL + 16
    if ports == 1:
        return

    # M3 on port 1 while port 0 tracks a master four steps from its grandmaster
    bench.link = [0] * ports
    await bench.wait(8)
    bench.set_own(own_dataset(OWN_ID, 128, 248, 0xFE, 0xFFFF, 128))
    master = simple_master(0, 0x6666, steps=4)
    decisions, ebest, ebest_port = state_decision(bench.own, [master.ds, None])
    assert decisions == ["S1", "M3"] and ebest_port == 0
    intervals = (ebest.steps_removed + 1) + 1
    bench.masters[0] = [master]
    bench.link = [1] * ports
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    spent = await time_pre_master(1)
    dut._log.info(f"M3: PRE_MASTER for {spent} cycles, {intervals} intervals expected")
    assert int(dut.ds_steps_removed.value) == ebest.steps_removed + 1
    assert intervals * ANNOUNCE_INTERVAL <= spent <= intervals * ANNOUNCE_INTERVAL + 16
    assert bench.state(0) == UNCALIBRATED


@cocotb.test()
async def clear_port_pulses(dut):
    """clear_port pulses only after a link change, a parent change, or entry to or exit from UNCALIBRATED and SLAVE."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    await bench.wait(8)
    window = 4
    causes = [[] for _ in range(ports)]
    pulses = [[] for _ in range(ports)]
    watched = [0]

    # Causes are taken from the port's own outputs and link input, one sample per cycle.
    async def watch():
        cycle = 0
        last = None
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            link = int(dut.link_up.value)
            clear = int(dut.clear_port.value)
            sample = [(field(link, p, 1), bench.state(p) in (UNCALIBRATED, SLAVE), bench.parent(p))
                      for p in range(ports)]
            for p in range(ports):
                if last is not None and sample[p] != last[p]:
                    causes[p].append(cycle)
                if field(clear, p, 1):
                    pulses[p].append(cycle)
            last = sample
            watched[0] = cycle

    cocotb.start_soon(watch())

    def quiet(port, since):
        return [c for c in pulses[port] if c > since]

    # ports settle to MASTER with no foreign master
    await bench.wait(3 * ANNOUNCE_INTERVAL)
    assert all(not pulses[p] for p in range(ports)), f"clear without cause: {pulses}"

    # a master on port 0, then SLAVE and back on the lock alone
    first = simple_master(0, 0x7777, priority1=110)
    bench.masters[0] = [first]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(window + 1)
    assert len(pulses[0]) == 1
    mark = watched[0]
    for _ in range(3):
        bench.locked = 1
        await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
        await bench.wait(40)
        bench.locked = 0
        await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 16, "UNCALIBRATED")
        await bench.wait(40)
    assert not quiet(0, mark), "a lock change inside UNCALIBRATED and SLAVE cleared the port"

    # a better master takes over as parent of the tracking port
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    mark = watched[0]
    second = simple_master(0, 0x8888, priority1=90)
    bench.masters[0] = [first, second]
    await bench.wait_for(lambda: bench.parent(0) == second.ds.sender, 4 * ANNOUNCE_INTERVAL, "new parent")
    await bench.wait(window + 1)
    assert bench.state(0) == UNCALIBRATED
    assert len(quiet(0, mark)) == 1, "parent change"

    # link down and up on the other port, then on the recovery port
    if ports > 1:
        mark = watched[0]
        bench.link[1] = 0
        await bench.wait(ANNOUNCE_INTERVAL)
        bench.link[1] = 1
        await bench.wait(ANNOUNCE_INTERVAL)
        assert len(quiet(1, mark)) == 2, "link change of port 1"
        assert not quiet(0, mark), "port 0 cleared by the link of port 1"
    mark = watched[0]
    bench.link[0] = 0
    await bench.wait(ANNOUNCE_INTERVAL)
    bench.locked = 0
    bench.link[0] = 1
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED again")
    await bench.wait(2 * ANNOUNCE_INTERVAL)
    assert len(quiet(0, mark)) >= 3, "link down, link up and a new master"

    # every pulse has a cause just before it, and every cause a pulse
    for p in range(ports):
        for pulse in pulses[p]:
            assert any(0 <= pulse - c <= window for c in causes[p]), \
                f"port {p}: clear at {pulse} without cause, causes {causes[p]}"
        for cause in causes[p]:
            assert any(0 <= pulse - cause <= window for pulse in pulses[p]), \
                f"port {p}: change at {cause} without clear, pulses {pulses[p]}"
    dut._log.info(f"clear pulses {pulses}, causes {causes}")


@cocotb.test()
async def slave_to_passive(dut):
    """A SLAVE port whose own clock turns grandmaster-capable behind its master goes straight to PASSIVE."""
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x5151, priority1=100)
    bench.masters[0] = [master]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL, "UNCALIBRATED")
    await bench.wait(4)
    bench.locked = 1
    await bench.wait_for(lambda: bench.state(0) == SLAVE, 16, "SLAVE")
    await bench.wait(2 * ANNOUNCE_INTERVAL)
    assert bench.state(0) == SLAVE

    # clockClass 6 with a worse priority1 than the master: P1 on port 0
    capable = own_dataset(OWN_ID, 128, 6, 0x21, 0x4E5D, 128)
    erbest = [master.ds] + [None] * (ports - 1)
    decisions, _, _ = state_decision(capable, erbest)
    assert decisions[0] == "P1", decisions
    bench.set_own(capable)
    path = [SLAVE]
    for _ in range(2 * ANNOUNCE_INTERVAL):
        await bench.wait(1)
        if bench.state(0) != path[-1]:
            path.append(bench.state(0))
    assert path == [SLAVE, PASSIVE], f"port 0 went {[STATE_NAMES[s] for s in path]}"
    assert int(dut.recovery_valid.value) == 0, "a PASSIVE port is still the recovery port"
    assert int(dut.ds_gm_identity.value) == OWN_ID

    # back to clockClass 248 the master is Ebest again: S1
    bench.locked = 0
    bench.set_own(own_dataset(OWN_ID, 128, 248, 0xFE, 0xFFFF, 128))
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 2 * ANNOUNCE_INTERVAL,
                         "UNCALIBRATED after PASSIVE")
    assert bench.parent(0) == master.ds.sender

"""Slave-side Sync records of several masters on one port, against the record model."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ptp_tb import NS_PER_SEC, frame_of, random_ts
from sqmodel import ptp
from sqmodel.ptp_records import SyncRecords
from test_ptp_engine import (DOMAIN, PS_LISTENING, PS_MASTER, PS_SLAVE, PS_UNCALIBRATED, Env)

PS_FAULTY, PS_DISABLED, PS_PRE_MASTER, PS_PASSIVE = 2, 3, 5, 7
BAD_STATUS = 1

# Reports other than the exchange record may come up to this many cycles
# after their message or window end, since the description fixes no latency.
LATENCY = 3
MARGIN = 3
GUARD = 8


class Master:
    """One master on the wire with its own sequenceIds."""

    def __init__(self, env):
        self.env = env
        self.identity = env.rng.randrange(1, 1 << 80)
        self.seq = env.rng.randrange(1 << 16)

    def sync(self, seq=None):
        return self.env.message(ptp.SYNC, sequence_id=self.seq if seq is None else seq,
                                source=self.identity, flags=0x0200,
                                correction=self.env.rng.randrange(-(1 << 30), 1 << 30))

    def follow_up(self, seq=None, ns=None):
        rng = self.env.rng
        ns = rng.randrange(NS_PER_SEC) if ns is None else ns
        return self.env.message(ptp.FOLLOW_UP, sequence_id=self.seq if seq is None else seq,
                                source=self.identity, correction=rng.randrange(1 << 16),
                                timestamp=(rng.randrange(1 << 48), ns))

    def advance(self, step=1):
        self.seq = (self.seq + step) & 0xFFFF


class Frame:
    """A frame on its way to the parser, and the cycle its decision came."""

    def __init__(self, message, ts, epoch, ts_valid, status):
        self.message = message
        self.ts = ts
        self.epoch = epoch
        self.ts_valid = ts_valid
        self.status = status
        self.arrival = None


class Checker:
    """Steps the record model on every cycle of the engine and keeps its reports."""

    def __init__(self, env):
        self.env = env
        self.model = SyncRecords(MARGIN)
        self.queue = []
        self.frames = []
        self.seen = []
        self.pairs = []
        self.errors = []

    async def run(self):
        d = self.env.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            cycle = self.env.clock.cycle
            if d.sync_seen_valid.value:
                self.seen.append((cycle, int(d.sync_seen_src.value)))
            if d.sync_pair_valid.value:
                self.pairs.append((cycle, int(d.sync_pair_src.value)))
            frame = None
            if d.host_fwd_valid.value:
                frame = self.queue.pop(0)
                frame.arrival = cycle
                if int(d.host_fwd.value):
                    self.errors.append(f"frame of cycle {cycle} went to the host")
            received = None
            if frame is not None and frame.status == 0:
                received = frame.message
            self.model.step(cycle, int(d.port_state.value), int(d.parent_port_id.value),
                            int(d.cfg_sync_interval.value), received,
                            frame.ts if frame else 0, frame.epoch if frame else 0,
                            frame.ts_valid if frame else 1)

    async def send(self, message, ts=None, epoch=None, ts_valid=1, status=0):
        env = self.env
        ts = random_ts(env.rng) if ts is None else ts
        epoch = env.rng.randrange(16) if epoch is None else epoch
        data = frame_of(message, env.transport)
        decision = ptp.receive(data, env.transport, DOMAIN, status)
        assert decision.handled, "the testbench built a frame the engine does not handle"
        frame = Frame(decision.message, ts, epoch, ts_valid, status)
        self.queue.append(frame)
        self.frames.append(frame)
        await env.rx.send(data, status, ts, epoch, ts_valid)
        await env.rx.gap(env.rng.randrange(3, 12))
        return frame

    async def change(self, state=None, parent=None, interval=None, hold=None):
        """Set new inputs in a quiet stretch of the line; with `hold`, put the old ones back."""
        d = self.env.dut
        await self.env.wait(GUARD)
        before = (int(d.port_state.value), int(d.parent_port_id.value),
                  int(d.cfg_sync_interval.value))
        if state is not None:
            d.port_state.value = state
        if parent is not None:
            d.parent_port_id.value = parent
        if interval is not None:
            d.cfg_sync_interval.value = interval
        if hold is not None:
            await self.env.wait(hold)
            d.port_state.value = before[0]
            d.parent_port_id.value = before[1]
            d.cfg_sync_interval.value = before[2]
        await self.env.wait(GUARD)

    def compare(self):
        """Every report of the engine against the model, in order, with its data and cycle."""
        env = self.env
        model = self.model
        errors = list(self.errors)
        errors += [f"stimulus on a detail the description leaves open, cycle {c}: {why}"
                   for c, why in model.unclear]
        if self.queue:
            errors.append(f"{len(self.queue)} frames without a host decision")
        fields = ("kind", "master_ts", "slave_ts", "epoch", "correction")
        records = [(x["cycle"], {k: x[k] for k in fields}) for x in env.out.xr]
        if any(x["port"] != 0 for x in env.out.xr):
            errors.append("exchange record with xr_port other than 0")
        streams = [
            ("sync_seen", self.seen, 0, LATENCY),
            ("sync_pair", self.pairs, 0, LATENCY),
            ("followup_lost", [(c, v) for n, c, v in env.out.events if n == "followup_lost"],
             0, LATENCY),
            ("seq_gap", [(c, v) for n, c, v in env.out.events if n == "seq_gap"], 0, LATENCY),
            ("record", records, 1, 1),
        ]
        kinds = {"sync_seen": "seen", "sync_pair": "pair"}
        for name, got, low, high in streams:
            want = [(r.cycle, r.value) for r in model.of(kinds.get(name, name))]
            for n, ((want_cycle, want_value), (got_cycle, got_value)) in enumerate(zip(want, got)):
                if want_value != got_value or not low <= got_cycle - want_cycle <= high:
                    errors.append(f"{name} {n}: expected {show(want_value)} in cycle "
                                  f"{want_cycle} + {low} to {high}, got {show(got_value)} "
                                  f"in cycle {got_cycle}")
                    break
            if len(want) != len(got):
                errors.append(f"{name}: {len(got)} reported, {len(want)} expected")
        counters = env.counters()
        for name in ("seq_gap", "followup_lost"):
            if counters[name] != model.count(name):
                errors.append(f"cnt_{name} {counters[name]}, expected {model.count(name)}")
        return errors


def show(value):
    if isinstance(value, dict):
        return "{" + ", ".join(f"{k} {v:#x}" for k, v in value.items()) + "}"
    return f"{value:#x}"


async def start(dut, seed, state, parent=0, transport="l2", interval=None):
    env = Env(dut, seed)
    await env.start(transport, state, parent)
    if interval is not None:
        dut.cfg_sync_interval.value = interval
    check = Checker(env)
    cocotb.start_soon(check.run())
    await env.wait(GUARD)
    return env, check


def sources(reports):
    return [source for _, source in reports]


@cocotb.test()
async def four_masters_interleaved(dut):
    """Four masters that are not the parent send every Sync before any Follow_Up."""
    env, check = await start(dut, 901, PS_MASTER)
    rng = env.rng
    masters = [Master(env) for _ in range(4)]
    parent = Master(env)
    expected_pairs = []
    records = 0
    for state, parent_id in ((PS_MASTER, 0), (PS_PASSIVE, masters[0].identity),
                             (PS_SLAVE, parent.identity)):
        await check.change(state=state, parent=parent_id)
        senders = masters + ([parent] if state == PS_SLAVE else [])
        for _ in range(4):
            for master in rng.sample(senders, len(senders)):
                await check.send(master.sync())
            order = rng.sample(senders, len(senders))
            for master in order:
                await check.send(master.follow_up())
            expected_pairs += [master.identity for master in order]
            records += state == PS_SLAVE
            for master in senders:
                master.advance()
            await env.wait(rng.randrange(50, 200))
    await env.wait(800)

    assert sources(check.pairs) == expected_pairs, \
        f"{len(check.pairs)} pairs reported of {len(expected_pairs)}"
    assert len(check.seen) == len(expected_pairs)
    assert len(env.out.xr) == records
    assert not [e for e in env.out.events if e[0] in ("seq_gap", "followup_lost")], env.out.events
    errors = check.compare()
    assert not errors, "\n".join(errors[:10])


@cocotb.test()
async def parent_change_gap(dut):
    """A Sync of the old parent while another is parent, then the old one again, is no gap."""
    env, check = await start(dut, 902, PS_UNCALIBRATED)
    master_a = Master(env)
    master_b = Master(env)
    master_c = Master(env)
    await check.change(parent=master_a.identity)

    # A as parent, its Syncs up to n
    master_a.seq = 65532
    for _ in range(2):
        await check.send(master_a.sync())
        await check.send(master_a.follow_up())
        master_a.advance()

    # B parent without a Sync of its own, A's Sync n + 1 meanwhile
    await check.change(parent=master_b.identity)
    await env.wait(300)
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    master_a.advance()
    await env.wait(300)
    await check.change(parent=master_a.identity)

    # A's Sync n + 2 is not judged, then a real gap
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    master_a.advance(2)
    gap = (master_a.seq - 1) & 0xFFFF
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    await env.wait(200)
    gaps = [e[2] for e in env.out.events if e[0] == "seq_gap"]
    assert gaps == [(gap << 16) | master_a.seq], [f"{g:#010x}" for g in gaps]
    assert sources(check.pairs) == [master_a.identity] * 5
    assert len(env.out.xr) == 4

    # in SLAVE, a parent that changes to C and back for a few cycles
    await check.change(state=PS_SLAVE)
    master_a.advance()
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    await check.change(parent=master_c.identity, hold=6)
    master_a.advance(5)
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    master_a.advance()
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    master_a.advance(3)
    gap_after_flip = (((master_a.seq - 2) & 0xFFFF) << 16) | master_a.seq
    await check.send(master_a.sync())
    await check.send(master_a.follow_up())
    await env.wait(200)

    gaps = [e[2] for e in env.out.events if e[0] == "seq_gap"]
    assert gaps == [(gap << 16) | ((gap + 1) & 0xFFFF), gap_after_flip], \
        [f"{g:#010x}" for g in gaps]
    assert not [e for e in env.out.events if e[0] == "followup_lost"], env.out.events
    assert env.counters()["seq_gap"] == 2
    errors = check.compare()
    assert not errors, "\n".join(errors[:10])


@cocotb.test()
async def oldest_record_replaced(dut):
    """A fifth and sixth master take the records of the oldest Syncs."""
    env, check = await start(dut, 903, PS_MASTER)
    masters = [Master(env) for _ in range(6)]
    s1, s2, s3, s4, s5, s6 = masters

    async def syncs(*senders):
        for master in senders:
            await check.send(master.sync())

    async def follow_ups(*senders):
        for master in senders:
            await check.send(master.follow_up())

    async def settle():
        for master in masters:
            master.advance()
        await env.wait(800)

    # five Syncs, the first one's record is taken by the fifth
    await syncs(s1, s2, s3, s4, s5)
    await follow_ups(s1, s2, s3, s4, s5)
    await settle()
    expected = [s2, s3, s4, s5]

    # a repeated Sync of the first makes the second the oldest
    await syncs(s1, s2, s3, s4)
    s1.advance()
    await syncs(s1, s5, s6)
    await follow_ups(s1, s2, s3, s4, s5, s6)
    await settle()
    expected += [s1, s4, s5, s6]

    # a completed pair frees its record, so no Sync is replaced
    await syncs(s1, s2, s3, s4)
    await follow_ups(s2)
    await syncs(s5)
    await follow_ups(s1, s3, s4, s5)
    await settle()
    expected += [s2, s1, s3, s4, s5]

    # as slave, the parent's record is not one of the four
    await check.change(state=PS_SLAVE, parent=s6.identity)
    await syncs(s1, s2, s3, s4, s6, s5)
    await follow_ups(s6, s1, s2, s3, s4, s5)
    await settle()
    expected += [s6, s2, s3, s4, s5]

    got = sources(check.pairs)
    names = {m.identity: f"S{n + 1}" for n, m in enumerate(masters)}
    assert got == [m.identity for m in expected], \
        f"pairs {[names.get(g, hex(g)) for g in got]}"
    assert len(env.out.xr) == 1
    errors = check.compare()
    assert not errors, "\n".join(errors[:10])


STATES = ([PS_SLAVE] * 9 + [PS_UNCALIBRATED] * 6 + [PS_MASTER] * 3 + [PS_PASSIVE] * 3
          + [PS_LISTENING, PS_PRE_MASTER, PS_FAULTY, PS_DISABLED])


class Traffic:
    """Random Syncs and Follow_Ups of up to six masters, with changes of state and parent."""

    def __init__(self, env, check):
        self.env = env
        self.check = check
        self.rng = env.rng
        self.masters = [Master(env) for _ in range(6)]
        for master in self.masters[::2]:
            master.seq = self.rng.randrange(65400, 1 << 16)
        self.silent = Master(env)
        self.active = list(self.masters)
        self.next_sync = {m.identity: 0 for m in self.masters}
        self.due = []
        self.swapped = False
        self.sent = 0
        self.changes = 0

    @property
    def dut(self):
        return self.env.dut

    def tracked_parent(self):
        if int(self.dut.port_state.value) in (PS_SLAVE, PS_UNCALIBRATED):
            return int(self.dut.parent_port_id.value)
        return None

    def interval(self):
        return int(self.dut.cfg_sync_interval.value)

    def arrival(self, message):
        """The cycle in which a frame started now reaches the slave side."""
        words = (len(frame_of(message, self.env.transport)) + 1) // 2
        return self.env.clock.cycle + words + 2

    def near_end(self, cycle, record_cycle, interval):
        return abs(cycle - (record_cycle + interval + 1)) <= MARGIN + 3

    async def sync(self, master):
        rng = self.rng
        parent = master.identity == self.tracked_parent()
        roll = rng.random()
        if parent and self.swapped:
            roll = 0.0
        seq = master.seq
        if roll > 0.95:
            seq = rng.randrange(1 << 16)
        elif roll > 0.88:
            seq = (master.seq + rng.randrange(1, 4)) & 0xFFFF
        elif roll > 0.82:
            seq = (master.seq - 1) & 0xFFFF
        message = master.sync(seq)

        # keep the parent's next Sync off the end of its record's window
        waiting = self.check.model.parent_record
        if parent and waiting is not None and \
                self.near_end(self.arrival(message), waiting.cycle, waiting.interval):
            await self.env.wait(2 * MARGIN + 8)
        if parent:
            self.swapped = False
        frame = await self.check.send(message, ts_valid=int(rng.random() < 0.9))
        self.sent += 1
        master.seq = (seq + 1) & 0xFFFF
        self.plan_follow_up(master, seq, frame)

        # mostly one interval to the next Sync, sometimes well before its Follow_Up
        interval = self.interval()
        roll = rng.random()
        if roll < 0.1:
            period = rng.randrange(10, 150)
        elif roll < 0.7:
            period = interval + rng.randrange(-20, 20)
        else:
            period = rng.randrange(interval // 2, 3 * interval // 2)
        self.next_sync[master.identity] = frame.arrival + period

    def plan_follow_up(self, master, seq, frame):
        rng = self.rng
        interval = self.interval()
        soon = frame.arrival

        def on_time():
            if rng.random() < 0.7:
                return soon + rng.randrange(0, 120)
            return soon + rng.randrange(0, interval - 40)

        def late():
            return soon + interval + 1 + MARGIN + rng.randrange(10, 300)

        roll = rng.random()
        plans = []
        if roll < 0.68:
            plans.append((on_time(), seq, rng.randrange(NS_PER_SEC)))
        elif roll < 0.72:
            plans.append((on_time(), seq, NS_PER_SEC - 1))
        elif roll < 0.80:
            plans.append((late(), seq, rng.randrange(NS_PER_SEC)))
        elif roll < 0.88:
            bad = rng.choice([NS_PER_SEC, NS_PER_SEC + 1, rng.randrange(NS_PER_SEC, 1 << 32)])
            plans.append((on_time(), seq, bad))
            if rng.random() < 0.5:
                plans.append((on_time(), seq, rng.randrange(NS_PER_SEC)))
        elif roll < 0.93:
            plans.append((on_time(), (seq + rng.choice([1, -1, 7])) & 0xFFFF,
                          rng.randrange(NS_PER_SEC)))
        for due, fu_seq, ns in plans:
            self.due.append((due, master, fu_seq, ns, frame, interval))
        self.due.sort(key=lambda entry: entry[0])

    async def follow_up(self, entry):
        _, master, seq, ns, sync_frame, interval = entry
        self.due.remove(entry)
        message = master.follow_up(seq, ns)
        if self.near_end(self.arrival(message), sync_frame.arrival, interval):
            # a Follow_Up that would land on the window's end goes out late instead
            later = sync_frame.arrival + interval + 1 + MARGIN + self.rng.randrange(10, 100)
            self.due.append((later, master, seq, ns, sync_frame, interval))
            self.due.sort(key=lambda e: e[0])
            return
        await self.check.send(message)
        self.sent += 1

    def regroup(self):
        """A new set of masters on the line, mostly with the parent among them."""
        rng = self.rng
        self.active = rng.sample(self.masters, rng.randrange(1, 7))
        self.include_parent()

        # masters on one time scale send their Syncs at about the same time
        if rng.random() < 0.5:
            now = self.env.clock.cycle
            for master in self.active:
                self.next_sync[master.identity] = now + rng.randrange(0, 40)

    def include_parent(self):
        parent = [m for m in self.masters if m.identity == self.tracked_parent()]
        if parent and parent[0] not in self.active and self.rng.random() < 0.8:
            self.active.append(parent[0])

    async def noise(self):
        rng = self.rng
        master = rng.choice(self.masters)
        if rng.random() < 0.5:
            ann = self.env.message(ptp.ANNOUNCE, sequence_id=rng.randrange(1 << 16),
                                   source=master.identity)
            await self.check.send(ann)
        else:
            # a frame with bad status never reaches the records
            message = master.sync() if rng.random() < 0.5 else master.follow_up()
            await self.check.send(message, status=BAD_STATUS)
        self.sent += 1

    async def drain(self, sources=None):
        """Send the due Follow_Ups and no new Sync until the given sources' records are closed."""
        model = self.check.model
        while not model.settled(self.env.clock.cycle, sources):
            now = self.env.clock.cycle
            ready = [entry for entry in self.due if entry[0] <= now]
            if ready:
                await self.follow_up(ready[0])
            else:
                await self.env.wait(self.rng.randrange(5, 40))

    async def change(self):
        rng = self.rng
        d = self.dut
        old = self.tracked_parent()
        kind = rng.random()
        if kind < 0.1:
            # a new interval once every record is closed
            await self.drain()
            await self.check.change(interval=rng.randrange(260, 600))
            self.changes += 1
            return
        state = int(d.port_state.value)
        parent = int(d.parent_port_id.value)
        candidates = [m.identity for m in self.active] * 4 + [m.identity for m in self.masters]
        candidates += [self.silent.identity, 0]
        hold = None
        if kind < 0.25 and state in (PS_SLAVE, PS_UNCALIBRATED):
            state = PS_SLAVE if state == PS_UNCALIBRATED else PS_UNCALIBRATED
        elif kind < 0.4:
            parent = rng.choice(candidates)
            hold = rng.randrange(1, 20)
        elif kind < 0.7:
            parent = rng.choice(candidates)
        else:
            state = rng.choice(STATES)
            if rng.random() < 0.5:
                parent = rng.choice(candidates)
        new = parent if state in (PS_SLAVE, PS_UNCALIBRATED) else None
        await self.drain({p for p in (old, new) if p is not None})
        if {state, int(d.port_state.value)} == {PS_SLAVE, PS_UNCALIBRATED}:
            self.swapped = True
        await self.check.change(state=state, parent=parent, hold=hold)
        self.changes += 1
        self.include_parent()

    async def run(self, messages):
        rng = self.rng
        while self.sent < messages:
            roll = rng.random()
            if roll < 0.02:
                await self.change()
                continue
            if roll < 0.03:
                self.regroup()
                continue
            if roll < 0.045:
                await self.noise()
                continue
            now = self.env.clock.cycle
            follow_ups = [entry for entry in self.due if entry[0] <= now]
            syncs = [m for m in self.active if self.next_sync[m.identity] <= now]
            if not follow_ups and not syncs:
                soonest = [entry[0] for entry in self.due[:1]]
                soonest += [self.next_sync[m.identity] for m in self.active]
                await self.env.wait(max(1, min(soonest) - now) if soonest else 50)
                continue
            if syncs and (not follow_ups or rng.random() < 0.5):
                await self.sync(rng.choice(syncs))
            else:
                await self.follow_up(rng.choice(follow_ups))

        # the Follow_Ups still due, then every window runs out
        while self.due:
            entry = self.due[0]
            await self.env.wait(max(0, entry[0] - self.env.clock.cycle))
            await self.follow_up(entry)
        await self.env.wait(1000)


async def random_run(dut, seed, transport, messages):
    env, check = await start(dut, seed, PS_SLAVE, transport=transport, interval=400)
    traffic = Traffic(env, check)
    await check.change(parent=traffic.masters[0].identity)
    await traffic.run(messages)
    model = check.model
    dut._log.info(f"{len(check.frames)} frames, {model.count('seen')} Syncs, "
                  f"{model.count('pair')} pairs, {model.count('record')} records, "
                  f"{model.count('followup_lost')} lost Follow_Ups, "
                  f"{model.count('seq_gap')} gaps, {model.tally['replaced']} records replaced, "
                  f"{model.tally['bad_ns']} Follow_Ups with nanoseconds out of range, "
                  f"{traffic.changes} changes of state, parent or interval")
    errors = check.compare()
    assert not errors, "\n".join(errors[:10])
    assert model.count("record") > 50 and model.count("pair") > 300
    assert model.count("seq_gap") > 10 and model.count("followup_lost") > 10
    assert model.tally["replaced"] > 10 and model.tally["bad_ns"] > 10


@cocotb.test()
async def random_sources_l2(dut):
    """Random traffic of six masters over Layer 2 against the model."""
    await random_run(dut, 904, "l2", 2000)


@cocotb.test()
async def random_sources_udp(dut):
    """Random traffic of six masters over UDP/IPv4 against the model."""
    await random_run(dut, 905, "udp", 1500)

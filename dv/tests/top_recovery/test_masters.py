"""Several masters behind a switch on the one port of the ordinary clock."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import PS_UNCALIBRATED, now_fs  # noqa: E402
from sqmodel.link import CYCLE_FS  # noqa: E402
from switched import FOLLOW_UP, SYNC, OtherMaster, SwitchedMasters  # noqa: E402
from test_top import (SYNC_CYCLES, drain_events, fault_records, slave_setup,  # noqa: E402
                      write_results)

MASTER_A = 0x001122FFFE334455
MASTER_B = 0x0077EEFFFE8899AA
MASTER_C = 0x00AA55FFFE0C0C0C
NAMES = {MASTER_A: "A", MASTER_B: "B", MASTER_C: "C"}

MASTER_LOSS = 0x70
LOCK_LOST = 0x79
MASTER_CHANGE = 0xB0
SEQ_GAP = 0x21
CAUSE_SYNC_TIMEOUT = 2
CAUSE_MASTER_LOSS = 1 << 1
CAUSE_MASTER_CHANGE = 1 << 2

FOLLOW_UP_WORDS = 60
RUN_CYCLES = 11
# the fiber, the receive path and one poll, and the same behind a frame of another master
RECEIVE_CYCLES = 256
LINE_CYCLES = 512
# A's Sync slot is word 0, its Announce goes out 56 words before it
ANNOUNCE_LEAD = 56
POLL = 64


def low32(identity):
    return identity & 0xFFFFFFFF


def named(order):
    return [f"{NAMES.get(identity, hex(identity))}.{kind}" for kind, identity in order]


def masters_on_switch(seed, others):
    def prepare(env):
        old = env.far[0]
        master = SwitchedMasters(0, env.link, random.Random(seed * 7), env.master_epoch_fs,
                                 transport="l2", link_timer=env.parameters["LINK_TIMER_CYCLES"],
                                 clock_identity=MASTER_A, sync_interval=SYNC_CYCLES,
                                 announce_interval=SYNC_CYCLES, log_announce=-14,
                                 others=others, follow_up_words=FOLLOW_UP_WORDS)
        master.announce_fields = dict(priority1=64)
        master.an.enabled = old.an.enabled
        master.an.restart()
        env.far[0] = master
    return prepare


class Watch:
    """Polls of the parent and the port state, and every event record popped."""

    def __init__(self, env):
        self.env = env
        self.polls = []
        self.records = []

    async def poll(self):
        regs = self.env.regs
        parent = await regs.read("PARENT_ID_LO", 0) | (await regs.read("PARENT_ID_HI", 0) << 32)
        state = await self.env.port_state(0)
        self.polls.append((now_fs(), parent, state))
        return parent, state

    async def until_parent(self, identity, deadline_fs, step=POLL):
        """Sim time of the first poll that reads `identity` as the parent, or None."""
        while now_fs() < deadline_fs:
            await self.env.wait_cycles(step)
            parent, _ = await self.poll()
            if parent == identity:
                return now_fs()
        return None

    async def drain(self):
        records = await drain_events(self.env)
        self.records += records
        return records

    def parents_between(self, start_fs, end_fs):
        return {parent for t, parent, _ in self.polls if start_fs <= t <= end_fs}

    def states(self):
        return sorted({state for _, _, state in self.polls})


def listed(records):
    return [(hex(r["code"]), hex(r["data"])) for r in records]


def finish(env, name, results):
    results.update(simulated_cycles=env.cycles() - env.sim_start,
                   cycles_per_second=env.cycles_per_second())
    write_results(name, results)
    assert not env.failures, "; ".join(env.failures[:10])


async def first_parent(env, watch, results):
    """Link-up to A as the parent, which is the best of the masters."""
    if await watch.until_parent(MASTER_A, now_fs() + 8 * SYNC_CYCLES * CYCLE_FS, step=512) is None:
        last = [(hex(parent), state) for _, parent, state in watch.polls[-4:]]
        raise AssertionError(f"A not the parent within 8 Sync intervals of link-up, "
                             f"(parent, state) polls {last}")
    results["bring_up_events"] = listed(await drain_events(env))


def sync_sfd(master, seq):
    """SFD time of A's Sync `seq`, or None while it has not left."""
    sent = master.sent_syncs.get(seq)
    return sent[0] if sent else None


# Excluded master readmitted

async def exclusion_and_readmission(env, watch, master, c_offset, expected_order):
    """A stops its Syncs and is lost to the Sync timeout, then resumes them with C's
    Sync `c_offset` words after each of its own, and must be readmitted."""
    b, c = master.others
    results = dict(c_sync_offset=c_offset)
    what = f"C's Sync at w + {c_offset}"
    start_fs = now_fs()
    c.sync_offset = c_offset
    master.own_syncs = False
    await env.wait_cycles(2 * POLL)
    last_seq = (master.sync_seq - 1) & 0xFFFF
    last_fs = master.sent_syncs[last_seq][0]

    # a Sync timeout of 2.5 intervals after the last Sync, then one run to B
    deadline_fs = last_fs + (5 * SYNC_CYCLES // 2 + RUN_CYCLES + RECEIVE_CYCLES) * CYCLE_FS
    b_parent_fs = await watch.until_parent(MASTER_B, deadline_fs, step=4 * POLL)
    early = watch.parents_between(start_fs, last_fs + 2 * SYNC_CYCLES * CYCLE_FS) - {MASTER_A}
    if early:
        env.fail(f"{what}: parent {[hex(p) for p in early]} less than 2 Sync intervals after "
                 f"A's last Sync")
    records = await watch.drain()
    losses = [r for r in records if r["code"] == MASTER_LOSS]
    results.update(exclusion_events=listed(records),
                   b_parent_cycles=None if b_parent_fs is None
                   else (b_parent_fs - last_fs) // CYCLE_FS)
    if [(r["data"], r["port"]) for r in losses] != [(CAUSE_SYNC_TIMEOUT, 0)]:
        env.fail(f"{what}: after A stopped its Syncs the log holds master loss records "
                 f"{listed(losses)}, not one with cause {CAUSE_SYNC_TIMEOUT} on port 0")
    if b_parent_fs is None:
        env.fail(f"{what}: B not the parent 2.5 Sync intervals after A's "
                 f"last Sync, log {listed(records)}")
        return results, False

    # A sends again from its next slot w
    resume_seq = master.sync_seq
    master.own_syncs = True
    w_fs = None
    while w_fs is None:
        await env.wait_cycles(POLL)
        w_fs = sync_sfd(master, resume_seq)
    # third pair 2 intervals + 60 cycles after w, then one 11-cycle run, and the line
    bound = 2 * SYNC_CYCLES + FOLLOW_UP_WORDS + RUN_CYCLES + LINE_CYCLES
    a_parent_fs = await watch.until_parent(MASTER_A, w_fs + bound * CYCLE_FS)
    third = next((t for t, kind, identity, seq in master.line if kind == FOLLOW_UP
                  and identity == MASTER_A and seq == (resume_seq + 2) & 0xFFFF), None)
    results.update(w_ns=w_fs // 1_000_000, readmit_bound_cycles=bound,
                   readmitted_cycles=None if a_parent_fs is None
                   else (a_parent_fs - w_fs) // CYCLE_FS,
                   readmitted_after_third_follow_up_cycles=None if None in (a_parent_fs, third)
                   else (a_parent_fs - third) // CYCLE_FS)

    # the stimulus left as intended in the three intervals from w
    await env.wait_cycles(max(0, (w_fs + (2 * SYNC_CYCLES + 2200) * CYCLE_FS - now_fs())
                              // CYCLE_FS))
    orders = [master.order_after(MASTER_A, (resume_seq + k) & 0xFFFF, 2200 * CYCLE_FS)
              for k in range(3)]
    results["line_orders"] = [named(order or []) for order in orders]
    for k, order in enumerate(orders):
        if order != expected_order:
            env.fail(f"{what}: interval {k} from w left as {named(order or [])}, not as "
                     f"{named(expected_order)}")
    if a_parent_fs is None:
        parent, state = await watch.poll()
        env.fail(f"{what}: A not the parent again {bound} cycles after it resumed its Syncs "
                 f"at w, three Sync and Follow_Up pairs and one run; PARENT_ID reads "
                 f"{parent:#018x} ({NAMES.get(parent, '?')}), state {state}")
    records = await watch.drain()
    results["readmission_events"] = listed(records)
    return results, a_parent_fs is not None


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_oc_excluded_master_readmitted(dut):
    # B's and C's Announces 2,600 and 3,500 words after A's Sync slot
    b = OtherMaster(MASTER_B, bytes.fromhex("0077EE8899AA"), priority1=100, sync_offset=2000,
                    announce_offset=2600 + ANNOUNCE_LEAD, sync_seq=0x4000)
    c = OtherMaster(MASTER_C, bytes.fromhex("00AA550C0C0C"), priority1=128, sync_offset=1000,
                    announce_offset=3500 + ANNOUNCE_LEAD, sync_seq=0x8000)
    env, link, bound, divider = await slave_setup(dut, 91, prepare=masters_on_switch(91, [b, c]))
    master = env.far[0]
    watch = Watch(env)
    results = {}
    await first_parent(env, watch, results)

    # the control first, so that the interleaved order starts from A readmitted
    tail = [(SYNC, MASTER_B), (FOLLOW_UP, MASTER_B)]
    phases = [("control", 1000, [(SYNC, MASTER_A), (FOLLOW_UP, MASTER_A),
                                 (SYNC, MASTER_C), (FOLLOW_UP, MASTER_C)] + tail),
              ("interleaved", 20, [(SYNC, MASTER_A), (SYNC, MASTER_C),
                                   (FOLLOW_UP, MASTER_A), (FOLLOW_UP, MASTER_C)] + tail)]
    for name, offset, order in phases:
        results[name], readmitted = await exclusion_and_readmission(env, watch, master, offset,
                                                                    order)
        if not readmitted:
            break

    # only the losses and the re-acquisitions of the scenario
    others = []
    for r in fault_records(watch.records):
        if r["code"] == MASTER_LOSS and r["data"] == CAUSE_SYNC_TIMEOUT:
            continue
        if r["code"] == LOCK_LOST and r["data"] & 0xFF \
                and not r["data"] & ~(0x7 << 8 | CAUSE_MASTER_LOSS | CAUSE_MASTER_CHANGE):
            continue
        others.append(r)
    results["port_states"] = watch.states()
    if others:
        env.fail(f"fault records besides the master losses and the lock losses they cause: "
                 f"{listed(others)}")
    for error in master.errors[:5]:
        env.fail(f"link from the block: {error}")
    finish(env, "oc_excluded_master_readmitted", results)


# No sequence gap across a change of parent

@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_oc_parent_change_no_gap(dut):
    # B announces half a Sync interval after A's Sync slot and never sends a Sync
    b = OtherMaster(MASTER_B, bytes.fromhex("0077EE8899AA"), priority1=32, sync_offset=2000,
                    announce_offset=SYNC_CYCLES // 2 + ANNOUNCE_LEAD, syncing=False,
                    announcing=False)
    env, link, bound, divider = await slave_setup(dut, 92, prepare=masters_on_switch(92, [b]))
    master = env.far[0]
    regs = env.regs
    watch = Watch(env)
    results = {}
    await first_parent(env, watch, results)
    tracking_fs = now_fs()

    # two Syncs of A as the parent, so that the gap check has one to judge from
    seq = master.sync_seq
    while sync_sfd(master, (seq + 1) & 0xFFFF) is None:
        await env.wait_cycles(4 * POLL)
        await watch.poll()
    await watch.drain()

    # B qualifies with its second Announce and its third carries priority1 200
    b.announcing = True
    deadline_fs = now_fs() + 3 * SYNC_CYCLES * CYCLE_FS
    while now_fs() < deadline_fs and len(b.announces) < 2:
        await env.wait_cycles(POLL)
        await watch.poll()
    b.priority1 = 200
    b_parent_fs = await watch.until_parent(MASTER_B, now_fs() + RECEIVE_CYCLES * CYCLE_FS)
    a_parent_fs = await watch.until_parent(MASTER_A, now_fs() + 3 * SYNC_CYCLES // 2 * CYCLE_FS)
    results.update(b_announces=[(seq, t // 1_000_000, p) for seq, (t, p) in
                                sorted(b.announces.items())],
                   b_parent_ns=b_parent_fs and b_parent_fs // 1_000_000,
                   a_parent_ns=a_parent_fs and a_parent_fs // 1_000_000)
    if b_parent_fs is None or a_parent_fs is None:
        raise AssertionError(f"B not the parent after its second Announce, or A not the parent "
                             f"again after B's priority1 200: B parent at {b_parent_fs}, A at "
                             f"{a_parent_fs}, B's Announces {results['b_announces']}")

    # A's Sync n before B's second Announce, n + 1 while B is the parent, n + 2 after
    second_fs = sorted(t for t, _ in b.announces.values())[1]
    n_fs, n = max((t, s) for s, (t, _) in master.sent_syncs.items() if t < second_fs)
    n2 = (n + 2) & 0xFFFF
    while sync_sfd(master, n2) is None:
        await env.wait_cycles(4 * POLL)
        await watch.poll()
    await env.wait_cycles(RECEIVE_CYCLES)
    await watch.poll()
    n1_fs = master.sent_syncs[(n + 1) & 0xFFFF][0]
    n2_fs = master.sent_syncs[n2][0]
    results.update(n=n, sync_ns=[n_fs // 1_000_000, n1_fs // 1_000_000, n2_fs // 1_000_000])
    arrived_fs = n1_fs + RECEIVE_CYCLES * CYCLE_FS
    seen_b = [t for t, parent, _ in watch.polls if parent == MASTER_B]
    if not b_parent_fs < n1_fs or not seen_b or seen_b[-1] < arrived_fs \
            or watch.parents_between(b_parent_fs, arrived_fs) != {MASTER_B}:
        env.fail(f"A's Sync n + 1 left at {n1_fs // 1_000_000} ns, not inside the time B was "
                 f"seen as the parent ({b_parent_fs // 1_000_000} to "
                 f"{seen_b[-1] // 1_000_000 if seen_b else None} ns)")
    if not a_parent_fs < n2_fs:
        env.fail(f"A's Sync n + 2 left at {n2_fs // 1_000_000} ns, before A was seen as the "
                 f"parent again at {a_parent_fs // 1_000_000} ns")

    records = await watch.drain()
    results["change_events"] = listed(records)
    changes = [r["data"] for r in records if r["code"] == MASTER_CHANGE]
    losses = [r for r in records if r["code"] == LOCK_LOST]
    if changes != [low32(MASTER_B), low32(MASTER_A)]:
        env.fail(f"master change records {[hex(d) for d in changes]}, not B then A")
    if len(losses) != 2 or any(not r["data"] & CAUSE_MASTER_CHANGE for r in losses):
        env.fail(f"lock-lost records {listed(losses)}, not two with cause bit 2")
    states = {state for t, _, state in watch.polls if t >= tracking_fs}
    if states != {PS_UNCALIBRATED}:
        env.fail(f"port states {sorted(states)} while the parent changed, not UNCALIBRATED only")

    # A's Sync n + 2 is the first after the parent changed and is not judged
    gaps = [r for r in records if r["code"] == SEQ_GAP]
    count = await regs.read("CNT_SEQ_GAP", 0)
    results.update(seq_gap_records=listed(gaps), seq_gaps=count)
    if gaps or count:
        env.fail(f"A's Sync n + 2 ({n2}) after the parent changed back was judged: sequence "
                 f"gap records {listed(gaps)}, CNT_SEQ_GAP {count}")
    others = [r for r in fault_records(records) if r["code"] not in (LOCK_LOST, SEQ_GAP)]
    if others:
        env.fail(f"fault records besides the lock losses of the two changes: {listed(others)}")

    # the check is alive: A leaves n + 3 out
    before = count
    master.skip_sequence()
    expected, received = (n2 + 1) & 0xFFFF, (n2 + 2) & 0xFFFF
    while sync_sfd(master, received) is None:
        await env.wait_cycles(4 * POLL)
        await watch.poll()
    await env.wait_cycles(RECEIVE_CYCLES)
    records = await watch.drain()
    gaps = [r for r in records if r["code"] == SEQ_GAP]
    count = await regs.read("CNT_SEQ_GAP", 0)
    results.update(control_events=listed(records), control_seq_gaps=count)
    # CNT_SEQ_GAP reads 1 when the judgement above held
    if [(r["data"], r["port"]) for r in gaps] != [((expected << 16) | received, 0)] \
            or count != before + 1:
        env.fail(f"A skipped sequenceId {expected}: sequence gap records {listed(gaps)} and "
                 f"CNT_SEQ_GAP {count}, expected one record {(expected << 16) | received:#010x} "
                 f"and {before + 1}")
    others = [r for r in fault_records(records) if r["code"] != SEQ_GAP]
    if others:
        env.fail(f"fault records besides the sequence gap: {listed(others)}")
    for error in master.errors[:5]:
        env.fail(f"link from the block: {error}")
    finish(env, "oc_parent_change_no_gap", results)


# Delay_Resp wait across a change of parent

DELAY_RESP_LOST = 0x23


def delay_req_sfd(master, seq):
    """SFD time of the block's Delay_Req `seq` at the master, or None while it has not come."""
    return next((sfd for s, sfd, _, _ in master.delay_reqs if s == seq), None)


def follow_up_sfd(master, identity, seq):
    return next((t for t, kind, ident, s in master.line
                 if kind == FOLLOW_UP and ident == identity and s == seq), None)


async def wait_for(env, watch, ready, cycles):
    """The first value of ready() that is not None, polling for at most `cycles`."""
    deadline_fs = now_fs() + cycles * CYCLE_FS
    value = ready()
    while value is None and now_fs() < deadline_fs:
        await env.wait_cycles(4 * POLL)
        await watch.poll()
        value = ready()
    return value


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_oc_parent_change_delay_resp_wait(dut):
    # B announces half a Sync interval after A's Sync slot, its Syncs go 3000 words after A's
    b = OtherMaster(MASTER_B, bytes.fromhex("0077EE8899AA"), priority1=32, sync_offset=3000,
                    announce_offset=SYNC_CYCLES // 2 + ANNOUNCE_LEAD, syncing=False,
                    announcing=False)
    env, link, bound, divider = await slave_setup(dut, 93, prepare=masters_on_switch(93, [b]))
    master = env.far[0]
    watch = Watch(env)
    results = {}
    await first_parent(env, watch, results)

    # A holds back its answer to the Delay_Req after its last Sync before B's second Announce
    b.announcing = True
    if await wait_for(env, watch, lambda: b.announces.get(0), 2 * SYNC_CYCLES) is None:
        raise AssertionError("B sent no Announce within 2 Sync intervals")
    master.holding.add(MASTER_A)
    first_announce_fs = b.announces[0][0]
    b_parent_fs = await watch.until_parent(
        MASTER_B, first_announce_fs + (SYNC_CYCLES + LINE_CYCLES) * CYCLE_FS)
    if b_parent_fs is None:
        raise AssertionError(f"B not the parent one Announce interval and {LINE_CYCLES} cycles "
                             f"after its first Announce, B's Announces {sorted(b.announces)}")

    # A's answer goes out late, after B became the parent, and B starts its Syncs
    release_fs = now_fs()
    held = master.release_held(MASTER_A)
    b.syncing = True
    b_first = b.sync_seq
    if len(held) != 1 or delay_req_sfd(master, held[0]) > b_parent_fs:
        raise AssertionError(f"A held answers to Delay_Reqs {held}, not to one Delay_Req "
                             f"before B became the parent at {b_parent_fs // 1_000_000} ns")
    k = held[0]
    results.update(b_parent_ns=b_parent_fs // 1_000_000, held_delay_req=k,
                   held_delay_req_ns=delay_req_sfd(master, k) // 1_000_000)

    # B's first two pairs as the parent start Delay_Reqs k + 1 and k + 2
    follow_fs, request_fs = [], []
    for pair in range(2):
        seq = (k + 1 + pair) & 0xFFFF
        follow = await wait_for(env, watch,
                                lambda: follow_up_sfd(master, MASTER_B, (b_first + pair) & 0xFFFF),
                                2 * SYNC_CYCLES)
        request = await wait_for(env, watch, lambda: delay_req_sfd(master, seq), SYNC_CYCLES)
        if follow is None or request is None or request < follow:
            raise AssertionError(f"B's Follow_Up {b_first + pair} at {follow} fs and Delay_Req "
                                 f"{seq} at {request} fs, not the Delay_Req after the Follow_Up")
        follow_fs.append(follow)
        request_fs.append(request)
    await env.wait_cycles(RECEIVE_CYCLES)
    late_fs = master.late_answers.get((MASTER_A, k))
    results.update(late_answer_released_ns=release_fs // 1_000_000,
                   late_answer_ns=late_fs and late_fs // 1_000_000,
                   b_follow_up_ns=[t // 1_000_000 for t in follow_fs],
                   delay_req_ns=[t // 1_000_000 for t in request_fs])
    # the answer is released once PARENT_ID reads B, and its SFD time is on the master's side
    if late_fs is None or not late_fs < request_fs[0]:
        env.fail(f"A's late answer to Delay_Req {k}, released at {release_fs} fs, left at "
                 f"{late_fs} fs, not before Delay_Req {k + 1} at {request_fs[0]} fs")
    if watch.parents_between(b_parent_fs, now_fs()) != {MASTER_B}:
        env.fail(f"parents {[hex(p) for p in watch.parents_between(b_parent_fs, now_fs())]} "
                 f"after B became the parent, not B only")

    records = await watch.drain()
    results["change_events"] = listed(records)
    changes = [r["data"] for r in records if r["code"] == MASTER_CHANGE]
    losses = [r for r in records if r["code"] == LOCK_LOST]
    if changes != [low32(MASTER_B)]:
        env.fail(f"master change records {[hex(d) for d in changes]}, not one to B")
    if len(losses) != 1 or not losses[0]["data"] & CAUSE_MASTER_CHANGE:
        env.fail(f"lock-lost records {listed(losses)}, not one with cause bit 2")
    lost = [r for r in records if r["code"] == DELAY_RESP_LOST]
    if lost:
        env.fail(f"B's first Delay_Req {k + 1} reported A's Delay_Req {k} lost after the parent "
                 f"changed: Delay_Resp lost records {listed(lost)}")
    others = [r for r in fault_records(records) if r["code"] not in (LOCK_LOST, DELAY_RESP_LOST)]
    if others:
        env.fail(f"fault records besides the lock loss of the change: {listed(others)}")

    # the check is alive: B leaves k + 3 unanswered and k + 4 reports it lost
    master.holding.add(MASTER_B)
    unanswered, next_seq = (k + 3) & 0xFFFF, (k + 4) & 0xFFFF
    await wait_for(env, watch, lambda: delay_req_sfd(master, unanswered), 2 * SYNC_CYCLES)
    dropped = master.release_held(MASTER_B, drop=True)
    if await wait_for(env, watch, lambda: delay_req_sfd(master, next_seq), 2 * SYNC_CYCLES) \
            is None or dropped != [unanswered]:
        raise AssertionError(f"B dropped its answers to {dropped}, not to {unanswered}, or "
                             f"Delay_Req {next_seq} never came")
    await env.wait_cycles(RECEIVE_CYCLES)
    records = await watch.drain()
    lost = [r for r in records if r["code"] == DELAY_RESP_LOST]
    results.update(control_events=listed(records))
    if [r["port"] for r in lost] != [0]:
        env.fail(f"B left Delay_Req {unanswered} unanswered: Delay_Resp lost records "
                 f"{listed(lost)}, not one on port 0 at Delay_Req {next_seq}")
    others = [r for r in fault_records(records) if r["code"] != DELAY_RESP_LOST]
    if others:
        env.fail(f"fault records besides the Delay_Resp lost: {listed(others)}")
    for error in master.errors[:5]:
        env.fail(f"link from the block: {error}")
    finish(env, "oc_parent_change_delay_resp_wait", results)

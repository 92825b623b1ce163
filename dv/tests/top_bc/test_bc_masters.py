"""Boundary clock with several masters on one port: readmission of an excluded master."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_recovery"))

from bcenv import (CYCLE_FS, FRAC, NS_PER_SEC, PS_MASTER, PS_SLAVE, PS_UNCALIBRATED,  # noqa: E402
                   SYNC_CYCLES, drain_events, lock_link, parent_of, program_port, second_link,
                   state_of, write_results)
from env import Env, now_fs  # noqa: E402
from switched import FOLLOW_UP, SYNC, OtherMaster, SwitchedMasters  # noqa: E402

MASTER_A = 0x001122FFFE334455
MASTER_B = 0x001122FFFE990001
MASTER_C = 0x0077EEFFFE8899AA
MASTER_LOSS = 0x70
MASTER_CHANGE = 0xB0
CAUSE_SYNC_TIMEOUT = 2
STATE_NAMES = {1: "INITIALIZING", 2: "FAULTY", 3: "DISABLED", 4: "LISTENING", 5: "PRE_MASTER",
               6: "MASTER", 7: "PASSIVE", 8: "UNCALIBRATED", 9: "SLAVE"}
PS_PASSIVE = 7
TRACKING = (PS_UNCALIBRATED, PS_SLAVE)

# The masters announce once per Sync interval, and the block's announce interval is set to
# the same 4,096 cycles, so that the listening timeout and PRE_MASTER of port 0 take five
# Sync intervals rather than twenty.
ANNOUNCE_CYCLES = SYNC_CYCLES
LOG_INTERVAL = -14
FOLLOW_UP_CYCLES = 60
FOLLOW_UP_LAG = 20
# a Follow_Up is 60 octets and FCS after its SFD
FOLLOW_UP_TAIL_CYCLES = 32
# Receive path from the last octet at the port to PORT_STATUS: PCS 3, MAC RX 2 held-back
# words, the ref side 5 after the FIFO head, the parser 2 and the pair 1 cycle later, and a
# decision within 2 runs and 8 cycles (36). We allow 15 more for the SerDes word and the
# clock-crossing FIFO, whose latency is not specified.
READMIT_CYCLES = 3 + 2 + 5 + 2 + 1 + 36 + 15


def masters_env(dut, seed):
    """A (priority1 64) and C (128) behind a switch on port 0, B (100) on port 1."""
    env = Env(dut, role=["slave", "slave"], num_ports=2, seed=seed,
              link=[lock_link(), second_link()])
    c = OtherMaster(MASTER_C, bytes.fromhex("001122334466"), priority1=128,
                    sync_offset=FOLLOW_UP_LAG)
    first = SwitchedMasters(0, env.links[0], random.Random(seed * 7), env.master_epoch_fs,
                            transport="l2", link_timer=env.parameters["LINK_TIMER_CYCLES"],
                            clock_identity=MASTER_A, sync_interval=SYNC_CYCLES,
                            announce_interval=ANNOUNCE_CYCLES, log_announce=LOG_INTERVAL,
                            others=[c], follow_up_words=FOLLOW_UP_CYCLES)
    first.announce_fields = dict(priority1=64)
    second = env.far[1]
    second.clock_identity = MASTER_B
    second.announce_interval = ANNOUNCE_CYCLES
    second.log_announce = LOG_INTERVAL
    second.announce_fields = dict(priority1=100)
    env.far[0] = first
    for far in env.far:
        far.an.enabled = env.an
        far.an.restart()
    return env, first, second


def name_of(state):
    return STATE_NAMES.get(state, str(state))


async def snapshot(env):
    """Port states, recovery port and the parent of each port, with a time of day read."""
    await env.read_tod()
    state = await state_of(env)
    state["parents"] = [await parent_of(env, port) for port in range(2)]
    state["cycle"] = env.cycles()
    return state


def describe(state):
    ports = ", ".join(f"port {port} {name_of(s)} on {parent:#x}"
                      for port, (s, parent) in enumerate(zip(state["ports"], state["parents"])))
    recovery = state["recovery"] if state["recovery_valid"] else "none"
    return f"{ports}, recovery port {recovery}"


async def poll(env, done, limit, step=512):
    """Snapshots every `step` cycles until done(state) or `limit` cycles. Returns (state
    or None, the states seen)."""
    start = env.cycles()
    seen = []
    while env.cycles() - start < limit:
        await env.wait_cycles(step)
        state = await snapshot(env)
        if not seen or seen[-1][1:] != (state["ports"], state["recovery"]):
            seen.append((state["cycle"], state["ports"], state["recovery"]))
        if done(state):
            return state, seen
    return None, seen


def tracks(port, parent):
    return lambda s: s["recovery_valid"] and s["recovery"] == port and \
        s["ports"][port] in TRACKING and s["parents"][port] == parent


def syncs_of(master, identity, since_fs):
    return sorted((t, seq) for t, kind, ident, seq in master.line
                  if kind == SYNC and ident == identity and t >= since_fs)


def rounds_since(master, since_fs):
    """Per Sync of A since since_fs, the SFD times of A.Sync, C.Sync, A.Follow_Up and
    C.Follow_Up, where C's Sync is the first after A's. A time not yet on the line is None."""
    times = {(kind, ident, seq): t for t, kind, ident, seq in master.line}
    others = syncs_of(master, MASTER_C, since_fs)
    rounds = []
    for a_sync, seq in syncs_of(master, master.clock_identity, since_fs):
        other = next(((t, s) for t, s in others if t > a_sync), None)
        rounds.append(dict(seq=seq, a_sync=a_sync, c_sync=other and other[0],
                           a_follow_up=times.get((FOLLOW_UP, master.clock_identity, seq)),
                           c_follow_up=other and times.get((FOLLOW_UP, MASTER_C,
                                                            other[1]))))
    return rounds


def check_rounds(env, rounds, what):
    """Every complete round went out as A.Sync, C.Sync, A.Follow_Up, C.Follow_Up, each
    Follow_Up at least 60 cycles after its Sync, one round per Sync interval."""
    complete = [r for r in rounds if None not in r.values()]
    if len(complete) < 3:
        env.fail(f"{what}: {len(complete)} complete rounds on the line, the scenario needs 3")
    for r in complete:
        order = [r["a_sync"], r["c_sync"], r["a_follow_up"], r["c_follow_up"]]
        if order != sorted(order) or len(set(order)) < 4:
            env.fail(f"{what}: round of A's Sync seq {r['seq']} left in the order (SFD fs) "
                     f"A.Sync {order[0]}, C.Sync {order[1]}, A.Follow_Up {order[2]}, "
                     f"C.Follow_Up {order[3]}")
        if r["a_follow_up"] - r["a_sync"] < FOLLOW_UP_CYCLES * CYCLE_FS or \
                r["c_follow_up"] - r["c_sync"] < FOLLOW_UP_CYCLES * CYCLE_FS:
            env.fail(f"{what}: a Follow_Up of the round of A's Sync seq {r['seq']} left less "
                     f"than {FOLLOW_UP_CYCLES} cycles after its Sync")
        if r["c_sync"] - r["a_sync"] > SYNC_CYCLES * CYCLE_FS // 4:
            env.fail(f"{what}: C's Sync {(r['c_sync'] - r['a_sync']) / CYCLE_FS:.0f} cycles "
                     f"after A's Sync seq {r['seq']}")
    for a, b in zip(rounds, rounds[1:]):
        gap = (b["a_sync"] - a["a_sync"]) / CYCLE_FS
        if abs(gap - SYNC_CYCLES) > 64:
            env.fail(f"{what}: A's Syncs seq {a['seq']} and {b['seq']} {gap:.0f} cycles apart")
    return len(complete)


def check_tod_forward(env, first_read):
    """The time of day never ran backwards over the reads since first_read.

    Steps are whole cycles and the trim stays at zero, so a read that falls 8 ns or more
    behind the count of edges since the read before is a backward step.
    """
    reads = env.tod_reads[first_read:]
    steps = []
    for (c0, t0, _), (c1, t1, _) in zip(reads, reads[1:]):
        moved = (t1.sec - t0.sec) * NS_PER_SEC + t1.ns - t0.ns + (t1.frac - t0.frac) / FRAC \
            - 16 * (c1 - c0)
        if moved <= -8:
            steps.append((c0, c1, round(moved, 3)))
    gaps = [c1 - c0 for (c0, _, _), (c1, _, _) in zip(reads, reads[1:])]
    if len(reads) < 2 or max(gaps) > 2 * SYNC_CYCLES:
        env.fail(f"time of day read {len(reads)} times, largest gap {max(gaps, default=0)} "
                 f"cycles, so it was not watched through the test")
    for c0, c1, moved in steps[:4]:
        env.fail(f"time of day moved {moved} ns against the edge count between cycles {c0} "
                 f"and {c1}")
    return dict(reads=len(reads), largest_gap_cycles=max(gaps, default=0), backward=steps[:4])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_bc_excluded_master_readmitted(dut):
    """A, lost to the Sync receipt timeout on port 0, is readmitted while port 0 is MASTER
    and C interleaves its Syncs and Follow_Ups with A's."""
    env, first, _ = masters_env(dut, 97)
    results = {}
    await env.start()
    first_read = len(env.tod_reads)
    await env.read_tod()
    for port in range(2):
        await program_port(env, port, link=env.links[port])
    await env.regs.write("ANNOUNCE_INTERVAL", ANNOUNCE_CYCLES)
    await env.regs.update("LOG_INTERVALS", LOG_ANNOUNCE=LOG_INTERVAL & 0xFF)
    await env.commit()
    env.connect(0)
    env.connect(1)

    # recovery from A on port 0
    state, seen = await poll(env, tracks(0, MASTER_A), 12 * SYNC_CYCLES)
    results["to_a"] = seen
    if state is None:
        raise AssertionError(f"port 0 not tracking A within 12 Sync intervals of link-up: {seen}")
    await drain_events(env)

    # A holds its Syncs and keeps announcing, so the Sync receipt timeout excludes it
    first.own_syncs = False
    last_sync = syncs_of(first, MASTER_A, 0)[-1][0]
    state, seen = await poll(env, tracks(1, MASTER_B), 4 * SYNC_CYCLES)
    results["to_b"] = seen
    if state is None:
        raise AssertionError(f"no failover to B on port 1 within 4 Sync intervals of A's hold: "
                             f"{seen}")
    lost_cycle = state["cycle"]
    results["failover_seen_after_last_sync_cycles"] = (now_fs() - last_sync) // CYCLE_FS
    records = await drain_events(env)
    results["loss_events"] = [(hex(r["code"]), r["port"], hex(r["data"])) for r in records]
    losses = [r for r in records if r["code"] == MASTER_LOSS]
    if [(r["port"], r["data"]) for r in losses] != [(0, CAUSE_SYNC_TIMEOUT)]:
        env.fail(f"master loss records (port, cause) {[(r['port'], r['data']) for r in losses]}, "
                 f"expected one on port 0 with cause {CAUSE_SYNC_TIMEOUT}")

    # Port 0 decides M3, because B beats C on priority1 and not by topology, so it goes to
    # MASTER after the listening timeout and stepsRemoved + 1 intervals of PRE_MASTER. Our
    # stepsRemoved is B's 0 plus one, each of the two runs decides within 36 cycles, and
    # the polls add one step and the reads of a snapshot.
    timeout = await env.regs.field("LOG_INTERVALS", "ANNOUNCE_TIMEOUT")
    steps_removed = 1
    master_limit = (timeout + steps_removed + 1) * ANNOUNCE_CYCLES + 2 * 36 + 1024 + 64
    state, seen = await poll(env, lambda s: s["ports"][0] in (PS_MASTER, PS_PASSIVE),
                             master_limit, step=1024)
    results["to_master"] = seen
    if state is None or state["ports"][0] != PS_MASTER:
        got = describe(state) if state else f"states {seen[-3:]}"
        raise AssertionError(f"port 0 not MASTER within {master_limit} cycles of the failover, "
                             f"the decision M3 gives MASTER: {got}")
    if not tracks(1, MASTER_B)(state):
        env.fail(f"recovery moved off B while A was excluded: {describe(state)}")
    results["master_after_loss_cycles"] = state["cycle"] - lost_cycle

    # A resumes its Syncs on its grid, C's Syncs and Follow_Ups 20 cycles behind A's
    resumed_fs = now_fs()
    first.own_syncs = True
    while len(syncs_of(first, MASTER_A, resumed_fs)) < 3:
        step = 512
        rounds = rounds_since(first, resumed_fs)
        if len(rounds) == 2:
            due = (rounds[1]["a_sync"] + SYNC_CYCLES * CYCLE_FS - now_fs()) // CYCLE_FS
            step = max(8, min(step, due - 256))
        await env.wait_cycles(step)
        if step > 8:
            await env.read_tod()

    # two pairs are not enough
    state = await snapshot(env)
    results["after_two_pairs"] = describe(state)
    if state["ports"][0] != PS_MASTER or not tracks(1, MASTER_B)(state):
        env.fail(f"at A's third Sync after two pairs: {describe(state)}, expected port 0 MASTER "
                 f"and the recovery on B")

    # the third pair readmits A, and A wins against B
    while rounds_since(first, resumed_fs)[2]["a_follow_up"] is None:
        await env.wait_cycles(4)
    # last octet of the third Follow_Up at the port, then the receive path and the decision
    follow_up = rounds_since(first, resumed_fs)[2]["a_follow_up"]
    arrival_fs = follow_up + FOLLOW_UP_TAIL_CYCLES * CYCLE_FS + first.to_block_fs()
    deadline = env.cycles() + -(-(arrival_fs - now_fs()) // CYCLE_FS) + READMIT_CYCLES
    port0 = await env.port_state(0)
    while port0 not in TRACKING and env.cycles() < deadline:
        port0 = await env.port_state(0)
    seen_cycle = env.apb.setup_cycle
    results.update(readmit_deadline_cycle=deadline, readmit_seen_cycle=seen_cycle,
                   readmit_margin_cycles=deadline - seen_cycle)
    if port0 not in TRACKING:
        _, seen = await poll(env, lambda s: False, 4 * SYNC_CYCLES, step=1024)
        state = await snapshot(env)
        pairs = sum(1 for r in rounds_since(first, resumed_fs) if r["a_follow_up"] is not None)
        env.fail(f"A not readmitted: port 0 still {name_of(port0)} {READMIT_CYCLES} cycles after "
                 f"A's third Follow_Up reached it, and after {pairs} Follow_Ups of A: "
                 f"{describe(state)}")
    else:
        state = await snapshot(env)
        if not tracks(0, MASTER_A)(state) or state["ports"][1] in TRACKING:
            env.fail(f"after the readmission {describe(state)}, expected port 0 on A")
        records = await drain_events(env)
        results["return_events"] = [(hex(r["code"]), r["port"], hex(r["data"])) for r in records]
        if not any(r["code"] == MASTER_CHANGE and r["port"] == 0 and
                   r["data"] == MASTER_A & 0xFFFFFFFF for r in records):
            env.fail(f"no master change record (0xB0) for A on port 0: {results['return_events']}")
    results["readmitted"] = describe(state)

    # the stimulus and the time of day over the whole test
    rounds = rounds_since(first, resumed_fs)
    results["rounds"] = check_rounds(env, rounds, "port 0 line after A resumed")
    results["tod"] = check_tod_forward(env, first_read)
    results.update(simulated_cycles=env.cycles() - env.sim_start,
                   cycles_per_second=env.cycles_per_second())
    write_results("bc_excluded_master_readmitted", results)
    assert not env.failures, "; ".join(env.failures[:10])

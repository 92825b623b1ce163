"""Slave side with a second master on the port: the parent's pairs, events and reports."""

import cocotb

from ptp_tb import NS_PER_SEC, random_ts
from sqmodel import ptp
from test_ptp_engine import DELAY_REQ_DELAY, MASK64, PS_SLAVE, SYNC_INTERVAL, Env


class Source:
    """One master on the wire with its own sequenceIds."""

    def __init__(self, env, identity):
        self.env = env
        self.identity = identity
        self.seq = env.rng.randrange(1 << 16)

    def sync(self, correction=0):
        return self.env.message(ptp.SYNC, sequence_id=self.seq, source=self.identity,
                                flags=0x0200, correction=correction)

    def follow_up(self, t1, correction=0):
        return self.env.message(ptp.FOLLOW_UP, sequence_id=self.seq, source=self.identity,
                                correction=correction, timestamp=t1)


def random_t1(rng):
    return (rng.randrange(1 << 48), rng.randrange(NS_PER_SEC))


async def interleaved_round(env, parent, other, order):
    """One Sync and Follow_Up of each master in the given line order; returns the parent's record."""
    rng = env.rng
    t2 = random_ts(rng)
    epoch = rng.randrange(16)
    t1 = random_t1(rng)
    sync_correction = rng.randrange(-(1 << 30), 1 << 30)
    fu_correction = rng.randrange(1 << 16)
    frames = {
        "parent_sync": (parent.sync(sync_correction), t2, epoch),
        "parent_fu": (parent.follow_up(t1, fu_correction), None, 0),
        "other_sync": (other.sync(rng.randrange(1 << 20)), None, rng.randrange(16)),
        "other_fu": (other.follow_up(random_t1(rng), rng.randrange(1 << 16)), None, 0),
    }
    for name in order:
        message, ts, frame_epoch = frames[name]
        await env.send(message, ts=ts, epoch=frame_epoch)
    parent.seq = (parent.seq + 1) & 0xFFFF
    other.seq = (other.seq + 1) & 0xFFFF
    return {"kind": 0, "master_ts": (t1[0] << 30) | t1[1], "slave_ts": t2, "epoch": epoch,
            "correction": (sync_correction + fu_correction) & MASK64}


@cocotb.test()
async def interleaved_masters(dut):
    """A second master's Sync between the parent's Sync and Follow_Up leaves the parent's pair whole."""
    env = Env(dut, 808)
    parent_id = env.rng.randrange(1 << 80)
    other_id = env.rng.randrange(1 << 80)
    await env.start("l2", PS_SLAVE, parent_id)
    parent = Source(env, parent_id)
    other = Source(env, other_id)

    # the other master's Sync, or its whole pair, between the parent's Sync and Follow_Up
    orders = [
        ("parent_sync", "other_sync", "parent_fu", "other_fu"),
        ("parent_sync", "other_sync", "other_fu", "parent_fu"),
        ("other_sync", "parent_sync", "other_fu", "parent_fu"),
    ]
    expected = []
    rounds = 12
    for index in range(rounds):
        expected.append(await interleaved_round(env, parent, other, orders[index % len(orders)]))
        await env.wait(DELAY_REQ_DELAY + 80)

    got = [{k: x[k] for k in ("kind", "master_ts", "slave_ts", "epoch", "correction")}
           for x in env.out.xr]
    assert got == expected, f"records\n{got}\nexpected\n{expected}"
    assert not env.out.events or all(e[0] == "delay_resp_lost" for e in env.out.events), \
        env.out.events
    counts = env.counters()
    assert counts["followup_lost"] == 0 and counts["seq_gap"] == 0, counts
    assert len(env.built(ptp.DELAY_REQ)) == rounds

    # port selection hears every Sync and every pair with its sender
    assert sorted(env.out.seen) == sorted([parent_id, other_id] * rounds)
    assert sorted(env.out.pairs) == sorted([parent_id, other_id] * rounds), \
        f"{env.out.pairs.count(parent_id)} parent pairs, {env.out.pairs.count(other_id)} others"

    # a parent Sync whose Follow_Up never comes is lost at the parent's next Sync only
    env.out.events.clear()
    lost_seq = parent.seq
    await env.send(parent.sync())
    parent.seq = (parent.seq + 1) & 0xFFFF
    for _ in range(2):
        await env.send(other.sync())
        await env.send(other.follow_up(random_t1(env.rng)))
        other.seq = (other.seq + 1) & 0xFFFF
    assert not [e for e in env.out.events if e[0] == "followup_lost"], env.out.events
    expected.append(await interleaved_round(
        env, parent, other, ("parent_sync", "other_sync", "parent_fu", "other_fu")))
    await env.wait(DELAY_REQ_DELAY + 80)
    lost = [e for e in env.out.events if e[0] == "followup_lost"]
    assert [e[2] for e in lost] == [lost_seq], lost

    # the other master's lone Sync is no lost Follow_Up, and the parent's timeout still is
    env.out.events.clear()
    await env.send(other.sync())
    other.seq = (other.seq + 1) & 0xFFFF
    await env.wait(SYNC_INTERVAL + 50)
    assert not [e for e in env.out.events if e[0] == "followup_lost"], env.out.events
    timed_out = parent.seq
    await env.send(parent.sync())
    parent.seq = (parent.seq + 1) & 0xFFFF
    await env.send(other.sync())
    await env.send(other.follow_up(random_t1(env.rng)))
    other.seq = (other.seq + 1) & 0xFFFF
    await env.wait(SYNC_INTERVAL + 50)
    lost = [e for e in env.out.events if e[0] == "followup_lost"]
    assert [e[2] for e in lost] == [timed_out], lost

    # a gap in the parent's sequence is found across the other master's Syncs
    env.out.events.clear()
    parent.seq = (parent.seq + 1) & 0xFFFF
    gap_expected = (((parent.seq - 1) & 0xFFFF) << 16) | parent.seq
    expected.append(await interleaved_round(
        env, parent, other, ("parent_sync", "other_sync", "parent_fu", "other_fu")))
    await env.wait(DELAY_REQ_DELAY + 80)
    gaps = [e for e in env.out.events if e[0] == "seq_gap"]
    assert [e[2] for e in gaps] == [gap_expected], gaps

    got = [{k: x[k] for k in ("kind", "master_ts", "slave_ts", "epoch", "correction")}
           for x in env.out.xr]
    assert got == expected, f"records\n{got}\nexpected\n{expected}"
    counts = env.counters()
    assert counts["followup_lost"] == 2 and counts["seq_gap"] == 1, counts

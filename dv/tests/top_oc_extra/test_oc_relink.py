"""Re-links of the ordinary clock slave with a new bit-slide before any new delay exchange."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, PS_SLAVE, PS_UNCALIBRATED, STAGES, STAGE_LOCKED, now_fs  # noqa: E402
from sqmodel import ptp  # noqa: E402
from sqmodel.link import CYCLE_FS, LANE_FS, MasterEnd  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, Timestamp  # noqa: E402
from test_top import (SYNC_CYCLES, cold_lock, drain_events, lock_link, near_second,  # noqa: E402
                      program_port, write_results)

FORWARD_SET = 0x90
POLL = 512
# After a re-link the port goes to UNCALIBRATED on the master's second Announce. The
# master's Syncs are then sent half an interval away from its Announces, so no Sync
# arrives close to that change of state and the first Sync seen in UNCALIBRATED comes
# well before the Delay_Req it starts.
RELINK_SYNC_LAG = SYNC_CYCLES // 2


class SplitCorrectionMaster(MasterEnd):
    """A master whose t1 is spread over a positive Sync and a negative Follow_Up correction.

    The Follow_Up timestamp is t1 rounded up past `bias_subns`, and its correctionField
    brings the sum back to t1, so it is always negative. With `sync_lag_words` set, a
    restarted schedule sends its first Sync that many words after its first Announce.
    """

    def __init__(self, *args, sync_correction=0, bias_subns=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.sync_correction = sync_correction
        self.bias_subns = bias_subns
        self.follow_up_corrections = []
        self.sync_lag_words = None
        self.response_planes = []

    def on_word(self, m):
        restart = self.running and self.next_announce is None
        super().on_word(m)
        if restart and self.sync_lag_words is not None:
            self.next_sync = self.next_announce + self.sync_lag_words

    def _header(self, msg_type, seq, **extra):
        msg = super()._header(msg_type, seq, **extra)
        if msg_type == ptp.SYNC:
            msg.correction = self.sync_correction
        return msg

    def send(self, msg, tag=None, release_fs=None):
        if msg.msg_type == ptp.FOLLOW_UP:
            t1 = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC + msg.correction
            shown = Timestamp.from_subns(t1 + self.bias_subns)
            msg.timestamp = (shown.sec, shown.ns)
            msg.correction = t1 - (shown.sec * NS_PER_SEC + shown.ns) * FRAC - self.sync_correction
            self.follow_up_corrections.append(msg.correction)
        elif msg.msg_type == ptp.DELAY_RESP:
            tag = ("delay_resp", msg.sequence_id)
        super().send(msg, tag, release_fs)

    def on_sfd(self, m, lane, tag):
        super().on_sfd(m, lane, tag)
        if tag and tag[0] == "delay_resp":
            self.response_planes.append((tag[1], self.word_time_fs(m) + lane * LANE_FS))


async def setup(dut, seed):
    link = lock_link()
    # the master's seconds roll over during the first re-link
    env = Env(dut, role="slave", seed=seed, link=link, epoch_fs=near_second(3))
    old = env.far[0]
    master = SplitCorrectionMaster(0, link, random.Random(seed * 7), env.master_epoch_fs,
                                    transport="l2", link_timer=env.parameters["LINK_TIMER_CYCLES"],
                                    clock_identity=old.clock_identity,
                                    sync_interval=env.parameters["SYNC_INTERVAL_RESET"],
                                    announce_interval=env.parameters["ANNOUNCE_INTERVAL_RESET"],
                                    sync_correction=round(2.5 * FRAC), bias_subns=7 * FRAC)
    master.an.enabled = env.an
    master.an.restart()
    env.far[0] = master
    await env.start()
    env.dac_range = dict(main=(0x2000, 0xE000), helper=(0x2000, 0xE000))
    await program_port(env)
    await env.regs.update("MAIN_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.regs.update("HELPER_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.commit()
    bound = sum([await env.regs.read(name) for name in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    return env, link, master, bound


def grid_phase_ps(env, count=1024):
    last = len(env.clock.edges)
    errors = env.edge_errors_ps(max(0, last - count), last)
    return sum(errors) / len(errors)


def true_delay(link):
    return link.tx_peer + link.fiber_ms_subns + link.rx_local


async def accuracy(env, link, intervals, what, results):
    """PPS mean error and DELAY over a locked stretch."""
    start = now_fs()
    await env.wait_cycles(intervals * SYNC_CYCLES)
    errors = env.pps_errors_ps(since_fs=start)
    mean = sum(errors) / len(errors)
    delay = await env.regs.read64("DELAY_LO", "DELAY_HI", 0)
    results.update(pps_mean_ps=mean, pps_edges=len(errors), delay_ps=delay * 1000 / FRAC,
                   true_delay_ps=true_delay(link) * 1000 / FRAC)
    if abs(mean) > 150:
        env.fail(f"{what}: PPS mean error {mean:.1f} ps outside +/-150 ps")
    if abs(delay - true_delay(link)) > 200 * FRAC // 1000:
        env.fail(f"{what}: DELAY {delay / FRAC:.4f} ns, the link has "
                 f"{true_delay(link) / FRAC:.4f} ns")


async def relink(env, link, master, divider, fiber_ns, name):
    """Drop the link, re-link with a new divider (and fiber), and watch the stale delay."""
    regs = env.regs
    results = dict(divider=divider, fiber_ns=fiber_ns)
    lock_thr_ps = await regs.read("TIME_LOCK_THR") * 1000 / FRAC
    _, _, epoch = await env.read_tod()
    offset_before = await regs.read64("OFFSET_LO", "OFFSET_HI", 0)
    await drain_events(env)
    drop_fs = now_fs()
    env.disconnect(0)
    for _ in range(4):
        await env.wait_cycles(POLL)
        port = await regs.read("PORT_STATUS", 0)
    if regs.map.extract("PORT_STATUS", "LINK_UP", port, 0) or \
            regs.map.extract("PORT_STATUS", "DELAY_VALID", port, 0):
        env.fail(f"{name}: LINK_UP or DELAY_VALID still set {4 * POLL} cycles after the link "
                 f"dropped")
    if fiber_ns is not None:
        link.fiber_sm_subns = round(fiber_ns * FRAC)
    master.next_announce = None
    master.sync_lag_words = RELINK_SYNC_LAG
    env.connect(0, divider)
    link_fs = now_fs()
    relink_cycle = env.cycles()

    def first_response():
        """Arrival at the port of the first Delay_Resp of the new link, the end of its first
        delay exchange."""
        arrivals = [plane + master.to_block_fs() for _, plane in master.response_planes
                    if plane > link_fs]
        return arrivals[0] if arrivals else None

    polls = []
    locked_at = None
    outside_slave_fs = link_fs
    while env.cycles() - relink_cycle < 48 * SYNC_CYCLES:
        await env.wait_cycles(POLL)
        when = now_fs()
        port = await regs.read("PORT_STATUS", 0)
        offset = await regs.read64("OFFSET_LO", "OFFSET_HI", 0)
        _, _, now_epoch = await env.read_tod()
        stage = (await env.status())["STAGE"]
        state = regs.map.extract("PORT_STATUS", "STATE", port, 0)
        delay_valid = regs.map.extract("PORT_STATUS", "DELAY_VALID", port, 0)
        phase = grid_phase_ps(env)
        polls.append((env.cycles() - relink_cycle, STAGES.get(stage, stage), state, delay_valid,
                      round(phase)))
        exchanged = [r for r in master.delay_reqs if r[2] > link_fs]
        first_exchange = exchanged[0][2] if exchanged else None
        answered = first_response()
        if state not in (PS_UNCALIBRATED, PS_SLAVE):
            outside_slave_fs = when
        if delay_valid and (first_exchange is None or first_exchange > when):
            env.fail(f"{name}: DELAY_VALID set before any Delay_Req reached the master after the "
                     f"re-link")
        if delay_valid and (answered is None or answered > when):
            env.fail(f"{name}: DELAY_VALID set before the first Delay_Resp of the new link "
                     f"reached the port")
        if (answered is None or answered > when) and offset not in (offset_before, 0):
            env.fail(f"{name}: OFFSET moved to {offset / FRAC:.3f} ns before a new round trip")
        if now_epoch != epoch:
            env.fail(f"{name}: the time of day was stepped (epoch {epoch} to {now_epoch})")
            epoch = now_epoch
        if abs(phase) > lock_thr_ps:
            env.fail(f"{name}: clk_ref {phase:.0f} ps off the master's grid, more than "
                     f"TIME_LOCK_THR")
        if locked_at is None and stage == STAGE_LOCKED and state == PS_SLAVE:
            locked_at = env.cycles() - relink_cycle
            break
    results.update(relock_cycles=locked_at, polls=polls)
    if locked_at is None:
        env.fail(f"{name}: not LOCKED and SLAVE within 48 Sync intervals of the re-link")

    # the case under test happened: a Sync reached the port in UNCALIBRATED or SLAVE before
    # the first new exchange
    exchanged = [r for r in master.delay_reqs if r[2] > link_fs]
    first_exchange = exchanged[0][2] if exchanged else None
    arrivals = {seq: plane + master.to_block_fs() for seq, (plane, _) in master.sent_syncs.items()}
    early = [seq for seq, arrival in arrivals.items()
             if first_exchange is not None and outside_slave_fs < arrival < first_exchange]
    results["syncs_before_first_exchange"] = len(early)
    if early:
        results["case_margins_cycles"] = [
            round((arrivals[early[0]] - outside_slave_fs) / CYCLE_FS),
            round((first_exchange - arrivals[early[-1]]) / CYCLE_FS)]
    else:
        env.fail(f"{name}: no Sync reached the port in UNCALIBRATED or SLAVE before the first "
                 f"new delay exchange, so the stale delay was never exposed")

    lock_acc = {}
    if locked_at is not None:
        await accuracy(env, link, 16, name, lock_acc)
    results.update(lock_acc)
    results["bitslide"] = await regs.field("PORT_STATUS", "BITSLIDE", 0)
    if results["bitslide"] != divider:
        env.fail(f"{name}: BITSLIDE {results['bitslide']}, the divider needs {divider}")
    errors = env.pps_errors_ps(since_fs=drop_fs)
    results["pps_worst_ps"] = max(abs(e) for e in errors) if errors else None
    if not errors:
        env.fail(f"{name}: no PPS edge after the link drop")
    elif results["pps_worst_ps"] > lock_thr_ps:
        env.fail(f"{name}: a PPS edge {results['pps_worst_ps']:.0f} ps off the master after the "
                 f"link drop, more than TIME_LOCK_THR")
    _, _, final_epoch = await env.read_tod()
    records = await drain_events(env)
    results["events"] = [hex(r["code"]) for r in records]
    if final_epoch != epoch or FORWARD_SET in [r["code"] for r in records]:
        env.fail(f"{name}: time of day stepped or set after the re-link (epoch {final_epoch}, "
                 f"events {results['events']})")
    return results


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_oc_relink_stale_delay(dut):
    env, link, master, bound = await setup(dut, 71)
    divider = env.connect(0)
    results = dict(first_lock=await cold_lock(env, bound, divider, name="oc_relink_stale_delay"))
    negative = [c for c in master.follow_up_corrections if c < 0]
    results["follow_up_corrections"] = [min(master.follow_up_corrections),
                                        max(master.follow_up_corrections)]
    if len(negative) != len(master.follow_up_corrections):
        env.fail("the master sent a Follow_Up correctionField that was not negative")
    await env.wait_cycles(4 * SYNC_CYCLES)
    base = {}
    await accuracy(env, link, 8, "locked with a negative Follow_Up correctionField", base)
    results["locked"] = base

    second = (divider + 11) % 20
    results["bitslide_only"] = await relink(env, link, master, second, None,
                                            "re-link with a new bit-slide")
    third = (second + 6) % 20
    results["bitslide_and_fiber"] = await relink(env, link, master, third, 287.3,
                                                 "re-link with a new bit-slide and 200 ns "
                                                 "less fiber")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("oc_relink_stale_delay", results)
    assert not env.failures, "; ".join(env.failures[:10])

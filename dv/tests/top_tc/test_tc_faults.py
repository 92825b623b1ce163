"""Transparent clock under steps of the time of day, age limits, link loss, mode commits and resets."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_bc"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from bcenv import run_scenarios  # noqa: E402
from tcenv import TcBench  # noqa: E402
from env import PS_MASTER, PS_SLAVE, STAGE_LOCKED, STAGES  # noqa: E402
from test_top import BLOCK_CLOCK_ID, BUILD, SYNC_CYCLES, cold_lock, drain_events, write_results  # noqa: E402
from sqmodel import ptp, tc  # noqa: E402
from sqmodel.link import CYCLE_FS, FS_PER_NS, LANE_FS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402
from tcfaults import (RESIDENCE_TOLERANCE_PS, SELECT_TO_SFD_MAX, Stepper, Tap, Timed,  # noqa: E402
                      deltas, describe, drop_flag,
                      drops, edge_index, first_edge_at, follow, now_fs, queue_at, reach_cycle,
                      read_counters, same_message, test_frame, tshark_check)

PS_LISTENING = 4
PS_PASSIVE = 7
LONG_EXTRA = 960
HOST_FRAME = 1514
# A window starts and ends at a point the master leaves quiet for QUIET_CYCLES. The
# counters are read SETTLE_CYCLES after it, when every frame that arrived before it has
# been selected, and the point stands only if no frame reached the block from it to the
# end of the read. The lines are matched LINE_CYCLES after the read, when every frame
# selected before the read has left whole. A frame on the line at the read would
# otherwise count in CNT_TC_FWD and not yet be seen at the far end.
QUIET_CYCLES = 500
SETTLE_CYCLES = 200
LINE_CYCLES = 800


class FaultRun:
    """State shared by the scenarios of one simulation: taps, counters and the mode history."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.taps = [Tap(far) for far in env.far]
        self.seq = 0x4000
        self.delays = [(link.tx_local, link.rx_local) for link in env.links]
        # (cycle, transparent) from which a mode is in force
        self.modes = [(0, True)]
        self.line_cuts = [[], []]
        self.results = {}
        self.latency = None
        self.latencies = {}
        # host step landing after the request, 33 + R in the test build until measured
        self.landing = 47
        self.pcaps = 0
        self.timed = Timed(env)
        # frames that made a quiet point start again, (arrival cycle, frame)
        self.late_frames = []

    # traffic

    def next_seq(self):
        self.seq += 1
        return self.seq

    def frame(self, transport="l2", msg_type=ptp.SYNC, extra=0, correction=None, **options):
        if correction is None:
            correction = self.rng.randint(-(1 << 40), 1 << 40)
        return test_frame(transport, msg_type, self.next_seq(), correction, extra, **options)

    def edge_estimate(self, cycle):
        """Time of a clk_ref edge, extrapolated from the last one known."""
        clock = self.env.clock
        last = clock.base() + len(clock.edges) - 1
        return clock.edges[-1] + (cycle - last) * CYCLE_FS

    def inject(self, port, frame, cycle):
        """Queue `frame` on the far end of `port` to reach the block half a cycle before
        the clk_ref edge `cycle`."""
        queue_at(self.env.far[port], frame, self.edge_estimate(cycle) - CYCLE_FS // 2)
        return frame

    def master_zones(self, first, last):
        """Cycles in [first, last] in which the master's own traffic is on the way through."""
        env = self.env
        master = env.far[0]
        if not master.running or master.next_sync is None:
            return []
        now_cycle = env.cycles()
        word_now = (now_fs() - master.phase_fs) // CYCLE_FS
        offset = now_cycle - word_now + master.to_block_fs() // CYCLE_FS
        zones = []
        # a Sync brings its Follow_Up, the model slave's Delay_Req 256 words after that
        # and the block's own 1,024 cycles after the Sync, and the master's answers
        for start, interval, before, after in ((master.next_sync, master.sync_interval, 40, 1300),
                                               (master.next_announce, master.announce_interval,
                                                40, 200)):
            word = start - interval
            while word + offset - before <= last:
                zones.append((word + offset - before, word + offset + after))
                word += interval
        return [(a, b) for a, b in zones if b >= first]

    def quiet(self, span, lead=160):
        """First cycle from now + lead from which `span` cycles are free of the master's traffic."""
        start = self.env.cycles() + lead
        while True:
            clash = [b for a, b in self.master_zones(start, start + span) if a <= start + span]
            if not clash:
                return start
            start = max(clash) + 1

    async def wait_quiet(self, span=400):
        start = self.quiet(span)
        await reach_cycle(self.env, start)
        return start

    def reaching(self, since_fs):
        """Frames of either far end that reach the block from since_fs on, or are on the way."""
        return [sent for tap in self.taps for sent in tap.sent if sent.arrival_fs >= since_fs]

    async def settle(self, span, read, attempts=8):
        """Wait for a quiet point and SETTLE_CYCLES more, then run `read()`, until no frame
        has reached the block from that point to the end of the read. Returns the quiet
        point, in fs, and what the last `read()` returned.

        The master's zones do not hold every frame of its own (the Delay_Resp to the block
        can come after them), nor the model slave's answers to the block's own Syncs, and a
        frame that arrives after the quiet point could count in the read. We start again
        from a later quiet point instead, and read again.
        """
        late = []
        for _ in range(attempts):
            await self.wait_quiet(span)
            point = now_fs()
            await self.env.wait_cycles(SETTLE_CYCLES)
            values = await read()
            arrived = self.reaching(point)
            if not arrived:
                self.late_frames.extend(late)
                return point, values
            late += [(first_edge_at(self.env.clock, sent.arrival_fs), describe(sent.frame))
                     for sent in arrived]
        raise AssertionError(f"no quiet point in {attempts} tries, frames reached the block "
                             f"after each: {late[:6]}")

    # host traffic without stalls, to keep an egress port busy

    async def host_frame(self, port, length=HOST_FRAME):
        """Send one host frame to `port` on s_axis. Returns the frame, once taken."""
        dut = self.env.dut
        frame = bytes([0x02, 0xAA, 0xBB, 0xCC, 0xDD, port, 0x02, 0x11, 0x22, 0x33, 0x44, 0x55,
                       0x88, 0xB5]) + bytes(self.rng.getrandbits(8) for _ in range(length - 14))
        beats = [frame[i:i + 4] for i in range(0, len(frame), 4)]
        for n, beat in enumerate(beats):
            dut.s_axis_tdata.value = int.from_bytes(beat.ljust(4, b"\0"), "little")
            dut.s_axis_tkeep.value = (1 << len(beat)) - 1
            dut.s_axis_tlast.value = int(n == len(beats) - 1)
            dut.s_axis_tdest.value = port
            dut.s_axis_tvalid.value = 1
            while True:
                await ReadOnly()
                ready = dut.s_axis_tready.value == 1
                await RisingEdge(dut.clk_ref)
                if ready:
                    break
        dut.s_axis_tvalid.value = 0
        return frame

    def host_span(self, port, frame, since_fs):
        """clk_ref cycles of the first and last word of a host frame on the line of `port`."""
        far = self.env.far[port]
        clock = self.env.clock
        for sfd_fs, got in far.frames_in:
            if sfd_fs >= since_fs and got[:len(frame)] == frame:
                span = next((s for s in far.frame_spans if s["sfd_fs"] == sfd_fs), None)
                sfd = edge_index(clock, sfd_fs - LANE_FS)
                end = edge_index(clock, span["end_fs"]) if span else sfd + (len(got) + 4) // 2
                return sfd - 3, end
        return None

    def latency_for(self, frame):
        """Idle-egress latency of a frame: measured for the short frames of each transport,
        and one cycle per word more for longer frames of the same transport."""
        if self.latency is None:
            raise AssertionError("forwarding latency not measured")
        kind = tc.classify(frame)
        latency, length = self.latencies.get(kind.transport, (self.latency, 60))
        return latency + (len(frame) + 1) // 2 - (length + 1) // 2

    # mode history

    def transparent_at(self, sent):
        """The mode at the first word of a received frame, None within 64 cycles of a commit."""
        cycle = first_edge_at(self.env.clock, sent.arrival_fs)
        mode = True
        for change, value in self.modes:
            if abs(cycle - change) < 64:
                return None
            if cycle >= change:
                mode = value
        return mode

    # checks shared by the scenarios

    def flows(self, since_fs, until_fs, tolerance_ps=RESIDENCE_TOLERANCE_PS):
        env = self.env
        return [follow(env, self.taps, d, since_fs, until_fs, self.delays, BLOCK_CLOCK_ID,
                       transparent=self.transparent_at, tolerance_ps=tolerance_ps)
                for d in range(2)]

    async def account(self, what, flows, before, after, flag, listening=(True, True),
                      extra_forwarded=(0, 0)):
        """Every forwardable frame of the window ends in exactly one counter, the observed
        frames are the forwarded count, and the drop flag follows the drops."""
        env = self.env
        delta = deltas(before, after)
        figures = {}
        for d, flow in enumerate(flows):
            arrived = len(flow.hops)
            counted = delta[d][tc.FWD] + drops(delta[d])
            passed = flow.forwarded() + [h for h in flow.maybe if h.forwarded]
            seen = len(passed)
            corrected = sum(1 for h in passed if h.kind.correct)
            small = sorted(abs(e) for e in flow.errors_ps if abs(e) < 1000)
            figures[d] = dict(arrived=arrived, unsure=len(flow.maybe), seen=seen, delta=delta[d],
                              worst_ps=round(flow.worst_ps, 1),
                              wrong=len(flow.errors_ps) - len(small),
                              error_median_ps=round(small[len(small) // 2], 1) if small else None,
                              error_max_small_ps=round(small[-1], 1) if small else None)
            if not arrived + seen - len(flow.forwarded()) <= counted <= arrived + len(flow.maybe):
                env.fail(f"{what}: direction {d}: {arrived} forwardable frames arrived "
                         f"({len(flow.maybe)} more at a commit), the counters add up to "
                         f"{counted}: {delta[d]}")
            if listening[d] and delta[d][tc.FWD] != seen + extra_forwarded[d]:
                env.fail(f"{what}: direction {d}: CNT_TC_FWD went up by {delta[d][tc.FWD]}, "
                         f"{seen} forwarded frames left whole")
            if listening[d] and delta[d][tc.CORRECTED] != corrected:
                env.fail(f"{what}: direction {d}: CNT_TC_CORRECTED went up by "
                         f"{delta[d][tc.CORRECTED]}, {corrected} corrected frames left")
        dropped = any(drops(delta[d]) for d in range(2))
        if flag != int(dropped):
            env.fail(f"{what}: IRQ_STATUS.TC_DROP reads {flag} after "
                     f"{sum(drops(delta[d]) for d in range(2))} drops")
        if int(env.dut.irq.value) != flag:
            env.fail(f"{what}: irq is {int(env.dut.irq.value)} with only TC_DROP enabled, "
                     f"TC_DROP {flag}")
        return figures

    async def window(self, what, body, listening=(True, True), extra_forwarded=(0, 0),
                     tolerance_ps=RESIDENCE_TOLERANCE_PS):
        """Run `body()` between two quiet points, then check the forwarding of the window.

        `body` returns a dict of what it wants recorded and may add checks of its own on
        the flows through the 'check' entry, a function of the two flows.
        """
        env = self.env
        late = len(self.late_frames)

        async def opening():
            await drop_flag(env, clear=True)
            still_set = await drop_flag(env) or int(env.dut.irq.value)
            return still_set, await read_counters(env)

        async def closing():
            return await read_counters(env), await drop_flag(env)

        _, (still_set, before) = await self.settle(QUIET_CYCLES, opening)
        if still_set:
            env.fail(f"{what}: IRQ_STATUS.TC_DROP or irq still set after the W1C clear")
        late_at_edges = self.late_frames[late:]
        since = now_fs()
        found = await body() or {}
        late = len(self.late_frames)
        until, (after, flag) = await self.settle(QUIET_CYCLES, closing)
        late_at_edges += self.late_frames[late:]
        await env.wait_cycles(LINE_CYCLES)
        flows = self.flows(since, until, tolerance_ps)
        figures = await self.account(what, flows, before, after, flag, listening, extra_forwarded)
        check = found.pop("check", None)
        if check is not None:
            found.update(check(flows, deltas(before, after)) or {})
        self.line_errors(what, since, until)
        self.pcaps += 1
        for port in range(2):
            frames = [f for t, f in env.far[port].frames_in if since <= t < until]
            found[f"tshark_port{port}"] = tshark_check(
                env, BUILD / f"tc_faults_{self.pcaps}_{what}_port{port}.pcap", frames,
                f"{what} port {port}")
        found["flows"] = figures
        found["late_frames"] = late_at_edges
        self.results[what] = found
        return flows

    def line_errors(self, what, since, until):
        """Errors the far ends saw on the block's lines, other than those of a cut allowed."""
        for port, far in enumerate(self.env.far):
            bad = []
            for when, text in far.errors:
                if not since <= when < until or text.startswith(("transport ", "bad PTP")):
                    continue
                if any(a <= when <= b for a, b in self.line_cuts[port]):
                    continue
                bad.append((when, text))
            for when, text in bad[:3]:
                self.env.fail(f"{what}: port {port} line: {text} at {when} fs")

    # latency from the ingress SFD to the egress SFD with the egress idle

    async def measure_latency(self):
        """Cycles from the SFD at the ingress SerDes port to the SFD at the egress one, for
        Syncs of each transport through an idle egress. Three Layer 2 Syncs must agree."""
        env = self.env
        frames = []
        for transport in ("l2", "l2", "l2", "udp", "udp6"):
            start = await self.wait_quiet(300)
            frames.append(self.inject(0, self.frame(transport), start + 60))
            await env.wait_cycles(260)
        await env.wait_cycles(200)
        spans = []
        for frame in frames:
            sent = next(s for s in self.taps[0].sent if s.frame == frame)
            out = [t for t, f in env.far[1].frames_in if same_message(f, frame)]
            if not out:
                raise AssertionError(f"calibration {describe(frame)} never left port 1")
            spans.append(edge_index(env.clock, out[0] - LANE_FS)
                         - first_edge_at(env.clock, sent.arrival_fs))
        if max(spans[:3]) - min(spans[:3]) > 1:
            env.fail(f"forwarding latency of an idle egress varies: {spans[:3]} cycles")
        self.latency = max(spans[:3])
        self.latencies = {tc.L2: (self.latency, len(frames[0])),
                          tc.UDP4: (spans[3], len(frames[3])),
                          tc.UDP6: (spans[4], len(frames[4]))}
        return spans


# bring-up

async def start(dut, seed):
    """The bench in transparent mode over Layer 2, master on port 0 and slave on port 1,
    LOCKED, with only IRQ_STATUS.TC_DROP enabled on irq."""
    bench = TcBench(dut, seed=seed, transport="l2", master_port=0)
    env = bench.env
    run = FaultRun(env, seed)
    run.bench = bench
    await bench.start()
    run.bound = sum([await env.regs.read(reg) for reg in
                     ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    run.results["lock"] = await bench.lock()
    await env.regs.write("IRQ_MASK", env.regs.map.compose("IRQ_MASK", IRQ_MASK=1 << 8))
    return env, run


async def tc_ready(run):
    """Port 0 SLAVE and LOCKED, port 1 LISTENING or PASSIVE in transparent mode and MASTER
    in boundary mode."""
    env = run.env
    transparent = run.modes[-1][1]
    wanted = (PS_LISTENING, PS_PASSIVE) if transparent else (PS_MASTER,)
    for _ in range(16):
        status = await env.status()
        states = [await env.port_state(p) for p in range(2)]
        if status["STAGE"] == STAGE_LOCKED and states[0] == PS_SLAVE and states[1] in wanted:
            return
        await env.wait_cycles(SYNC_CYCLES)
    env.fail(f"not ready: stage {STAGES.get(status['STAGE'])}, port states {states}")


# steps of the time of day

async def step_sweep(run):
    """Host steps landing at every cycle from before a Sync reaches the block to after its
    SFD leaves: a Sync is dropped and counted for a step from its first word to its
    selection, and otherwise leaves with the residence of the local clock."""
    env = run.env
    stepper = Stepper(env, env.far[0], amount_ns=512)
    start = await run.wait_quiet(800)
    landing, probes = await stepper.calibrate(start + 20)
    run.landing = landing
    refused = await env.regs.field("IRQ_STATUS", "TIME_REFUSED")
    results = dict(landing=landing, probes=probes, time_refused=refused)
    if landing != 33 + 14:
        env.fail(f"a host step lands {landing} cycles after its request, the time of day "
                 f"description gives 33 + R = 47")
    if refused:
        env.fail("a calibration step was refused (IRQ_STATUS.TIME_REFUSED)")
    results["latency_samples"] = await run.measure_latency()
    latency = run.latency
    plan = [("l2", k) for k in range(-(latency + 6), 4)]
    plan += [(transport, k) for transport in ("udp", "udp6") for k in range(-SELECT_TO_SFD_MAX - 6, 4)]
    plan += [(transport, k) for transport in ("udp", "udp6") for k in (-latency + 10, -latency // 2)]
    trials = []

    async def body():
        for n, (transport, k) in enumerate(plan):
            base = await run.wait_quiet(420)
            land = base + 200
            egress = land - k
            frame = run.frame(transport, udp_checksum=(n % 3 != 0))
            run.inject(0, frame, egress - run.latency_for(frame))
            got = await stepper.step(land - stepper.landing)
            trials.append(dict(transport=transport, k=k, frame=frame, land=got))
            await reach_cycle(env, max(got, egress) + 40)
        return dict(check=lambda flows, delta: judge_sweep(run, trials, flows[0], delta))

    await run.window("step_sweep", body)
    refused = await env.regs.field("IRQ_STATUS", "TIME_REFUSED")
    if refused:
        env.fail("a sweep step was refused (IRQ_STATUS.TIME_REFUSED)")
    residence = await env.regs.read64("TC_RESIDENCE_LO_0", "TC_RESIDENCE_HI_0")
    results["tc_residence_0"] = residence
    run.results["step_sweep"].update(results)
    last = [h for h in run.last_flow.forwarded() if h.kind.correct]
    if last and residence != last[-1].amount:
        env.fail(f"TC_RESIDENCE_0 reads {residence}, the last corrected frame got {last[-1].amount}")

    # CTRL.CNT_CLEAR clears the counters of both directions
    async def clear():
        await env.regs.update("CTRL", CNT_CLEAR=1)
        return await read_counters(env)

    _, cleared = await run.settle(100, clear)
    if any(value for direction in cleared for value in direction.values()):
        env.fail(f"CTRL.CNT_CLEAR left the counters at {cleared}")


def judge_sweep(run, trials, flow, delta):
    env = run.env
    clock = env.clock
    run.last_flow = flow
    hops = {h.sent.frame: h for h in flow.hops}
    outcome = []
    dropped = 0
    wrong = []
    for trial in trials:
        hop = hops.get(trial["frame"])
        if hop is None:
            env.fail(f"step sweep: {describe(trial['frame'])} never reached the block")
            continue
        arrival = first_edge_at(clock, hop.sent.arrival_fs)
        if hop.forwarded:
            egress = edge_index(clock, hop.egress_fs - LANE_FS)
        else:
            egress = arrival + run.latency_for(hop.sent.frame)
            dropped += 1
        land = trial["land"]
        k = land - egress
        outcome.append((trial["transport"], land - arrival, k, hop.forwarded))
        if hop.forwarded and hop.amount is not None and \
                abs(hop.amount - hop.model) * 1000 / FRAC > RESIDENCE_TOLERANCE_PS:
            wrong.append((land - arrival, round((hop.amount - hop.model) / FRAC, 3)))
        words = len(hop.sent.frame) // 2
        if hop.forwarded and egress - words - 4 <= land <= egress - SELECT_TO_SFD_MAX:
            env.fail(f"step sweep: {describe(hop.sent.frame)} left although the step landed "
                     f"{-k} cycles before its SFD, after its first word and before its selection")
        if not hop.forwarded and (land < arrival - 1 or land >= egress):
            env.fail(f"step sweep: {describe(hop.sent.frame)} dropped for a step "
                     f"{land - arrival} cycles after its SFD reached the block, {k} cycles "
                     f"from its expected SFD at the egress")
    if wrong:
        env.fail(f"step sweep: {len(wrong)} Syncs left with a residence off by the step, for "
                 f"steps that landed {min(w[0] for w in wrong)} to {max(w[0] for w in wrong)} "
                 f"cycles after their SFD reached the block (cycles, ns off): {wrong[:4]}")
    if delta[0][tc.DROP_TS] != dropped:
        env.fail(f"step sweep: {dropped} Syncs dropped, CNT_TC_DROP_TS_0 went up by "
                 f"{delta[0][tc.DROP_TS]}")
    # Near the SFD, the outcome must change once, from dropped to forwarded.
    threshold = {}
    for transport in ("l2", "udp", "udp6"):
        near = sorted((k, fwd) for t, _, k, fwd in outcome if t == transport
                      and -SELECT_TO_SFD_MAX - 6 <= k <= 3)
        changes = sum(1 for a, b in zip(near, near[1:]) if a[1] != b[1])
        first = next((k for k, fwd in near if fwd), None)
        threshold[transport] = None if first is None else -first + 1
        if changes != 1 or near[0][1] or not near[-1][1]:
            env.fail(f"step sweep {transport}: outcome near the SFD (cycles from the SFD, "
                     f"forwarded) does not change once from dropped to forwarded: {near}")
    return dict(select_to_sfd=threshold, outcome=outcome, dropped=dropped, wrong=wrong)


async def step_while_waiting(run):
    """A step lands while a Sync and a Follow_Up wait behind a host frame, and a second Sync
    arrives after it: the first Sync is dropped, the other two leave."""
    env = run.env
    stepper = Stepper(env, env.far[0], amount_ns=512, landing=run.landing)
    marks = {}

    async def body():
        await run.wait_quiet(1400)
        since = now_fs()
        host = await run.host_frame(1)
        taken = env.cycles()
        marks["waiting_sync"] = run.inject(0, run.frame("udp6"), taken + 200)
        marks["waiting_follow_up"] = run.inject(0, run.frame("l2", ptp.FOLLOW_UP), taken + 260)
        land = await stepper.step(taken + 420 - stepper.landing)
        marks["late_sync"] = run.inject(0, run.frame("l2"), land + 60)
        await env.wait_cycles(1200)
        marks["land"] = land
        marks["host"] = run.host_span(1, host, since)
        return dict(check=check)

    def check(flows, delta):
        hops = {h.sent.frame: h for h in flows[0].hops}
        host = marks["host"]
        if host is None:
            env.fail("step while waiting: the host frame never left port 1")
            return {}
        found = {}
        for name, must in (("waiting_sync", False), ("waiting_follow_up", True), ("late_sync", True)):
            hop = hops.get(marks[name])
            if hop is None:
                env.fail(f"step while waiting: {name} never reached the block")
                return found
            arrival = first_edge_at(env.clock, hop.sent.arrival_fs)
            found[name] = dict(arrival=arrival, forwarded=hop.forwarded)
            if hop.forwarded != must:
                env.fail(f"step while waiting: {name} {'not ' if must else ''}forwarded "
                         f"(arrived at cycle {arrival}, step at {marks['land']}, host frame on "
                         f"the line {host})")
        sync = found["waiting_sync"]["arrival"]
        if not sync + 40 < marks["land"] < host[1]:
            env.fail(f"step while waiting: the step at {marks['land']} did not land while the "
                     f"Sync waited (arrival {sync}, host frame until {host[1]})")
        if delta[0][tc.DROP_TS] != 1:
            env.fail(f"step while waiting: CNT_TC_DROP_TS_0 went up by {delta[0][tc.DROP_TS]}")
        found.update(host=host, land=marks["land"])
        return found

    await run.window("step_while_waiting", body)


async def servo_step(run):
    """The master's time jumps 4,096 ns ahead, so the servo steps the time of day forward
    while test Syncs stream through: each is dropped and counted when the step landed from
    its first word to its selection, and otherwise leaves with the local clock's residence."""
    env = run.env
    if run.latency is None:
        await run.measure_latency()
    master = env.far[0]
    jump_ns = 4096
    marks = {}

    async def body():
        start = await run.wait_quiet(300)
        master.epoch_fs += jump_ns * FS_PER_NS
        env.master_epoch_fs += jump_ns * FS_PER_NS
        # the next Sync brings the offset, the step follows its Follow_Up
        first = run.master_zones(start, start + 2 * SYNC_CYCLES)[0][0] + 40
        frames = [run.inject(0, run.frame(("l2", "udp", "udp6")[n % 3]), first - 100 + 70 * n)
                  for n in range(26)]
        marks["frames"] = frames
        await reach_cycle(env, first - 150)
        setup, ns = await run.timed.read("TOD_NS", env.cycles() + 8)
        polls = []
        while env.cycles() < first + 1900:
            value = await env.regs.read("TOD_NS")
            polls.append((env.apb.setup_cycle, (value - ns - 16 * (env.apb.setup_cycle - setup))
                          % NS_PER_SEC))
        stepped = [c for c, off in polls if off]
        marks["polls"] = len(polls)
        if not stepped:
            env.fail(f"servo step: the time of day did not step within 1,900 cycles of the "
                     f"master's Sync after a {jump_ns} ns jump")
            return dict(check=lambda flows, delta: {})
        before = max((c for c, off in polls if c < stepped[0]), default=setup)
        marks["step"] = (before + 1, stepped[0])
        marks["size"] = next(off for c, off in polls if off)
        await env.wait_cycles(400)
        return dict(check=check)

    def check(flows, delta):
        low, high = marks["step"]
        flow = flows[0]
        found = dict(step=marks["step"], size_ns=marks["size"], outcome=[])
        for frame in marks["frames"]:
            hop = flow.hop(frame)
            if hop is None:
                env.fail(f"servo step: {describe(frame)} never reached the block")
                continue
            arrival = first_edge_at(env.clock, hop.sent.arrival_fs)
            egress = edge_index(env.clock, hop.egress_fs - LANE_FS) if hop.forwarded else \
                arrival + run.latency_for(frame)
            words = len(frame) // 2
            found["outcome"].append((arrival - low, egress - low, hop.forwarded))
            if hop.forwarded and egress - words - 4 <= low and high <= egress - SELECT_TO_SFD_MAX:
                env.fail(f"servo step: {describe(frame)} left although the step landed from "
                         f"its first word to its selection")
            # the master's frames share the line and the egress, so a dropped frame may
            # have left up to two of them later than on an idle egress
            if not hop.forwarded and (high < arrival - 1 or low >= egress + 120):
                env.fail(f"servo step: {describe(frame)} dropped, the step landed in cycles "
                         f"{low} to {high}, it arrived at {arrival} and was due out at {egress}")
        for d in range(2):
            dropped = len(flows[d].dropped())
            if delta[d][tc.DROP_TS] != dropped or drops(delta[d]) != dropped:
                env.fail(f"servo step: direction {d}: {dropped} frames not forwarded, "
                         f"counters {delta[d]}")
        found["dropped"] = [len(flows[d].dropped()) for d in range(2)]
        return found

    await run.window("servo_step", body)


# maximum residence

async def max_residence(run):
    """Frames that wait longer than TC_MAX_RESIDENCE are dropped and counted, the limit
    acting from the commit."""
    env = run.env
    regs = env.regs
    limit = 2000
    marks = {}

    async def body():
        await drain_events(env)
        # written but not committed: the reset limit still acts
        await regs.write("TC_MAX_RESIDENCE", limit)
        start = await run.wait_quiet(600)
        marks["long_before_commit"] = run.inject(0, run.frame("l2", ptp.ANNOUNCE, extra=400),
                                                 start + 40)
        await env.wait_cycles(500)
        await env.commit()
        start = await run.wait_quiet(600)
        marks["long"] = run.inject(0, run.frame("l2", ptp.ANNOUNCE, extra=400), start + 40)
        marks["short"] = run.inject(0, run.frame("udp"), start + 400)
        await env.wait_cycles(600)
        await run.wait_quiet(1400)
        since = now_fs()
        host = await run.host_frame(1)
        taken = env.cycles()
        # the host frame is 763 words on the line from a few cycles after it was taken
        marks["early_sync"] = run.inject(0, run.frame("l2"), taken + 150)
        marks["early_follow_up"] = run.inject(0, run.frame("udp6", ptp.FOLLOW_UP), taken + 200)
        marks["late_sync"] = run.inject(0, run.frame("udp6"), taken + 723)
        await env.wait_cycles(1600)
        marks["host"] = run.host_span(1, host, since)
        await regs.write("TC_MAX_RESIDENCE", tc.MAX_RESIDENCE_RESET)
        await env.commit()
        return dict(check=check)

    def check(flows, delta):
        hops = {h.sent.frame: h for h in flows[0].hops}
        host = marks["host"]
        found = dict(host=host)
        if host is None:
            env.fail("maximum residence: the host frame never left port 1")
        for name in ("long_before_commit", "long", "short", "early_sync", "early_follow_up",
                     "late_sync"):
            hop = hops.get(marks[name])
            if hop is None:
                env.fail(f"maximum residence: {name} never reached the block")
                continue
            arrival = first_edge_at(env.clock, hop.sent.arrival_fs)
            words = (len(hop.sent.frame) + 1) // 2
            # The first word is on the RX frame bus 4 to 30 cycles after the SFD reached
            # the block, and the frame waits at least until its last word is stored.
            wait = (words - 1, words + 40)
            if name.startswith(("early", "late")) and host is not None:
                free = host[1] + 7
                wait = (max(wait[0], free - arrival - 30), max(wait[1], free - arrival - 4 + 2))
            if name == "long_before_commit":
                must = True
            elif 16 * wait[0] > limit:
                must = False
            elif 16 * wait[1] < limit:
                must = True
            else:
                must = None
            found[name] = dict(arrival=arrival, wait=wait, forwarded=hop.forwarded, must=must)
            if must is not None and hop.forwarded != must:
                env.fail(f"maximum residence: {name} ({describe(hop.sent.frame)}) waited "
                         f"{wait[0]} to {wait[1]} cycles with a {limit} ns limit and was "
                         f"{'' if hop.forwarded else 'not '}forwarded")
        dropped = sum(1 for h in flows[0].hops if not h.forwarded)
        if delta[0][tc.DROP_AGE] != dropped or drops(delta[0]) != dropped:
            env.fail(f"maximum residence: {dropped} frames not forwarded, counters {delta[0]}")
        return found

    await run.window("max_residence", body)
    records = await drain_events(env)
    run.results["max_residence"]["events"] = [hex(r["code"]) for r in records]
    if records:
        env.fail(f"maximum residence: records in the event log while frames were dropped: "
                 f"{[hex(r['code']) for r in records]}")


# egress link down

async def link_round(run, gap, stream):
    """One loss of the port 1 link with frames waiting behind a host frame, frames arriving
    while it is down, and the fiber back after `gap` cycles. With `stream`, a Sync
    arrives about every 150 cycles from the return until the link has been up for 1,000
    cycles."""
    env = run.env
    regs = env.regs
    marks = dict(gap=gap)
    _, before = await run.settle(1400 + SETTLE_CYCLES, lambda: read_counters(env))
    since = now_fs()
    host = await run.host_frame(1)
    taken = env.cycles()
    marks["waiting"] = [run.inject(0, run.frame(t, m), taken + 120 + 50 * n) for n, (t, m) in
                        enumerate((("l2", ptp.SYNC), ("udp", ptp.FOLLOW_UP), ("udp6", ptp.SYNC)))]
    await reach_cycle(env, taken + 320)
    drop_fs = now_fs()
    env.disconnect(1)
    marks["disconnect"] = env.cycles()
    polls = 0
    while await regs.field("PORT_STATUS", "LINK_UP", 1):
        polls += 1
        if polls > 100:
            raise AssertionError("port 1 link still up 100 polls after the fiber was cut")
    marks["down"] = env.apb.setup_cycle
    await env.wait_cycles(20)
    marks["at_down"] = deltas(before, await read_counters(env))[0]
    now = env.cycles()
    marks["down_frames"] = [run.inject(0, run.frame(t, m), now + 150 + 60 * n) for n, (t, m) in
                            enumerate((("l2", ptp.SYNC), ("udp", ptp.DELAY_REQ),
                                       ("udp6", ptp.ANNOUNCE), ("l2", ptp.FOLLOW_UP)))]
    await env.wait_cycles(max(gap, 450))
    errors = len(env.far[1].errors)
    env.connect(1)
    reconnect_fs = now_fs()
    up_from = env.cycles()
    marks["stream"] = []
    link = []
    while env.cycles() - up_from < 60_000:
        value = await regs.field("PORT_STATUS", "LINK_UP", 1)
        if not link or link[-1][1] != value:
            link.append((env.apb.setup_cycle, value))
        if value and env.cycles() - link[-1][0] > 1000:
            break
        if stream and (not marks["stream"] or env.cycles() > marks["stream"][-1][1] + 30):
            due = env.cycles() + 120
            marks["stream"].append((run.inject(0, run.frame("l2"), due), due))
        await env.wait_cycles(32)
    else:
        raise AssertionError(f"port 1 link not steadily up 60,000 cycles after reconnection: "
                             f"{link[:6]}")
    marks["stream"] = [frame for frame, _ in marks["stream"]]
    marks["up"] = next(c for c, v in link if v)
    marks["link_changes"] = link
    # The far end closes the frame it was receiving when the fiber was cut at its return,
    # stamped with the time that frame started. Later errors are frames the block sent
    # after the return.
    marks["line_errors_after_return"] = [(round((t - reconnect_fs) / CYCLE_FS), text)
                                         for t, text in env.far[1].errors[errors:]
                                         if t >= reconnect_fs]
    run.line_cuts[1].append((drop_fs - 1600 * CYCLE_FS, reconnect_fs))
    start = await run.wait_quiet(800)
    marks["after"] = [run.inject(0, run.frame(t), start + 40 + 60 * n)
                      for n, t in enumerate(("l2", "udp", "udp6"))]
    await env.wait_cycles(600)
    marks["host"] = run.host_span(1, host, since)
    marks["state"] = await env.port_state(1)
    return marks


async def link_down(run):
    """Link of port 1 lost with frames waiting for it and while frames arrive: nothing is
    stored or forwarded in part, everything is counted, forwarding resumes at link up.
    Three losses, the last with Syncs arriving all through the link's return."""
    env = run.env
    rounds = []

    async def body():
        for gap, stream in ((1200, False), (400, False), (800, True)):
            rounds.append(await link_round(run, gap, stream))
        return dict(check=check)

    def check(flows, delta):
        hops = {h.sent.frame: h for h in flows[0].hops}
        arrivals = [first_edge_at(env.clock, h.sent.arrival_fs) for h in flows[0].hops]
        must = near = 0
        found = []
        for marks in rounds:
            down, up = marks["down"], marks["up"]
            for name in ("waiting", "down_frames", "after"):
                for frame in marks[name]:
                    hop = hops.get(frame)
                    if hop is None:
                        env.fail(f"link down: {describe(frame)} never reached the block")
                        continue
                    arrival = first_edge_at(env.clock, hop.sent.arrival_fs)
                    if name == "down_frames" and not down < arrival < up:
                        env.fail(f"link down: {describe(frame)} arrived at {arrival}, outside "
                                 f"the link-down window {down} to {up}")
                    if hop.forwarded != (name == "after"):
                        env.fail(f"link down: {name} frame {describe(frame)} "
                                 f"{'not ' if name == 'after' else ''}forwarded")
            # The frames waiting behind the host frame when the link went down were never
            # selected, so they are flushed. Nothing else arrived meanwhile.
            at_down = marks["at_down"]
            if at_down[tc.FWD] or at_down[tc.DROP_FLUSH] != len(marks["waiting"]):
                env.fail(f"link down: with {len(marks['waiting'])} frames waiting behind a "
                         f"host frame at link down, the counters moved by {at_down}")
            # every frame that arrived while the link was down is flushed, those near the
            # edges of that time may be
            must += len(marks["waiting"]) + sum(down + 200 <= a <= up - 200 for a in arrivals)
            near += sum(abs(a - down) < 200 or abs(a - up) < 200 for a in arrivals)
            if marks["state"] not in (PS_LISTENING, PS_PASSIVE):
                env.fail(f"link down: port 1 in state {marks['state']} after link up, a port "
                         f"of a transparent clock with no master is LISTENING")
            streamed = [hops[f].forwarded for f in marks["stream"] if f in hops]
            found.append(dict(gap=marks["gap"], down=down, up=up, disconnect=marks["disconnect"],
                              host=marks["host"], state=marks["state"], at_down=at_down,
                              link_changes=marks["link_changes"], stream=streamed,
                              line_errors_after_return=marks["line_errors_after_return"]))
        if not must <= delta[0][tc.DROP_FLUSH] <= must + near:
            env.fail(f"link down: CNT_TC_DROP_FLUSH_0 went up by {delta[0][tc.DROP_FLUSH]}, "
                     f"{must} frames had to be flushed and {near} more could be")
        return dict(rounds=found)

    await run.window("link_down", body)


# egress link lost under a forwarded frame and back under a stream

STREAM_SPACING = 45


async def change_round(run, offset, gap=600):
    """One loss of the port 1 link while a long forwarded frame is on its line and two
    frames wait behind it, and its return `gap` cycles later under a stream of Layer 2
    frames, one every STREAM_SPACING cycles from `offset` on, so that a frame is stored
    in the first cycles of link-up and selected at once."""
    env = run.env
    regs = env.regs
    marks = dict(offset=offset)
    late = len(run.late_frames)
    _, before = await run.settle(1600, lambda: read_counters(env))
    marks["since"] = since = now_fs()
    host = await run.host_frame(1)
    taken = env.cycles()
    marks["long"] = run.inject(0, run.frame("l2", ptp.ANNOUNCE, extra=LONG_EXTRA), taken + 100)
    marks["waiting"] = [run.inject(0, run.frame("udp"), taken + 700),
                        run.inject(0, run.frame("udp6", ptp.FOLLOW_UP), taken + 760)]
    span = None
    while span is None:
        if env.cycles() - taken > 3000:
            raise AssertionError("the host frame never left port 1 whole")
        await env.wait_cycles(16)
        span = run.host_span(1, host, since)
    marks["host_end_fs"] = env.far[1].frame_spans[-1]["end_fs"]
    await reach_cycle(env, span[1] + 150)
    marks["selected"] = deltas(before, await read_counters(env))[0]
    await reach_cycle(env, span[1] + 250)
    drop_fs = now_fs()
    env.disconnect(1)
    marks["disconnect"] = env.cycles()
    polls = 0
    while await regs.field("PORT_STATUS", "LINK_UP", 1):
        polls += 1
        if polls > 100:
            raise AssertionError("port 1 link still up 100 polls after the fiber was cut")
    marks["down"] = env.apb.setup_cycle
    at_down = await read_counters(env)
    marks["at_down"] = deltas(before, at_down)[0]

    # the stream runs from the link's loss until it has been up for 600 cycles
    errors = len(env.far[1].errors)
    stream = []
    due = env.cycles() + 100 + offset
    reconnect = env.cycles() + gap
    reconnect_fs = None
    link = [(marks["down"], 0)]
    while True:
        if reconnect_fs is None and env.cycles() >= reconnect:
            env.connect(1)
            reconnect_fs = now_fs()
            marks["reconnect"] = env.cycles()
        while due < env.cycles() + 200:
            kind = (ptp.SYNC, ptp.FOLLOW_UP)[len(stream) % 2]
            stream.append(run.inject(0, run.frame("l2", kind), due))
            due += STREAM_SPACING
        value = await regs.field("PORT_STATUS", "LINK_UP", 1)
        if link[-1][1] != value:
            link.append((env.apb.setup_cycle, value))
        if reconnect_fs is not None and value and env.cycles() - link[-1][0] > 600:
            break
        if reconnect_fs is not None and env.cycles() - marks["reconnect"] > 60_000:
            raise AssertionError(f"port 1 link not steadily up 60,000 cycles after "
                                 f"reconnection: {link[:6]}")
    marks["stream"] = stream
    marks["link_changes"] = link
    marks["up"] = next(c for c, v in link if v)
    # The far end closes the frame it was receiving when the fiber was cut at its return,
    # stamped with the time that frame started.
    marks["closed_at_return"] = [(t, text) for t, text in env.far[1].errors[errors:]
                                 if t < reconnect_fs]
    run.line_cuts[1].append((drop_fs - 1600 * CYCLE_FS, reconnect_fs))
    while env.far[0].pending or env.far[0].tx.busy():
        await env.wait_cycles(32)
    marks["until"], after = await run.settle(QUIET_CYCLES, lambda: read_counters(env))
    marks["counters"] = deltas(before, after)
    marks["late_frames"] = run.late_frames[late:]
    marks["state"] = await env.port_state(1)
    return marks


async def link_change(run):
    """The port 1 link lost under a forwarded frame with frames waiting behind it, and back
    under a stream, three times. A frame counts in CNT_TC_FWD from its selection, also
    when the link drops under it and MAC TX cuts it. The frames not selected at the drop
    and those that arrive while the link is down count in CNT_TC_DROP_FLUSH, and from
    link-up every frame is forwarded whole. The counters must be the model's exactly."""
    env = run.env
    if run.latency is None:
        await run.measure_latency()
    rounds = []

    async def body():
        for offset in (0, 15, 30):
            rounds.append(await change_round(run, offset))
        return dict(check=check)

    def check(flows, delta):
        clock = env.clock
        found = []
        for marks in rounds:
            since, until = marks["since"], marks["until"]
            expected = tc.Counters()
            hops = [[h for h in flow.hops if since <= h.sent.arrival_fs < until] for flow in flows]
            long = next((h for h in hops[0] if h.sent.frame == marks["long"]), None)
            if long is None:
                env.fail(f"link change: the long frame of round {marks['offset']} never "
                         f"reached the block")
                continue
            on_line = [t for t, _ in marks["closed_at_return"] if t > marks["host_end_fs"]]
            if long.forwarded or not on_line:
                env.fail(f"link change: the long frame of round {marks['offset']} was not cut "
                         f"on the line (forwarded {long.forwarded}, frames closed at the "
                         f"return {marks['closed_at_return']})")
            # after the long frame, flushed frames first and forwarded ones after them
            later = [h for h in hops[0] if h.sent.arrival_fs > long.sent.arrival_fs]
            states = [h.forwarded for h in later]
            first_out = states.index(True) if True in states else len(states)
            if False in states[first_out:]:
                env.fail(f"link change: round {marks['offset']}: a frame flushed after one "
                         f"forwarded after the return: {states}")
            for d, direction in enumerate(hops):
                for hop in direction:
                    selected = hop.forwarded or hop is long
                    expected.add(d, tc.counters_of(hop.kind, flushed=not selected))
            for d in range(2):
                got = marks["counters"][d]
                if got != expected.values[d]:
                    env.fail(f"link change: round {marks['offset']} direction {d}: counters "
                             f"moved by {got}, the model gives {expected.values[d]}")
            if marks["selected"][tc.FWD] != 1 or drops(marks["selected"]):
                env.fail(f"link change: round {marks['offset']}: the long frame on the line, "
                         f"counters moved by {marks['selected']}, CNT_TC_FWD_0 by 1 expected")
            at_drop = {name: marks["at_down"][name] - marks["selected"][name]
                       for name in tc.COUNTERS}
            if at_drop[tc.FWD] or at_drop[tc.DROP_FLUSH] != len(marks["waiting"]):
                env.fail(f"link change: round {marks['offset']}: with {len(marks['waiting'])} "
                         f"frames waiting at the drop, the counters moved by {at_drop}")
            if marks["state"] not in (PS_LISTENING, PS_PASSIVE):
                env.fail(f"link change: port 1 in state {marks['state']} after link-up")
            # the first frames either side of link-up
            up = marks["up"]
            arrivals = [(first_edge_at(clock, h.sent.arrival_fs) - up, h) for h in later]
            last_flushed = max((a for a, h in arrivals if not h.forwarded), default=None)
            first = next(((a, h) for a, h in arrivals if h.forwarded), None)
            figures = dict(offset=marks["offset"], up=up, down=marks["down"],
                           reconnect=marks["reconnect"], link_changes=marks["link_changes"],
                           counters=marks["counters"], last_flushed_arrival=last_flushed,
                           late_frames=marks["late_frames"])
            if first is None:
                env.fail(f"link change: round {marks['offset']}: no frame of the stream "
                         f"forwarded after link-up")
            else:
                arrival, hop = first
                left = edge_index(clock, hop.egress_fs - LANE_FS) - up
                wait = left - arrival
                figures.update(first_forwarded_arrival=arrival, first_forwarded_sfd=left,
                               first_forwarded_wait=wait,
                               idle_latency=run.latency_for(hop.sent.frame))
                if wait > run.latency_for(hop.sent.frame) + 1:
                    env.fail(f"link change: round {marks['offset']}: the first frame after "
                             f"link-up waited {wait} cycles, {run.latency_for(hop.sent.frame)} "
                             f"through an idle egress")
            found.append(figures)
        return dict(rounds=found)

    await run.window("link_change", body, extra_forwarded=(3, 0))


# mode commits

async def next_tick(env):
    """The cycle of the next internal PPS tick, from the last pps_out edge seen."""
    period = env.parameters["PPS_PERIOD_NS"] // 16
    count = len(env.pps_times)
    while len(env.pps_times) == count:
        await env.wait_cycles(128)
    last = edge_index(env.clock, env.pps_times[-1])
    return last + period


async def commit_mode(run, transparent, traffic):
    """Write TC_CTRL.MODE and CTRL.COMMIT so the commit lands at a PPS tick, with
    `traffic(tick)` started before it. Returns the tick.

    A tick that the master's traffic leaves clear from 950 cycles before to 100 after
    is preferred, for a few periods. The checks hold for any tick.
    """
    env = run.env
    for _ in range(6):
        tick = await next_tick(env)
        if not run.master_zones(tick - 950, tick + 100):
            break
    await env.regs.update("TC_CTRL", MODE=int(transparent))
    await env.regs.update("CTRL", COMMIT=1)
    await traffic(tick)
    run.modes.append((tick, transparent))
    return tick


async def mode_to_boundary(run):
    """Commit boundary mode while a long frame is written and frames wait: all dropped and
    counted, nothing forwarded from the commit on, port 1 becomes MASTER."""
    env = run.env
    marks = {}

    async def traffic(tick):
        # the host frame takes about 380 cycles to pass s_axis and keeps the egress busy
        # from about 500 cycles before the tick to 250 after it
        await reach_cycle(env, tick - 900)
        since = now_fs()
        host = await run.host_frame(1)
        taken = env.cycles()
        marks["waiting"] = [run.inject(0, run.frame(t), tick - 330 + 45 * n)
                            for n, t in enumerate(("l2", "udp6"))]
        marks["long"] = run.inject(0, run.frame("udp", ptp.ANNOUNCE, extra=LONG_EXTRA), tick - 220)
        marks["after"] = [run.inject(0, run.frame("l2"), tick + 500)]
        marks["taken"] = taken
        marks["host_frame"] = (host, since)

    async def body():
        await run.wait_quiet(200)
        marks["tick"] = tick = await commit_mode(run, False, traffic)
        await reach_cycle(env, tick + 800)
        marks["host"] = run.host_span(1, *marks["host_frame"])
        states = []
        start = env.cycles()
        while env.cycles() - start < 8 * env.parameters["ANNOUNCE_INTERVAL_RESET"]:
            states = [await env.port_state(p) for p in range(2)]
            if states[1] == PS_MASTER:
                break
            await env.wait_cycles(SYNC_CYCLES // 2)
        marks["states"] = states
        marks["stage"] = STAGES.get((await env.status())["STAGE"])
        # the block serves port 1 as a boundary clock again
        await env.wait_cycles(2 * SYNC_CYCLES)
        return dict(check=check)

    def check(flows, delta):
        tick = marks["tick"]
        flow = flows[0]
        for frame in marks["waiting"] + [marks["long"]]:
            hop = flow.hop(frame)
            if hop is None or hop.forwarded:
                env.fail(f"mode to boundary: {describe(frame)}, stored or written at the "
                         f"commit, {'not taken as forwardable' if hop is None else 'forwarded'}")
        # every frame that arrived in transparent mode and did not leave was flushed
        held = len(flow.dropped())
        unsure = sum(1 for h in flow.maybe if not h.forwarded)
        if not held <= delta[0][tc.DROP_FLUSH] <= held + unsure or drops(delta[0]) != \
                delta[0][tc.DROP_FLUSH]:
            env.fail(f"mode to boundary: counters {delta[0]}, {held} frames of transparent "
                     f"mode did not leave ({unsure} more at the commit)")
        # Nothing is selected from the commit cycle on, so every forwarded SFD is at most
        # the selection distance after it, and before the block's own first Sync.
        late = [(h.egress_fs, h.egress) for h in flow.forwarded() + flow.maybe if h.forwarded
                and edge_index(env.clock, h.egress_fs - LANE_FS) > tick + SELECT_TO_SFD_MAX]
        own_syncs = [t for t, f in flow.own if tc.classify(f).msg_type == ptp.SYNC]
        for t, f in late[:3]:
            env.fail(f"mode to boundary: {describe(f)} left port 1 at cycle "
                     f"{edge_index(env.clock, t - LANE_FS)}, after the commit at {tick}")
        states = marks["states"]
        if states[0] != PS_SLAVE or states[1] != PS_MASTER or marks["stage"] != "LOCKED":
            env.fail(f"mode to boundary: port states {states}, stage {marks['stage']}, "
                     f"expected SLAVE and MASTER while LOCKED")
        if not own_syncs:
            env.fail("mode to boundary: port 1 sent no Sync of its own as MASTER")
        return dict(tick=tick, host=marks["host"], states=states, own_syncs=len(own_syncs))

    await run.window("mode_to_boundary", body)


async def mode_to_transparent(run):
    """Commit transparent mode while a long frame is written: that frame is not forwarded,
    frames after the commit are, and port 1 leaves MASTER for LISTENING at once."""
    env = run.env
    marks = {}

    async def traffic(tick):
        marks["long"] = run.inject(0, run.frame("l2", ptp.SYNC, extra=LONG_EXTRA), tick - 200)
        marks["after"] = [run.inject(0, run.frame(t), tick + 600 + 60 * n)
                          for n, t in enumerate(("l2", "udp", "udp6"))]

    async def body():
        await run.wait_quiet(200)
        marks["tick"] = tick = await commit_mode(run, True, traffic)
        await reach_cycle(env, tick - 30)
        polls = []
        while env.cycles() < tick + 300:
            state = await env.port_state(1)
            polls.append((env.apb.setup_cycle, state))
        marks["polls"] = polls
        await env.wait_cycles(1500)
        marks["states"] = [await env.port_state(p) for p in range(2)]
        marks["stage"] = STAGES.get((await env.status())["STAGE"])
        return dict(check=check)

    def check(flows, delta):
        tick = marks["tick"]
        hops = {h.sent.frame: h for h in flows[0].hops}
        if any(same_message(f, marks["long"]) for _, f in env.far[1].frames_in):
            env.fail("mode to transparent: the frame written across the commit was forwarded")
        for frame in marks["after"]:
            if frame not in hops or not hops[frame].forwarded:
                env.fail(f"mode to transparent: {describe(frame)} after the commit not forwarded")
        polls = marks["polls"]
        left = next((c for c, s in polls if s != PS_MASTER), None)
        if left is None or left > tick + 64 or any(s not in (PS_MASTER, PS_LISTENING) for c, s in polls):
            env.fail(f"mode to transparent: port 1 states around the commit at {tick}: "
                     f"{polls[:2]} ... {[p for p in polls if p[1] != PS_MASTER][:3]}")
        own = [(t, f) for t, f in flows[0].own
               if edge_index(env.clock, t - LANE_FS) > (left or tick) + SELECT_TO_SFD_MAX + 40]
        for t, f in own[:3]:
            if tc.classify(f).msg_type != ptp.FOLLOW_UP:
                env.fail(f"mode to transparent: port 1 sent its own {describe(f)} after it left "
                         f"MASTER at cycle {left}")
        states = marks["states"]
        if states[0] != PS_SLAVE or states[1] not in (PS_LISTENING, PS_PASSIVE) or \
                marks["stage"] != "LOCKED":
            env.fail(f"mode to transparent: port states {states}, stage {marks['stage']}")
        return dict(tick=tick, left_master=left, states=states)

    await run.window("mode_to_transparent", body)


# resets

async def pulse(env, signal, clock, value, cycles=16):
    await RisingEdge(clock)
    signal.value = value
    for _ in range(cycles):
        await RisingEdge(clock)
    await FallingEdge(clock)
    signal.value = 0


async def wait_link(env, port, limit=80_000):
    start = env.cycles()
    while not await env.regs.field("PORT_STATUS", "LINK_UP", port):
        await env.wait_cycles(128)
        if env.cycles() - start > limit:
            raise AssertionError(f"port {port} link not up {limit} cycles after its reset")


async def rx_reset_ingress(run):
    """rst_rx of port 1 while a long frame from its far end is on its RX frame bus: the
    frame is not forwarded, and forwarding in both directions resumes."""
    env = run.env
    dut = env.dut
    marks = {}

    async def body():
        start = await run.wait_quiet(1600)
        marks["long"] = run.inject(1, run.frame("l2", ptp.DELAY_REQ, extra=LONG_EXTRA), start + 40)
        await reach_cycle(env, start + 300)
        cut_fs = now_fs()
        await pulse(env, dut.rst_rx, dut.g_port[1].clk, 0b10)
        run.taps[1].cut(cut_fs, now_fs())
        await wait_link(env, 1)
        run.line_cuts[1].append((cut_fs, now_fs() + 200 * CYCLE_FS))
        marks["link_back"] = env.cycles()
        start = await run.wait_quiet(600)
        marks["after"] = [run.inject(1, run.frame("l2", ptp.DELAY_REQ), start + 40),
                          run.inject(0, run.frame("udp6"), start + 80)]
        await env.wait_cycles(500)
        return dict(check=check)

    def check(flows, delta):
        if any(same_message(f, marks["long"]) for _, f in env.far[0].frames_in):
            env.fail("rx reset of the ingress port: the frame it cut was forwarded")
        for d, frame in ((1, marks["after"][0]), (0, marks["after"][1])):
            hop = next((h for h in flows[d].hops if h.sent.frame == frame), None)
            if hop is None or not hop.forwarded:
                env.fail(f"rx reset of the ingress port: direction {d} does not forward "
                         f"{describe(frame)} after it")
        return dict(link_back=marks["link_back"])

    await run.window("rx_reset_ingress", body)


async def rx_reset_egress(run):
    """rst_rx of port 1 while a long forwarded frame leaves it and a Sync waits for it:
    the frame in flight may be cut but never leaves corrupt, the Sync is flushed."""
    env = run.env
    if run.latency is None:
        await run.measure_latency()
    dut = env.dut
    marks = {}

    async def body():
        start = await run.wait_quiet(2000)
        marks["long"] = run.inject(0, run.frame("l2", ptp.ANNOUNCE, extra=LONG_EXTRA), start + 40)
        marks["waiting"] = run.inject(0, run.frame("udp"), start + 600)
        egress = start + 40 + run.latency_for(marks["long"])
        await reach_cycle(env, egress + 150)
        cut_fs = now_fs()
        await pulse(env, dut.rst_rx, dut.g_port[1].clk, 0b10)
        run.taps[1].cut(cut_fs, now_fs())
        await wait_link(env, 1)
        run.line_cuts[1].append((cut_fs - 600 * CYCLE_FS, now_fs() + 200 * CYCLE_FS))
        start = await run.wait_quiet(600)
        marks["after"] = run.inject(0, run.frame("l2"), start + 40)
        await env.wait_cycles(500)
        return dict(check=check)

    def check(flows, delta):
        flow = flows[0]
        waiting, after, long = (flow.hop(marks[n]) for n in ("waiting", "after", "long"))
        if waiting is None or waiting.forwarded:
            env.fail("rx reset of the egress port: the Sync waiting for it was forwarded")
        if after is None or not after.forwarded:
            env.fail("rx reset of the egress port: forwarding did not resume after link up")
        if long is None:
            env.fail("rx reset of the egress port: the long frame never reached the block")
            return {}
        if delta[0][tc.DROP_FLUSH] < 1:
            env.fail(f"rx reset of the egress port: CNT_TC_DROP_FLUSH_0 went up by "
                     f"{delta[0][tc.DROP_FLUSH]}")
        return dict(long_forwarded=long.forwarded)

    # the long frame is selected and counted, but cut on the line
    await run.window("rx_reset_egress", body, extra_forwarded=(1, 0))


async def ref_reset(run):
    """rst_ref while a long forwarded frame leaves port 1 and a Sync waits: nothing partial or
    stale leaves, the unit and its counters are cleared, and forwarding recovers once the
    mode is committed again."""
    env = run.env
    dut = env.dut
    regs = env.regs
    found = {}
    if run.latency is None:
        await run.measure_latency()
    start = await run.wait_quiet(2000)
    since = now_fs()
    long = run.inject(0, run.frame("l2", ptp.ANNOUNCE, extra=LONG_EXTRA), start + 40)
    waiting = run.inject(0, run.frame("l2"), start + 600)
    egress = start + 40 + run.latency_for(long)
    await reach_cycle(env, egress + 150)
    cut_fs = now_fs()
    dut.rst_ref.value = 1
    run.modes.append((env.cycles(), False))
    for _ in range(20):
        await RisingEdge(dut.clk_ref)
    env.spi_base = int(dut.u_loop.u_plant.spi_violations.value)
    await FallingEdge(dut.clk_ref)
    dut.rst_ref.value = 0
    counters = await read_counters(env)
    residence = [await regs.read(f"TC_RESIDENCE_{half}_{d}") for d in range(2) for half in ("LO", "HI")]
    mode = await regs.read("TC_CTRL")
    found.update(counters=counters, residence=residence, mode=mode)
    if any(v for d in counters for v in d.values()) or any(residence) or mode:
        env.fail(f"rst_ref did not clear the unit: counters {counters}, residence {residence}, "
                 f"TC_CTRL {mode}")
    env.tod_reads.clear()
    if not env.an:
        for port in range(2):
            await regs.update("PORT_CTRL", port, AN_ENABLE=0)
    for port in range(2):
        await run.bench.program_port(port)
    await regs.update("TC_CTRL", MODE=1)
    await env.commit()
    run.modes.append((env.cycles(), True))
    await regs.write("IRQ_MASK", regs.map.compose("IRQ_MASK", IRQ_MASK=1 << 8))
    for port in range(2):
        await wait_link(env, port)
    for port in range(2):
        run.line_cuts[port].append((cut_fs - 600 * CYCLE_FS, now_fs()))

    # general frames are forwarded before the lock, event frames once locked
    async def general():
        start = await run.wait_quiet(600)
        found["general"] = [run.inject(0, run.frame(t, ptp.FOLLOW_UP), start + 40 + 60 * n)
                            for n, t in enumerate(("l2", "udp", "udp6"))]
        await env.wait_cycles(600)
        return dict(check=lambda flows, delta: {
            "general_forwarded": [h.forwarded for h in flows[0].hops if h.sent.frame in found["general"]]})

    # Before the lock the local clock is trimmed and aligned, so the residence of the
    # master's Syncs is checked only for its scale.
    await run.window("ref_reset_general", general, tolerance_ps=100_000)
    if not all(run.results["ref_reset_general"]["general_forwarded"] or [False]):
        env.fail(f"after rst_ref: general frames not forwarded: "
                 f"{run.results['ref_reset_general']['general_forwarded']}")
    await cold_lock(env, run.bound, env.far[0].serdes.divider, name="tc_faults_ref")

    async def events():
        start = await run.wait_quiet(600)
        found["events"] = [run.inject(0, run.frame(t), start + 40 + 60 * n)
                           for n, t in enumerate(("l2", "udp", "udp6"))]
        await env.wait_cycles(600)
        return dict(check=lambda flows, delta: {
            "events_forwarded": [h.forwarded for h in flows[0].hops if h.sent.frame in found["events"]]})

    await run.window("ref_reset_events", events)
    if not all(run.results["ref_reset_events"]["events_forwarded"] or [False]):
        env.fail(f"after rst_ref and the lock: Syncs not forwarded: "
                 f"{run.results['ref_reset_events']['events_forwarded']}")
    for frame in (long, waiting):
        stale = [t for t, f in env.far[1].frames_in if t > cut_fs and f[:48] == frame[:48]]
        if stale:
            env.fail(f"after rst_ref: {describe(frame)}, stored before it, left port 1")
    run.line_errors("ref_reset", since, now_fs())
    found.pop("general", None)
    found.pop("events", None)
    run.results["ref_reset"] = found


# the simulations

def selected(names):
    """Scenarios to run, all unless SQ_TC_FAULTS names some (a development aid)."""
    wanted = os.environ.get("SQ_TC_FAULTS")
    return [(n, s) for n, s in names if not wanted or n in wanted.split(",")]


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_tc_faults_group(dut):
    """Every fault scenario of the transparent clock, on one lock."""
    env, run = await start(dut, 71)
    try:
        await run_scenarios(env, selected([
            ("test_tc_step_sweep", lambda: step_sweep(run)),
            ("test_tc_step_while_waiting", lambda: step_while_waiting(run)),
            ("test_tc_servo_step", lambda: servo_step(run)),
            ("test_tc_max_residence", lambda: max_residence(run)),
            ("test_tc_link_down", lambda: link_down(run)),
            ("test_tc_link_change", lambda: link_change(run)),
            ("test_tc_mode_to_boundary", lambda: mode_to_boundary(run)),
            ("test_tc_mode_to_transparent", lambda: mode_to_transparent(run)),
            ("test_tc_rx_reset_ingress", lambda: rx_reset_ingress(run)),
            ("test_tc_rx_reset_egress", lambda: rx_reset_egress(run)),
            ("test_tc_ref_reset", lambda: ref_reset(run)),
        ]), ready=lambda: tc_ready(run))
    finally:
        run.results["cycles_per_second"] = env.cycles_per_second()
        write_results("tc_faults", run.results)

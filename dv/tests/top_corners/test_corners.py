"""Domain resets, link-ups and time steps placed on awkward cycles, seen at the block's ports."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_oc_extra"))

from env import Env  # noqa: E402
from sqmodel.timefmt import NS_PER_SEC  # noqa: E402
from test_top import drain_events, lock_link, write_results  # noqa: E402
from cycles import apb_write_at, current_cycle, reach_cycle  # noqa: E402

CODE_LINK_DOWN = 0x01
CODE_CHANNEL_LOST = 0x51
CODE_LINK_UP = 0x80
FRAME_BITS = 24
FRAME_MAX_CYCLES = 104
CENTRE_CODE = 0x8000


def ports_of(dut):
    return int(dut.NUM_PORTS.value)


def build_values(dut):
    """The parameters of the build under test, as the testbench was given them."""
    names = ("DMTD_LOG2N", "PPS_PERIOD_NS", "LINK_TIMER_CYCLES", "SYNC_INTERVAL_RESET",
             "ANNOUNCE_INTERVAL_RESET")
    return {name: int(getattr(dut, name).value) for name in names}


async def in_cycle(env, cycle):
    """Return just after the edge that starts `cycle`, out of the read-only phase.

    The caller may already sit in that cycle, as it does right after a monitor event.
    """
    if env.cycles() - 1 != cycle:
        await reach_cycle(env, cycle)
    await Timer(2, "ns")


async def ref_reset(env, first_edge, edges):
    """rst_ref sampled high by the clk_ref edges first_edge to first_edge + edges - 1."""
    await in_cycle(env, first_edge - 1)
    env.dut.rst_ref.value = 1
    await in_cycle(env, first_edge + edges - 1)
    env.dut.rst_ref.value = 0


async def commit_now(env):
    """Commit the shadow set without waiting a whole PPS period of a long-period build.

    With a period above 1 ms we set the time 1,000 cycles short of a period boundary, so
    that the tick that copies the set comes soon. Time is not valid yet, so the set is taken.
    """
    regs = env.regs
    period = env.parameters["PPS_PERIOD_NS"]
    limit = 8_000
    await regs.update("CTRL", COMMIT=1)
    if period > 1_000_000:
        await regs.write("TOD_SET_NS", period - 16_000)
        await regs.write("TOD_SET_SEC_LO", 1)
        await regs.write("TOD_SET_SEC_HI", 0)
        await regs.write("TOD_CMD", regs.map.compose("TOD_CMD", SET=1))
    else:
        limit += period // 16
    start = env.cycles()
    while (await env.status())["COMMIT_PENDING"]:
        if env.cycles() - start > limit:
            raise AssertionError("configuration commit never applied")
        await env.wait_cycles(200)


def finish(env, name, results, failures):
    results["cycles"] = env.cycles() - env.sim_start
    results["cycles_per_second"] = env.cycles_per_second()
    write_results(name, results)
    failures = failures + env.failures
    assert not failures, "; ".join(failures[:10])


# DAC frames across a reference-domain reset

class SpiWatch:
    """Frames of one DAC, decoded from its pins after every clk_ref edge."""

    def __init__(self, name, sclk, mosi, cs_n):
        self.name = name
        self.pins = (sclk, mosi, cs_n)
        self.previous = None
        self.frame = None
        self.last_fall = None
        self.frames = []
        self.errors = []
        self.opened = Event()

    def sample(self, cycle):
        sclk, mosi, cs_n = (int(pin.value) for pin in self.pins)
        if self.previous is None:
            self.previous = (sclk, mosi, cs_n)
            return
        old_sclk, old_mosi, old_cs_n = self.previous
        self.previous = (sclk, mosi, cs_n)
        if old_sclk and not sclk:
            self.last_fall = cycle

        # the DAC shifts in the level that mosi had before the rising edge
        if self.frame is not None and not old_sclk and sclk:
            self.frame["bits"] += 1
            self.frame["word"] = (self.frame["word"] << 1) | old_mosi

        if old_cs_n and not cs_n:
            self.frame = dict(start=cycle, bits=0, word=0)
            self.opened.set()
        elif not old_cs_n and cs_n and self.frame is not None:
            self.close(cycle, old_sclk, sclk)
        elif self.frame is not None and cycle - self.frame["start"] > FRAME_MAX_CYCLES:
            self.errors.append(f"{self.name} DAC: cs_n low for more than {FRAME_MAX_CYCLES} "
                               f"cycles from cycle {self.frame['start']}")
            self.frame = None

    def close(self, cycle, old_sclk, sclk):
        frame = self.frame
        self.frame = None
        frame.update(end=cycle, last_fall=self.last_fall)
        self.frames.append(frame)
        where = f"{self.name} DAC frame from cycle {frame['start']} to {cycle}"
        if frame["bits"] != FRAME_BITS:
            self.errors.append(f"{where}: {frame['bits']} sclk cycles, not {FRAME_BITS}")
        elif frame["word"] != CENTRE_CODE:
            self.errors.append(f"{where}: word {frame['word']:#08x}, the centre code expected")
        if old_sclk or sclk or self.last_fall is None or cycle - self.last_fall < 1:
            self.errors.append(f"{where}: cs_n rose {cycle - (self.last_fall or 0)} cycles "
                               f"after the last falling edge of sclk, sclk {old_sclk} then {sclk}")


async def watch_dacs(env, watches):
    while True:
        cycle = await current_cycle(env)
        for watch in watches:
            watch.sample(cycle)


# Offsets of the reset from the cs_n fall, in cycles. sclk rises at 4b + 3 and falls at
# 4b + 5, so 13 is the fall after three bits and 14 the edge right after it.
RESET_OFFSETS = list(range(1, 19)) + [30, 50, 95, 96, 97, 98, 99]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_dac_frames_across_ref_reset(dut):
    """rst_ref for two cycles at every point of a DAC frame, on both DACs."""
    env = Env(dut, role="master", num_ports=ports_of(dut), seed=51, link=lock_link(),
              parameters=build_values(dut))
    await env.start()
    watches = dict(main=SpiWatch("main", dut.main_dac_sclk, dut.main_dac_mosi, dut.main_dac_cs_n),
                   helper=SpiWatch("helper", dut.helper_dac_sclk, dut.helper_dac_mosi,
                                   dut.helper_dac_cs_n))
    cocotb.start_soon(watch_dacs(env, list(watches.values())))
    failures = []

    # Every reset starts a new frame on both DACs, and the next trial cuts that frame. The
    # first reset falls between frames.
    await env.wait_cycles(300)
    now = await current_cycle(env)
    await ref_reset(env, now + 2, 2)
    since = now + 2

    trials = []
    for name in ("helper", "main"):
        watch = watches[name]
        for offset in RESET_OFFSETS:
            while watch.frame is None or watch.frame["start"] < since:
                watch.opened.clear()
                await with_timeout(watch.opened.wait(), 400 * 16, "ns")
            start = watch.frame["start"]
            await ref_reset(env, start + offset, 2)
            since = start + offset
            trials.append((name, offset, start))

    # the frames after the last reset must be whole on both DACs
    for _ in range(400):
        await current_cycle(env)
        if all(any(f["start"] >= since and f["bits"] == FRAME_BITS for f in w.frames)
               for w in watches.values()):
            break
    else:
        failures.append("no whole frame on both DACs within 400 cycles of the last reset")

    await env.wait_cycles(200)
    for watch in watches.values():
        failures += watch.errors
    results = dict(trials=len(trials), offsets=RESET_OFFSETS,
                   frames={name: len(w.frames) for name, w in watches.items()},
                   short_frames={name: sum(f["bits"] != FRAME_BITS for f in w.frames)
                                 for name, w in watches.items()})
    finish(env, "dac_frames_across_ref_reset", results, failures)


# Link-ups with auto-negotiation off

LINK_UPS = 20


async def link_state(env):
    return [await env.regs.field("PORT_STATUS", "LINK_UP", port) for port in range(env.num_ports)]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_link_up_an_off_relinks(dut):
    """Twenty clean link-ups with auto-negotiation off, each with a new word-divider phase."""
    ports = ports_of(dut)
    env = Env(dut, role="master", num_ports=ports, seed=52, link=lock_link(),
              parameters=build_values(dut))
    for far in env.far:
        far.an.enabled = False
        far.an.restart()
    await env.start()
    for port in range(ports):
        await env.regs.update("PORT_CTRL", port, AN_ENABLE=0)
    await commit_now(env)
    for port in range(ports):
        if await env.regs.field("PORT_CTRL", "AN_ENABLE", port):
            raise AssertionError(f"PORT_CTRL.AN_ENABLE of port {port} reads 1 after the commit")
    await drain_events(env)

    failures = []
    link_ups = []
    for trial in range(LINK_UPS):
        dividers = [(7 * trial + 3 + 9 * port) % 20 for port in range(ports)]
        for port in range(ports):
            env.connect(port, dividers[port])
        start = env.cycles()
        while not all(await link_state(env)):
            if env.cycles() - start > 20_000:
                raise AssertionError(f"link-up {trial} (dividers {dividers}): LINK_UP "
                                     f"{await link_state(env)} after 20,000 cycles")
            await env.wait_cycles(64)
        up_cycles = env.cycles() - start
        await env.wait_cycles(1_000)
        records = await drain_events(env)
        codes = [(hex(r["code"]), r["port"]) for r in records]
        link_ups.append(dict(dividers=dividers, cycles=up_cycles, events=codes))
        for port in range(ports):
            ups = sum(r["code"] == CODE_LINK_UP and r["port"] == port for r in records)
            downs = sum(r["code"] == CODE_LINK_DOWN and r["port"] == port for r in records)
            if ups != 1 or downs:
                failures.append(f"link-up {trial} of port {port} (divider {dividers[port]}): "
                                f"{ups} link-up and {downs} link-down records, log {codes}")

        for port in range(ports):
            env.disconnect(port)
        start = env.cycles()
        while any(await link_state(env)):
            if env.cycles() - start > 20_000:
                raise AssertionError(f"LINK_UP still set 20,000 cycles after link-up {trial} "
                                     f"was cut")
            await env.wait_cycles(64)
        await env.wait_cycles(500)
        await drain_events(env)

    results = dict(link_ups=link_ups)
    finish(env, "link_up_an_off_relinks", results, failures)


# One-cycle rst_ref while DDMTD channel-lost records are written

async def raise_dmtd_reset(env):
    """Raise rst_dmtd between two clk_dmtd edges; return the clk_ref cycle it rose in."""
    await FallingEdge(env.dut.clk_dmtd)
    env.dut.rst_dmtd.value = 1
    return env.cycles() - 1


async def lower_dmtd_reset(env, edges):
    for _ in range(edges):
        await RisingEdge(env.dut.clk_dmtd)
    await FallingEdge(env.dut.clk_dmtd)
    env.dut.rst_dmtd.value = 0


async def control_lost(env, failures, beat, what):
    """rst_dmtd alone must log every DDMTD channel lost, which shows the stimulus works."""
    await raise_dmtd_reset(env)
    await lower_dmtd_reset(env, 16)
    await env.wait_cycles(200)
    records = await drain_events(env)
    channels = {r["port"] for r in records if r["code"] == CODE_CHANNEL_LOST}
    if channels != set(range(env.num_ports + 1)):
        failures.append(f"{what}: rst_dmtd alone logged channel-lost records for channels "
                        f"{sorted(channels)}, every one of 0 to {env.num_ports} expected, log "
                        f"{[(hex(r['code']), r['port']) for r in records]}")
    await env.wait_cycles(3 * beat)


async def log_at_reset(env, edge):
    """The event log as the rst_ref edge `edge` of ref_reset finds it."""
    log = env.dut.u_dut.u_fault.u_event_log
    await in_cycle(env, edge - 1)
    await ReadOnly()
    state = dict(rst_ref=int(env.dut.rst_ref.value), pending=int(log.pending_reg.value),
                 push=int(log.push.value), lost=int(env.dut.u_dut.evt_dmtd_lost.value),
                 level=int(log.level_reg.value))
    state["met"] = bool(state["pending"] or state["lost"])
    return state


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_event_log_ref_reset_pulse(dut):
    """rst_ref for one cycle 2 to 8 cycles after rst_dmtd rose, while the lost records go in."""
    env = Env(dut, role="master", num_ports=ports_of(dut), seed=53, link=lock_link(),
              parameters=build_values(dut))
    await env.start()
    beat = (1 << env.parameters["DMTD_LOG2N"]) + 1
    failures = []
    await env.wait_cycles(3 * beat + 200)
    await drain_events(env)
    await control_lost(env, failures, beat, "before the trials")

    trials = []
    for delay in range(2, 9):
        rose = await raise_dmtd_reset(env)
        lower = cocotb.start_soon(lower_dmtd_reset(env, 16))
        seen = cocotb.start_soon(log_at_reset(env, rose + delay))
        await ref_reset(env, rose + delay, 1)
        at_reset = await seen
        await lower
        # the ref reset clears the log, and the lost level stays high from it to the next tag
        await env.wait_cycles(3 * beat)
        status = await env.regs.read("EVT_STATUS")
        level = env.regs.map.extract("EVT_STATUS", "LEVEL", status)
        empty = env.regs.map.extract("EVT_STATUS", "EMPTY", status)
        trials.append(dict(delay=delay, level=level, empty=empty, at_reset=at_reset))
        if not at_reset["rst_ref"]:
            failures.append(f"rst_ref {delay} cycles after rst_dmtd: the log was read in a "
                            f"cycle without the reset, {at_reset}")
        if level or not empty:
            records = await drain_events(env)
            failures.append(f"rst_ref {delay} cycles after rst_dmtd: log LEVEL {level} EMPTY "
                            f"{empty} after the reset, records "
                            f"{[(hex(r['code']), r['port']) for r in records]}")

    # a reset before or after the records says nothing about the race
    met = [t["delay"] for t in trials if t["at_reset"]["met"]]
    dut._log.info(f"rst_ref met a lost record pending or arriving in {len(met)} of {len(trials)} "
                  f"trials, delays {met}")
    if not met:
        failures.append(f"rst_ref met no lost record pending or arriving in any of the "
                        f"{len(trials)} trials, log at each reset "
                        f"{[(t['delay'], t['at_reset']) for t in trials]}")

    await control_lost(env, failures, beat, "after the trials")
    finish(env, "event_log_ref_reset_pulse", dict(trials=trials, met=met), failures)


# Forward step of one PPS period landing beside a free-running tick

STEP_LATENCY = 33
REDUCTION_CYCLES = {64_000: 14, NS_PER_SEC: 0}


async def sample_pps(env, first, last):
    await reach_cycle(env, first - 1)
    trace = {}
    while True:
        cycle = await current_cycle(env)
        trace[cycle] = int(env.dut.pps_out.value)
        if cycle >= last:
            return trace


async def tod_ns_at(env, setup_cycle):
    """TOD_NS read whose setup cycle is exactly `setup_cycle`; the snapshot in ns."""
    dut = env.dut
    regs = env.regs
    async with env.apb.lock:
        await in_cycle(env, setup_cycle)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = regs.map.address("TOD_NS")
        await RisingEdge(dut.clk_ref)
        await Timer(2, "ns")
        dut.s_apb_penable.value = 1
        await ReadOnly()
        if env.cycles() - 1 != setup_cycle + 1 or dut.s_apb_pready.value != 1:
            raise AssertionError(f"TOD_NS read missed its access cycle {setup_cycle + 1}")
        ns = int(dut.s_apb_prdata.value)
        await RisingEdge(dut.clk_ref)
        await Timer(2, "ns")
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
    sec = await regs.read("TOD_SEC_LO") | ((await regs.read("TOD_SEC_HI") & 0xFFFF) << 32)
    return sec * NS_PER_SEC + ns


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_step_lands_beside_pps_tick(dut):
    """Host steps of +1 PPS period landing one cycle after and one cycle before a tick."""
    env = Env(dut, role="master", num_ports=ports_of(dut), seed=54, link=lock_link(),
              parameters=build_values(dut))
    await env.start()
    regs = env.regs
    period = env.parameters["PPS_PERIOD_NS"]
    if period not in REDUCTION_CYCLES:
        raise AssertionError(f"no PPS reduction count known for a period of {period} ns")
    landing_delay = STEP_LATENCY + REDUCTION_CYCLES[period]
    period_cycles = period // 16
    width = await regs.read("PPS_WIDTH")
    if not 4 <= width < period_cycles - 8:
        raise AssertionError(f"PPS_WIDTH {width} leaves no room to see the pulse end")
    await regs.write("TOD_STEP_LO", period)
    await regs.write("TOD_STEP_HI", 0)
    failures = []
    cases = []

    # landing next to tick T: ticks at T and T + 1 when it lands at T + 1, at T - 1 and T
    # when it lands at T - 1
    for name, shift in (("after", 1), ("before", -1)):
        cycle, ts, _ = await env.read_tod()
        if ts.frac:
            raise AssertionError(f"snapshot {ts} carries a fraction, the time is off the grid")
        anchor = ts.sec * NS_PER_SEC + ts.ns
        tick = cycle + (-anchor % period) // 16
        while tick - env.cycles() < 400:
            tick += period_cycles
        landing = tick + shift
        ticks = sorted({tick, landing})
        sampler = cocotb.start_soon(sample_pps(env, ticks[0] - 3, ticks[1] + width + 3))
        await apb_write_at(env, "TOD_CMD", regs.map.compose("TOD_CMD", STEP=1),
                           landing - landing_delay)
        # a snapshot at the landing cycle, or the one before it, shows where the step landed
        probe = landing if shift > 0 else landing - 1
        seen = await tod_ns_at(env, probe)
        free = anchor + 16 * (probe - cycle)
        wanted = free + period if probe >= landing else free
        if seen != wanted:
            failures.append(f"step landing {name} a tick: TOD_NS for cycle {probe} reads {seen}, "
                            f"{wanted} expected with the landing at cycle {landing}")
        trace = await sampler

        wrong = [(c, level) for c, level in sorted(trace.items())
                 if level != int(ticks[0] <= c < ticks[1] + width)]
        if wrong:
            failures.append(f"step landing {name} a tick: pps_out should be high from cycle "
                            f"{ticks[0]} to {ticks[1] + width - 1} (ticks {ticks}, width "
                            f"{width}), first wrong cycles {wrong[:4]}")
        later = await sample_pps(env, tick + period_cycles - 2, tick + period_cycles)
        if [later[c] for c in sorted(later)] != [0, 0, 1]:
            failures.append(f"step landing {name} a tick: the next pulse should start at cycle "
                            f"{tick + period_cycles}, pps_out {later}")
        cases.append(dict(case=name, tick=tick, landing=landing, snapshot=seen,
                          high_cycles=sum(trace.values())))

    finish(env, "step_lands_beside_pps_tick", dict(cases=cases, width=width), failures)

"""Closed-loop runs of the servo and the fault manager on a beat-level plant."""

import csv
import math
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

LOG2N = 8
N = 1 << LOG2N
BEAT = N + 1
BEATS_PER_SYNC = 16
SYNC = BEAT * BEATS_PER_SYNC
CYCLE_NS = 16.0
LSB_NS = CYCLE_NS / N
UNITS_PER_NS = 1 << 16
PPM_PER_CODE = 20.0 / 65536
DAC_CENTRE = 32768
DAC_RANGE = (0x2000, 0xE000)

FREE_RUN, HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE, LOCKED, HOLDOVER = range(6)
STAGES = ["FREE_RUN", "HELPER_ACQUIRE", "MAIN_ACQUIRE", "TIME_ACQUIRE", "LOCKED", "HOLDOVER"]
EVT_STAGE_TIMEOUT, EVT_LOCK_LOST, EVT_SATURATION = 0x78, 0x79, 0x60

# Reset values of the fault manager registers in the test build, except the
# time timeout, which is kept at 16 Sync intervals so that every slew longer
# than that depends on the progress restart.
HELPER_TIMEOUT = 64 * BEAT
MAIN_TIMEOUT = 128 * BEAT
TIME_TIMEOUT = 16 * 4096
TIME_LOCK_THR = 0x10000


def register_reset(name):
    root = Path(__file__).resolve().parents[3]
    with open(root / "doc" / "registers.csv", newline="") as handle:
        row = next(r for r in csv.DictReader(handle) if r["register"] == name)
    return int(row["reset"], 0)


def shipped_parameters():
    root = Path(__file__).resolve().parents[3]
    params = {}
    for line in (root / "rtl" / "sq_ptp_test.f").read_text().splitlines():
        if line.startswith("-G"):
            key, value = line[2:].split("=", 1)
            params[key] = int(value, 0)
    return params


class Loop:
    """The plant, advanced once per beat.

    The VCXO and the helper move with their own offsets and the codes the
    servo last sent, and the DDMTD tags and phase come from the edge
    positions. An offset with measurement noise arrives once per Sync
    interval of 16 beats. A step lands on the time error and advances the
    epoch, and offsets resume two Sync intervals later, as after the delay
    engine's window clears.
    """

    def __init__(self, dut, seed, sigma_ps=35.0, vcxo_ppm=2.0, helper_ppm=-1.5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sigma_ns = sigma_ps * 1e-3
        self.offset_sigma_ns = math.sqrt(2.0) * math.hypot(self.sigma_ns, LSB_NS / math.sqrt(12))
        self.vcxo_ppm = vcxo_ppm
        self.helper_ppm = helper_ppm
        self.cycle = 0
        self.beats = 0
        self.error_ns = 0.0
        self.helper_ns = 0.0
        self.link_ns = self.rng.uniform(0, CYCLE_NS)
        self.epoch = 0
        self.offsets_from = None
        self.stages = []
        self.events = []
        self.steps = []
        self.progress = []
        self.refused = []

    def apply_config(self):
        dut = self.dut
        shipped = shipped_parameters()
        values = dict(
            cfg_helper_kp=shipped["HELPER_KP_RESET"], cfg_helper_ki=shipped["HELPER_KI_RESET"],
            cfg_main_kp=shipped["MAIN_KP_RESET"], cfg_main_ki=shipped["MAIN_KI_RESET"],
            cfg_time_kp=shipped["TIME_KP_RESET"], cfg_time_ki=shipped["TIME_KI_RESET"],
            cfg_dac_min=DAC_RANGE[0], cfg_dac_max=DAC_RANGE[1],
            cfg_slew_limit=shipped["SLEW_LIMIT_RESET"], cfg_step_threshold=64,
            cfg_helper_timeout=HELPER_TIMEOUT, cfg_main_timeout=MAIN_TIMEOUT,
            cfg_time_timeout=TIME_TIMEOUT, cfg_phase_jump_thr=register_reset("PHASE_JUMP_THR"),
            cfg_helper_lock_thr=0x40000, cfg_helper_lock_count=16,
            cfg_main_lock_thr=0x4000, cfg_main_lock_count=16,
            cfg_time_lock_thr=TIME_LOCK_THR, cfg_time_lock_count=4)
        for name, value in values.items():
            getattr(dut, name).value = value
        self.slew_limit = values["cfg_slew_limit"]

    async def reset(self, time_valid):
        dut = self.dut
        self.apply_config()
        for name in ("tag_valid", "tag", "phase_valid", "phase", "link_up", "off_valid",
                     "off_value", "off_outlier", "off_epoch", "tod_epoch", "servo_step_refused",
                     "servo_step_dropped", "evt_pop"):
            getattr(dut, name).value = 0
        dut.on_grid.value = 1
        dut.time_valid.value = int(time_valid)
        dut.rst.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
        dut.por.value = 0
        for _ in range(2):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        await RisingEdge(dut.clk)
        self.cycle += 5

    async def edge(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1

    async def pulse(self, valid, value_name=None, value=0):
        dut = self.dut
        if value_name is not None:
            getattr(dut, value_name).value = value
        getattr(dut, valid[0]).value = valid[1]
        await self.edge()
        getattr(dut, valid[0]).value = 0

    def codes(self):
        return int(self.dut.sts_main_dac.value), int(self.dut.sts_helper_dac.value)

    def tags(self):
        noise = self.rng.gauss(0.0, self.sigma_ns)
        rx = math.floor((self.helper_ns + self.link_ns + noise) / LSB_NS) % N
        ref = math.floor((self.helper_ns - self.error_ns) / LSB_NS) % N
        return ref, rx, (rx - ref) % N

    def offset_units(self):
        measured = self.error_ns + self.rng.gauss(0.0, self.offset_sigma_ns)
        return int(round(measured * UNITS_PER_NS))

    def link(self, up):
        self.dut.link_up.value = int(up)
        self.offsets_from = self.beats + 2 * BEATS_PER_SYNC if up else None

    async def watch(self, cycles):
        """Follow the servo for a few cycles after an offset: steps and slew progress."""
        dut = self.dut
        for _ in range(cycles):
            await self.edge()
            await ReadOnly()
            if int(dut.servo_step_valid.value):
                step = int(dut.servo_step_ns.value)
                step -= (1 << 64) if step >> 63 else 0
                self.steps.append((self.cycle, step, self.error_ns))
            if int(dut.slew_progress.value):
                self.progress.append(self.cycle)
        await self.edge()

    async def land_steps(self, handled):
        dut = self.dut
        for _, step, _ in self.steps[handled:]:
            if step < 0 and int(dut.time_valid.value):
                self.refused.append(step)
                await self.pulse(("servo_step_refused", 1))
                continue
            self.error_ns += step
            self.epoch = (self.epoch + 1) % 16
            dut.tod_epoch.value = self.epoch
            self.offsets_from = self.beats + 2 * BEATS_PER_SYNC
        return len(self.steps)

    async def beat(self):
        """One beat: plant, tags and phase, the stage, the log and, once per
        Sync interval, an offset."""
        dut = self.dut
        start = self.cycle
        main_code, helper_code = self.codes()
        # ppm times ns gives fs
        period_ns = BEAT * CYCLE_NS
        self.error_ns += (self.vcxo_ppm + (main_code - DAC_CENTRE) * PPM_PER_CODE) * period_ns * 1e-6
        self.helper_ns += (self.helper_ppm + (helper_code - DAC_CENTRE) * PPM_PER_CODE) * period_ns * 1e-6
        self.beats += 1

        ref, rx, phase = self.tags()
        dut.tag.value = ref | (rx << LOG2N)
        await self.pulse(("tag_valid", 1))
        await self.pulse(("tag_valid", 2))
        await self.pulse(("phase_valid", 1), "phase", phase)

        await ReadOnly()
        stage = int(dut.stage.value)
        if not self.stages or self.stages[-1][1] != stage:
            self.stages.append((self.cycle, stage))
        empty = int(dut.evt_empty.value)
        head = int(dut.evt_head.value)
        await self.edge()
        if not empty:
            self.events.append((self.cycle, head >> 120, head & 0xFFFF_FFFF))
            await self.pulse(("evt_pop", 1))

        if self.offsets_from is not None and self.beats >= self.offsets_from and \
                self.beats % BEATS_PER_SYNC == 0:
            handled = len(self.steps)
            dut.off_epoch.value = self.epoch
            await self.pulse(("off_valid", 1), "off_value", self.offset_units() & ((1 << 64) - 1))
            await self.watch(160)
            await self.land_steps(handled)

        # land half a cycle before the last edge of the beat, then take that edge
        remaining = BEAT - (self.cycle - start)
        await Timer((remaining - 1) * CYCLE_NS + CYCLE_NS / 2, unit="ns")
        await self.edge()
        self.cycle = start + BEAT

    def stage(self):
        return self.stages[-1][1] if self.stages else FREE_RUN

    async def run_until(self, stage, syncs):
        for _ in range(syncs * BEATS_PER_SYNC):
            await self.beat()
            if self.stage() == stage:
                return True
        return False

    def history(self):
        return [(c, STAGES[s]) for c, s in self.stages]

    def check_one_pass(self, label, start_cycle):
        """Every stage after start_cycle in order, once each, ending LOCKED,
        with no timeout or loss in the log, inside the sequencer bound."""
        stages = [(c, s) for c, s in self.stages if c >= start_cycle]
        walk = [s for _, s in stages]
        assert walk and walk[-1] == LOCKED, f"{label}: no LOCKED, stages {self.history()[-8:]}"
        acquiring = [s for s in walk if s != LOCKED]
        expected = [s for s in (HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE) if s in acquiring]
        assert acquiring == expected and acquiring[0] == HELPER_ACQUIRE, \
            f"{label}: more than one pass, stages {[(c, STAGES[s]) for c, s in stages]}"
        codes = [code for c, code, _ in self.events if c >= start_cycle]
        assert EVT_STAGE_TIMEOUT not in codes and EVT_LOCK_LOST not in codes, \
            f"{label}: log codes {[hex(c) for c in codes]}"
        assert not self.refused, f"{label}: backward steps requested while time was valid"
        begin = stages[0][0]
        entered_time = next(c for c, s in stages if s == TIME_ACQUIRE)
        locked = stages[-1][0]
        pulses = [c for c in self.progress if entered_time <= c <= locked]
        credit = (pulses[-1] - entered_time + 1) if pulses else 0
        bound = HELPER_TIMEOUT + MAIN_TIMEOUT + TIME_TIMEOUT + 3 + credit
        # the stage is sampled once per beat
        assert locked - begin <= bound + BEAT, \
            f"{label}: LOCKED {locked - begin} cycles after acquisition began, bound {bound}"
        return dict(lock_syncs=(locked - begin) / SYNC, time_syncs=(locked - entered_time) / SYNC,
                    pulses=len(pulses))

    async def settle(self, syncs):
        errors = []
        for _ in range(syncs * BEATS_PER_SYNC):
            await self.beat()
            assert self.stage() == LOCKED, f"left LOCKED: {self.history()[-4:]}"
            if self.beats % BEATS_PER_SYNC == 0:
                errors.append(self.error_ns)
        return sum(errors) / len(errors)

    async def first_lock(self, settle_syncs):
        # link up from 3 ns behind
        self.error_ns = -3.0
        for _ in range(4):
            await self.beat()
        self.link(True)
        assert await self.run_until(LOCKED, 60), f"first lock: {self.history()}"
        await self.settle(settle_syncs)


async def start_clock(dut):
    dut.rst.value = 1
    dut.por.value = 1
    cocotb.start_soon(Clock(dut.clk, int(CYCLE_NS), unit="ns").start())
    await Timer(1, unit="ns")


@cocotb.test()
async def cold_start_one_pass(dut):
    """Cold starts from sub-cycle offsets of 0, 4, 8, 12 and 15 ns behind the
    master (as the coarse set leaves them), from 545.7 ns behind, and with
    time not yet valid from 9.5 ns and 300.2 ns ahead. Each run must reach
    LOCKED in one pass with no stage timeout, step only by whole cycles in an
    allowed direction, and stay LOCKED near zero error for 8 Sync intervals."""
    await start_clock(dut)
    cases = [(-0.0, True), (-4.0, True), (-8.0, True), (-12.0, True), (-15.0, True),
             (-545.7, True), (9.5, False), (300.2, False)]
    slew_ns = None
    for index, (start_ns, valid) in enumerate(cases):
        loop = Loop(dut, seed=100 + index)
        loop.cycle = 0
        await loop.reset(valid)
        slew_ns = loop.slew_limit / UNITS_PER_NS
        loop.error_ns = start_ns
        for _ in range(4):
            await loop.beat()
        link_cycle = loop.cycle
        loop.link(True)
        # the slew of at most 9 ns at the limit, plus acquisition and the lock count
        deadline = int(9.0 / slew_ns) + 40
        reached = await loop.run_until(LOCKED, deadline)
        label = f"start {start_ns:+.1f} ns, time valid {int(valid)}, link {loop.link_ns:.2f} ns"
        assert reached, f"{label}: no LOCKED in {deadline} Sync intervals, {loop.history()}, " \
                        f"steps {loop.steps}, events {[hex(c) for _, c, _ in loop.events]}"
        result = loop.check_one_pass(label, link_cycle)
        mean = await loop.settle(8)
        steps = [s for _, s, _ in loop.steps]
        dut._log.info(f"{label}: LOCKED after {result['lock_syncs']:.1f} Sync intervals "
                      f"({result['time_syncs']:.1f} in TIME_ACQUIRE, {result['pulses']} progress "
                      f"pulses), steps {steps}, error {mean * 1e3:.1f} ps over 8 intervals")
        assert all(s % 16 == 0 for s in steps)
        if valid:
            assert all(s > 0 for s in steps), f"{label}: backward step {steps}"
        # what is left after the steps is at most 9 ns, and nothing above one cycle is slewed
        for cycle, step, before in loop.steps:
            assert abs(before + step) <= 9.5, f"{label}: step {step} from {before:.2f} ns"
        assert abs(mean) < 0.15, f"{label}: mean error {mean * 1e3:.1f} ps after LOCKED"


@cocotb.test()
async def holdover_ahead_one_pass(dut):
    """A holdover that ends 20 ns ahead with time valid. The offset may only be
    slewed, at 0.2 ns per Sync interval, and the time acquisition must not time
    out while it shrinks: LOCKED in one pass, no step, within the bound that
    credits the slewing time."""
    await start_clock(dut)
    loop = Loop(dut, seed=7)
    await loop.reset(True)
    await loop.first_lock(8)

    loop.link(False)
    assert await loop.run_until(HOLDOVER, 1), f"no HOLDOVER: {loop.history()[-4:]}"
    for _ in range(4 * BEATS_PER_SYNC):
        await loop.beat()
    loop.error_ns += 20.0
    relink = loop.cycle
    steps_before = len(loop.steps)
    loop.link(True)
    slew_ns = loop.slew_limit / UNITS_PER_NS
    deadline = int(21.0 / slew_ns) + 40
    reached = await loop.run_until(LOCKED, deadline)
    assert reached, f"no LOCKED {deadline} Sync intervals after the re-link: " \
                    f"{loop.history()[-6:]}, events {[hex(c) for _, c, _ in loop.events]}"
    result = loop.check_one_pass("20 ns ahead", relink)
    assert len(loop.steps) == steps_before, f"steps {loop.steps[steps_before:]}"
    mean = await loop.settle(8)
    dut._log.info(f"20 ns ahead: LOCKED {result['lock_syncs']:.1f} Sync intervals after the "
                  f"re-link ({result['time_syncs']:.1f} in TIME_ACQUIRE, {result['pulses']} "
                  f"progress pulses), error {mean * 1e3:.1f} ps over 8 intervals")
    # the slew itself needs (20 ns - 1 ns lock threshold) / 0.2 ns intervals
    assert result["time_syncs"] >= (20.0 - 1.0) / slew_ns - 2
    assert result["pulses"] >= 50
    assert abs(mean) < 0.15


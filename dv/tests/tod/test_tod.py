"""sq_tod against the cycle model: every output compared in every cycle."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.tod import CYCLE, FRAC, NS_PER_SEC, SEC_LOW, Inputs, TodModel  # noqa: E402

SEED = cocotb.RANDOM_SEED


def split(tod):
    return tod >> 46, (tod >> 16) & ((1 << 30) - 1), tod & 0xFFFF


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.period_ns = int(dut.PPS_PERIOD_NS.value)
        self.model = TodModel(self.period_ns)
        self.base = dict(cfg_pps_width=self.period_ns // 32)
        self.plan = {}
        self.cycle = 0
        self.ext_expected = []
        self.ext_raise = {}
        self.ext_level = 0
        self.ticks = []
        self.pps_rises = []
        self.last_pps = 0
        self.tods = {}
        self.pps_levels = {}
        self.host_refusals = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 16, unit="ns").start())
        self.drive(Inputs(**self.base))
        self.dut.ext_event_in.value = 0
        self.dut.ext_pop.value = 0
        self.dut.ext_overflow_clear.value = 0
        self.dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0

    def at(self, cycle, **kw):
        self.plan.setdefault(cycle, {}).update(kw)

    def drive(self, inp):
        d = self.dut
        d.cfg_trim.value = inp.cfg_trim & 0xFFFFFFFF
        d.cfg_pps_enable.value = inp.cfg_pps_enable
        d.cfg_pps_width.value = inp.cfg_pps_width
        d.main_engaged.value = inp.main_engaged
        d.align_req.value = inp.align_req
        d.servo_step_valid.value = int(inp.servo_step is not None)
        d.servo_step_ns.value = (inp.servo_step or 0) & ((1 << 64) - 1)
        d.coarse_set_valid.value = int(inp.coarse_set is not None)
        d.coarse_set_sec.value = (inp.coarse_set or (0, 0))[0]
        d.coarse_set_ns.value = (inp.coarse_set or (0, 0))[1]
        d.host_step_valid.value = int(inp.host_step is not None)
        d.host_step_ns.value = (inp.host_step or 0) & ((1 << 64) - 1)
        d.host_set_valid.value = int(inp.host_set is not None)
        d.host_set_sec.value = (inp.host_set or (0, 0))[0]
        d.host_set_ns.value = (inp.host_set or (0, 0))[1]
        d.host_invalidate.value = inp.host_invalidate

    def compare(self):
        d, m = self.dut, self.model
        got = dict(
            tod=int(d.tod.value), tod_epoch=int(d.tod_epoch.value),
            time_valid=int(d.time_valid.value), pps_tick=int(d.pps_tick.value),
            pps_out=int(d.pps_out.value), on_grid=int(d.on_grid.value),
            sts_busy=int(d.sts_busy.value),
            servo_step_refused=int(d.servo_step_refused.value),
            servo_step_dropped=int(d.servo_step_dropped.value),
            host_refused=int(d.host_refused.value))
        want = dict(
            tod=m.tod(), tod_epoch=m.epoch, time_valid=m.valid, pps_tick=m.pps_tick,
            pps_out=m.pps_out, on_grid=m.on_grid(), sts_busy=m.busy(),
            servo_step_refused=m.servo_step_refused, servo_step_dropped=m.servo_step_dropped,
            host_refused=m.host_refused)
        for key in want:
            assert got[key] == want[key], (
                f"cycle {self.cycle}: {key} is {got[key]:#x}, model {want[key]:#x}"
                + (f" (dut {split(got[key])}, model {split(want[key])})" if key == "tod" else ""))
        if got["host_refused"]:
            self.host_refusals.append(self.cycle)
        if got["pps_tick"]:
            self.ticks.append((self.cycle, got["tod"]))
        if got["pps_out"] and not self.last_pps:
            self.pps_rises.append(self.cycle)
        self.last_pps = got["pps_out"]
        self.tods[self.cycle] = got["tod"]
        self.pps_levels[self.cycle] = got["pps_out"]

    async def run(self, cycles, base=None):
        if base:
            self.base.update(base)
        for _ in range(cycles):
            self.compare()
            actions = self.plan.pop(self.cycle, {})
            ext = actions.pop("ext", None)
            pop = actions.pop("ext_pop", 0)
            clear = actions.pop("ext_overflow_clear", 0)
            reset = actions.pop("rst", 0)
            persist = actions.pop("base", None)
            if persist:
                self.base.update(persist)
            inp = Inputs(**dict(self.base, **actions))
            self.drive(inp)
            if ext is not None:
                self.dut.ext_event_in.value = ext
                if ext and not self.ext_level:
                    # first sampled by the next rising edge
                    self.ext_raise[self.cycle + 1] = True
                self.ext_level = ext
            self.dut.ext_pop.value = pop
            self.dut.ext_overflow_clear.value = clear
            self.dut.rst.value = reset
            if reset:
                # the edge ending this cycle resets everything, the event FIFO included
                self.model = TodModel(self.period_ns)
                self.model.cycle = self.cycle + 1
                self.ext_expected = []
                self.ext_raise = {}
            else:
                self.model.step(inp)
            if self.ext_raise.pop(self.cycle + 1, False):
                self.ext_expected.append(self.model.tod())
            self.cycle += 1
            await FallingEdge(self.dut.clk)


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


def ts(sec, ns, frac=0):
    return (sec << 46) | (ns << 16) | frac


@cocotb.test()
async def test_steps_across_second(dut):
    """Forward and backward steps across a second, with time valid and not."""
    bench = await setup(dut)
    base = 10
    # not valid: forward, then backward below the start of the second
    bench.at(base, host_step=1_500_000_000)
    bench.at(base + 60, servo_step=-2_300_000_016)
    bench.at(base + 120, servo_step=-(5 * NS_PER_SEC))          # wraps below zero
    # lands so that the step below crosses the second
    bench.at(base + 180, host_set=(7, NS_PER_SEC - 16 * (52 + bench.model.reduce) - 160))
    bench.at(base + 200, servo_step=320)                          # across the second
    bench.at(base + 260, servo_step=-16)                          # refused while valid
    bench.at(base + 262, host_step=-NS_PER_SEC)                 # refused while valid
    bench.at(base + 264, host_set=(7, 0))                       # backward set refused
    bench.at(base + 270, coarse_set=(9, 999_999_984))              # forward set accepted
    bench.at(base + 300, host_step=3 * NS_PER_SEC + 1_000_000_000 - 16)
    bench.at(base + 360, host_invalidate=1)
    bench.at(base + 370, servo_step=-7_000_000_000)               # accepted again
    await bench.run(520)
    kinds = [k for _, k, _ in bench.model.applied]
    assert kinds == ["step", "step", "step", "set", "step", "set", "step", "step"], kinds
    assert len(bench.model.refusals) == 3, bench.model.refusals
    # one full check independent of the model: the forward step by 320 ns crossed a second
    cyc, _, adj = bench.model.applied[4]
    before = split(bench.tods[cyc - 1])
    after = split(bench.tods[cyc])
    assert after[0] == before[0] + 1 and after[1] == before[1] + 16 + 320 - NS_PER_SEC, (before, after)


@cocotb.test()
async def test_pps_edges(dut):
    """PPS tick and pulse: first cycle at or after each multiple, width and gating."""
    bench = await setup(dut)
    period = bench.period_ns
    cycles = min(2 * period // 16 + 200, 13000)
    bench.at(5, host_set=(41, NS_PER_SEC - period // 2 - 48))
    bench.at(cycles // 2, base=dict(cfg_pps_enable=0))
    bench.at(cycles // 2 + period // 32, base=dict(cfg_pps_enable=1, cfg_pps_width=3))
    await bench.run(cycles)
    jumps = {c for c, _, _ in bench.model.applied}
    bench.ticks = [t for t in bench.ticks if t[0] not in jumps]
    assert len(bench.ticks) >= 2, bench.ticks
    for cycle, tod in bench.ticks:
        sec, ns, frac = split(tod)
        here = ns * FRAC + frac
        prev_sec, prev_ns, prev_frac = split(bench.tods[cycle - 1])
        # independent check: the tick time is within one cycle after a multiple
        assert here % (period * FRAC) < CYCLE, (cycle, sec, ns)
    gaps = {bench.ticks[i + 1][0] - bench.ticks[i][0] for i in range(len(bench.ticks) - 1)}
    assert gaps == {period // 16}, gaps


@cocotb.test()
async def test_pps_enable_whole_pulses(dut):
    """The enable changes one and two cycles after a tick, in mid-pulse, one and two cycles before a tick,
    and in the tick cycle itself, as a register commit lands a few cycles after its tick. The width changes
    in mid-pulse and in a tick cycle. Every pulse must start at a tick and last the width its tick saw, and
    a pulse whose tick saw the enable low must not appear at all."""
    bench = await setup(dut)
    period = bench.period_ns // 16
    width = 5
    bench.base.update(cfg_pps_width=width)
    await bench.run(period + 2)
    start = bench.ticks[-1][0]

    # (tick number, cycles from that tick, inputs from that cycle on), the enable starting high
    plan = [(1, 1, dict(cfg_pps_enable=0)), (2, 2, dict(cfg_pps_enable=1)), (3, 3, dict(cfg_pps_enable=0)),
            (4, -1, dict(cfg_pps_enable=1)), (5, -2, dict(cfg_pps_enable=0)), (6, 1, dict(cfg_pps_enable=1)),
            (7, 0, dict(cfg_pps_enable=0)), (8, 0, dict(cfg_pps_enable=1)), (9, 2, dict(cfg_pps_width=3)),
            (10, 0, dict(cfg_pps_width=9)), (12, -1, dict(cfg_pps_width=2))]
    changes = [(start + number * period + offset, inputs) for number, offset, inputs in plan]
    for cycle, inputs in changes:
        bench.at(cycle, base=inputs)
    high = set()
    for _ in range(13 * period):
        await bench.run(1)
        if bench.last_pps:
            high.add(bench.cycle - 1)
    ticks = [c for c, _ in bench.ticks if c > start]
    # with no trim the ticks are a period apart, so each change sits where the plan puts it
    assert ticks[:12] == [start + n * period for n in range(1, 13)], ticks

    # the inputs driven in the cycle before a tick are the ones its edge takes
    want = set()
    seen = set()
    for tick in ticks:
        inputs = dict(cfg_pps_enable=1, cfg_pps_width=width)
        for cycle, change in changes:
            if cycle < tick:
                inputs.update(change)
        seen.add((inputs["cfg_pps_enable"], inputs["cfg_pps_width"]))
        if inputs["cfg_pps_enable"]:
            want.update(range(tick, tick + inputs["cfg_pps_width"]))
    assert {(0, 5), (1, 5), (1, 3), (1, 9), (1, 2)} <= seen, seen
    # the pulse of the start tick and the end of the run are left out
    end = bench.cycle
    high = {c for c in high if c >= start + width}
    want = {c for c in want if c < end}
    assert high == want, f"pps_out high in {sorted(high)}, want {sorted(want)}, ticks {ticks}"


@cocotb.test()
async def test_set_near_second(dut):
    """Sets landing a few cycles before the second: the PPS fires on the boundary."""
    bench = await setup(dut)
    lead = 3 + bench.model.reduce
    for k in range(1, 5):
        bench.at(bench.cycle + 3, host_set=(100 + 10 * k, NS_PER_SEC - 16 * (lead + k)))
        await bench.run(30 + bench.model.reduce)
    on_second = [split(tod) for _, tod in bench.ticks if split(tod)[1:] == (0, 0)]
    assert [s for s, _, _ in on_second] == [111, 121, 131, 141], on_second
    period = bench.period_ns * FRAC
    for cycle, tod in bench.ticks:
        now = split(tod)
        before = split(bench.tods[cycle - 1])
        now_t = now[0] * SEC_LOW + now[1] * FRAC + now[2]
        before_t = before[0] * SEC_LOW + before[1] * FRAC + before[2]
        assert now_t // period > before_t // period, (now, before)


@cocotb.test()
async def test_short_backward_step_pps(dut):
    """A -16 ns step at +8 ns trim still moves time forward, across a boundary here."""
    bench = await setup(dut)
    inc = CYCLE + (1 << 19) - 1
    period = bench.period_ns * FRAC
    latency = 1 + 30 + 1 + bench.model.reduce
    # the apply cycle must start within 8 ns before a boundary
    apply = next(n for n in range(latency + 10, 200000)
                 if period - (n * inc) % period <= inc - CYCLE)
    bench.at(0, base=dict(cfg_trim=(1 << 19) - 1))
    bench.at(apply - latency, servo_step=-16)
    await bench.run(apply + 5)
    assert bench.model.applied and bench.model.applied[0][0] == apply + 1, bench.model.applied
    assert any(c == apply + 1 for c, _ in bench.ticks), (apply, bench.ticks[-3:])


@cocotb.test()
async def test_jump_next_to_tick(dut):
    """Forward steps of one PPS period, from the host and from the servo, that
    land in the cycle after a regular tick or in the cycle before one. Each
    gives ticks in two consecutive cycles, and pps_out restarts its count at
    the second, so that pulse lasts one cycle longer."""
    bench = await setup(dut)
    period = bench.period_ns
    per_tick = period // 16
    # the jumped time shows 33 + R cycles after the request
    latency = 33 + bench.model.reduce
    width = 5
    bench.base.update(cfg_pps_width=width)
    cases = [(2, 1, "host_step"), (3, -1, "host_step"), (4, 1, "servo_step"), (5, -1, "servo_step")]
    for k, side, source in cases:
        bench.at(k * per_tick + side - latency, **{source: period})
    await bench.run(6 * per_tick)
    landings = [c for c, _, _ in bench.model.applied]
    assert landings == [k * per_tick + side for k, side, _ in cases], landings
    ticks = {c for c, _ in bench.ticks}
    for k, side, source in cases:
        first = min(k * per_tick, k * per_tick + side)
        assert {first, first + 1} <= ticks and first - 1 not in ticks and first + 2 not in ticks, \
            f"{source} landing at {side:+d}: ticks {sorted(t for t in ticks if abs(t - first) < 4)}"
        high = [c for c in range(first - 2, first + width + 4) if bench.pps_levels[c]]
        assert high == list(range(first, first + width + 1)), f"{source} landing at {side:+d}: pps_out {high}"


@cocotb.test()
async def test_trim_and_engaged(dut):
    """Trim applies only while the main loop is not engaged and saturates at 8 ns."""
    bench = await setup(dut)
    bench.at(2, base=dict(cfg_trim=1000))
    bench.at(50, base=dict(main_engaged=1))
    bench.at(100, base=dict(main_engaged=0, cfg_trim=0x7FFFFFFF))
    bench.at(120, base=dict(cfg_trim=-(1 << 31)))
    bench.at(140, base=dict(cfg_trim=-3))
    await bench.run(200)
    steps = {c: bench.tods[c + 1] - bench.tods[c] for c in range(60, 99)}
    assert set(steps.values()) == {CYCLE}, "trim leaked while engaged"
    assert bench.tods[20] - bench.tods[19] == CYCLE + 1000
    assert bench.tods[110] - bench.tods[109] == CYCLE + (1 << 19) - 1
    assert bench.tods[130] - bench.tods[129] == CYCLE - (1 << 19)


@cocotb.test()
async def test_same_cycle_requests(dut):
    """Host and servo in one cycle: host wins, servo is dropped; busy drops both."""
    bench = await setup(dut)
    bench.at(5, host_set=(3, 0))
    bench.at(40, host_step=1600, servo_step=32)
    bench.at(45, servo_step=64, coarse_set=(9, 0))       # busy: both dropped
    bench.at(46, host_step=16)                      # busy: refused
    bench.at(100, coarse_set=(4, 0), servo_step=48)      # set wins, step dropped
    bench.at(130, host_set=(5, 0), host_step=16, servo_step=16)
    await bench.run(200)
    kinds = [(k, a) for _, k, a in bench.model.applied]
    assert len(kinds) == 4 and kinds[1] == ("step", 1600 * FRAC), kinds


@cocotb.test()
async def test_host_refusals(dut):
    """The host refusals of the interface: backward while valid, set with step, and while busy."""
    bench = await setup(dut)
    r = bench.model.reduce
    bench.at(10, host_step=-1600)                         # backward, time not valid
    bench.at(60, host_set=(5, 0), host_step=1600)         # one TOD_CMD write: set wins
    bench.at(100, host_set=(4, 0))                        # backward set while valid
    bench.at(140, host_step=-16)                          # backward step while valid
    bench.at(180, host_step=16_000)
    bench.at(200, host_step=32)                           # earlier step not landed
    bench.at(180 + 33 + r, host_set=(6, 0))               # landed, so accepted
    bench.at(300, host_invalidate=1)
    bench.at(305, host_step=-160)                         # backward after invalidate
    await bench.run(400)
    assert bench.host_refusals == bench.model.host_refusals, (bench.host_refusals, bench.model.host_refusals)
    # one refusal for each of the four refused requests, none for the others
    refused_requests = [60, 100, 140, 200]
    assert len(bench.host_refusals) == len(refused_requests) and \
        all(0 < cycle - request <= 3 for cycle, request in zip(bench.host_refusals, refused_requests)), \
        bench.host_refusals
    kinds = [k for _, k, _ in bench.model.applied]
    assert kinds == ["step", "set", "step", "set", "step"], kinds


@cocotb.test()
async def test_grid_alignment(dut):
    """Alignment walks time forward to the 16 ns grid, then engagement keeps it there."""
    bench = await setup(dut)
    bench.at(3, base=dict(cfg_trim=12345))
    bench.at(40, base=dict(align_req=1))
    bench.at(600, base=dict(main_engaged=1, align_req=0, cfg_trim=777))
    bench.at(650, servo_step=1024)
    bench.at(700, coarse_set=(20, 480))
    await bench.run(800)
    aligned = [c for c in range(40, 600) if bench.tods[c] % CYCLE == 0]
    assert aligned, "never reached the grid"
    first = aligned[0]
    assert first < 40 + 260, first
    assert all(bench.tods[c] % CYCLE == 0 for c in range(first, 800)), "left the grid"
    assert all(bench.tods[c + 1] > bench.tods[c] for c in range(40, first)), "went backwards"


@cocotb.test()
async def test_ext_events(dut):
    """External events across a ns rollover, FIFO of four, sticky overflow."""
    bench = await setup(dut)
    bench.at(3, host_set=(12, NS_PER_SEC - 16 * 40))
    for c in (30, 37, 43, 50):
        bench.at(c, ext=1)
        bench.at(c + 3, ext=0)
    await bench.run(70)
    expected = list(bench.ext_expected)
    secs = [split(e)[0] for e in expected]
    assert secs == [12, 12, 13, 13] and split(expected[2])[1] == 0, [split(e) for e in expected]
    got = []
    for _ in range(4):
        assert int(dut.ext_valid.value) == 1
        got.append(int(dut.ext_ts.value))
        bench.at(bench.cycle, ext_pop=1)
        await bench.run(3)
    assert got == expected, ([split(g) for g in got], [split(e) for e in expected])
    assert int(dut.ext_valid.value) == 0
    assert int(dut.ext_overflow.value) == 0

    # six events without popping: four kept, overflow sticky
    start = bench.cycle + 2
    for i in range(6):
        bench.at(start + 10 * i, ext=1)
        bench.at(start + 10 * i + 5, ext=0)
    await bench.run(80)
    assert int(dut.ext_overflow.value) == 1
    kept = bench.ext_expected[4:8]
    got = []
    for _ in range(4):
        got.append(int(dut.ext_ts.value))
        bench.at(bench.cycle, ext_pop=1)
        await bench.run(3)
    assert got == kept
    assert int(dut.ext_valid.value) == 0
    assert int(dut.ext_overflow.value) == 1
    bench.at(bench.cycle, ext_overflow_clear=1)
    await bench.run(3)
    assert int(dut.ext_overflow.value) == 0


@cocotb.test()
async def test_random(dut):
    """Random trims, alignment, engagement, steps, sets and invalidations."""
    bench = await setup(dut)
    rng = random.Random(SEED)
    cycle = 5
    for _ in range(120):
        cycle += rng.randrange(1, 90)
        choice = rng.randrange(9)
        if choice == 0:
            bench.at(cycle, host_step=rng.choice([16, -16, 1]) * rng.randrange(0, 1 << 40))
        elif choice == 1:
            bench.at(cycle, servo_step=rng.randrange(-(1 << 63), 1 << 63))
        elif choice == 2:
            bench.at(cycle, host_set=(rng.randrange(1 << 46), rng.randrange(NS_PER_SEC + 100)))
        elif choice == 3:
            bench.at(cycle, coarse_set=(rng.randrange(1 << 31), rng.randrange(NS_PER_SEC)))
        elif choice == 4:
            bench.at(cycle, host_invalidate=1)
        elif choice == 5:
            bench.at(cycle, base=dict(cfg_trim=rng.randrange(-(1 << 21), 1 << 21)))
        elif choice == 6:
            bench.at(cycle, base=dict(align_req=rng.randrange(2), main_engaged=rng.randrange(2)))
        elif choice == 7:
            bench.at(cycle, base=dict(cfg_pps_width=rng.randrange(0, 40), cfg_pps_enable=rng.randrange(2)))
        else:
            bench.at(cycle, servo_step=16 * rng.randrange(-100, 100), host_step=16 * rng.randrange(100))
    await bench.run(cycle + 100)
    assert len(bench.model.applied) > 30, len(bench.model.applied)


@cocotb.test()
async def test_reset_midway(dut):
    """Reset during a step and during a pulse, then a request in the first cycle after it."""
    bench = await setup(dut)
    bench.at(3, host_set=(30, 0))
    bench.at(40, servo_step=NS_PER_SEC)
    bench.at(55, rst=1, ext=1)
    bench.at(56, rst=1)
    bench.at(57, host_step=160, ext=0)      # first cycle out of reset
    bench.at(120, coarse_set=(2, 64))
    await bench.run(200)
    assert [k for _, k, _ in bench.model.applied] == ["step", "set"], bench.model.applied
    assert bench.model.valid == 1

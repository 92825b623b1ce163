"""Closed-loop runs of the grid alignment at engagement and of the phase-jump detector."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_servo import DacMonitor
from test_servo_loop import (BEATS_PER_SYNC, DAC_CENTRE, DAC_RANGE, EVT_LOCK_LOST, HOLDOVER, LOCKED,
                             UNITS_PER_NS, Loop, start_clock)

CAUSE_PHASE_JUMP = 1 << 3
CYCLE_UNITS = 1 << 20
ALIGN_STEP = 4096
FRAME_MAX_CYCLES = 104


class Grid:
    """Fraction of the time of day below one cycle, with the increments of the
    time-of-day description, driving on_grid."""

    def __init__(self, dut):
        self.dut = dut
        self.trim = 0
        self.fraction = 0
        self.cycle = 0
        self.aligned = 0
        self.engaged = 0
        self.engaged_off_grid = []

    async def run(self):
        dut = self.dut
        increment = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.fraction = (self.fraction + increment) % CYCLE_UNITS
            dut.on_grid.value = int(self.fraction == 0)
            if int(dut.main_engaged.value):
                increment = 0
                self.engaged += 1
                if self.fraction:
                    self.engaged_off_grid.append((self.cycle, self.fraction))
            elif int(dut.align_req.value):
                increment = min(ALIGN_STEP, (CYCLE_UNITS - self.fraction) % CYCLE_UNITS)
                self.aligned += int(increment != 0)
            else:
                increment = self.trim


@cocotb.test()
async def holdover_trim_engages_on_grid(dut):
    """A rate trim set in holdover takes the time of day off the 16 ns grid.
    On the re-link the main loop must engage with the time on the grid and keep
    it there, for trims of 100, 2721 and 5000 per cycle."""
    await start_clock(dut)
    loop = Loop(dut, seed=11)
    await loop.reset(True)
    grid = Grid(dut)
    cocotb.start_soon(grid.run())
    await loop.first_lock(8)
    for trim in (100, 2721, 5000):
        loop.link(False)
        assert await loop.run_until(HOLDOVER, 1), f"no HOLDOVER: {loop.history()[-4:]}"
        grid.trim = trim
        for _ in range(BEATS_PER_SYNC):
            await loop.beat()
        assert grid.fraction != 0, f"trim {trim} left the time on the grid"
        aligned, engaged = grid.aligned, grid.engaged
        loop.link(True)
        slew_ns = loop.slew_limit / UNITS_PER_NS
        assert await loop.run_until(LOCKED, int(9.0 / slew_ns) + 40), \
            f"trim {trim}: no LOCKED after the re-link, {loop.history()[-6:]}"
        await loop.settle(8)
        assert grid.aligned > aligned and grid.engaged > engaged, "no walk to the grid or no engagement"
        assert not grid.engaged_off_grid, \
            f"trim {trim}: engaged off the grid, first (cycle, fraction) {grid.engaged_off_grid[:3]}, " \
            f"{len(grid.engaged_off_grid)} cycles"
        dut._log.info(f"trim {trim}: engaged on the grid after {grid.aligned - aligned} alignment cycles")


@cocotb.test()
async def phase_jump_leaves_locked(dut):
    """At the reset PHASE_JUMP_THR a 10 ns growth of the link path, which the
    main loop sees as -6 ns, leaves LOCKED within 8 beats with cause bit 3 in
    the lock-lost record."""
    await start_clock(dut)
    loop = Loop(dut, seed=12)
    await loop.reset(True)
    await loop.first_lock(4)
    jump_cycle = loop.cycle
    loop.link_ns += 10.0
    for _ in range(8):
        await loop.beat()
        if loop.stage() != LOCKED:
            break
    assert loop.stage() != LOCKED, f"10 ns jump: still LOCKED, {loop.history()[-4:]}"
    for _ in range(4):
        await loop.beat()
    lost = [data for cycle, code, data in loop.events if code == EVT_LOCK_LOST and cycle >= jump_cycle]
    assert lost and lost[0] & CAUSE_PHASE_JUMP, f"lock-lost records {[hex(d) for d in lost]}"


class DacBench:
    """The clock, cycle count and DAC range that DacMonitor takes from its bench."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cfg = dict(main_dac_min=DAC_RANGE[0], main_dac_max=DAC_RANGE[1])

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1


@cocotb.test()
async def reset_in_dac_frame(dut):
    """One-cycle resets swept across the main DAC frames that follow a reset.
    At least one must meet sclk high inside a frame. Every frame must go out
    whole with the reset code, every frame a reset met must be among them, and
    a frame must follow the last reset."""
    await start_clock(dut)
    bench = DacBench(dut)
    # the harness leaves mosi open, so the monitor reads the pins of the servo itself
    dac = DacMonitor(dut.u_servo, "main", bench)
    cocotb.start_soon(bench.count())
    cocotb.start_soon(dac.run())
    loop = Loop(dut, seed=13)
    await loop.reset(False)
    hits = 0
    met = []
    for offset in range(160):
        for _ in range(offset):
            await FallingEdge(dut.clk)
        dut.rst.value = 1
        await ReadOnly()
        hits += int(dut.main_dac_cs_n.value) == 0 and int(dut.main_dac_sclk.value) == 1
        if int(dut.main_dac_cs_n.value) == 0:
            met.append(bench.cycle)
        last_reset = bench.cycle
        await FallingEdge(dut.clk)
        dut.rst.value = 0
    await FallingEdge(dut.clk)
    assert hits, "no reset landed with sclk high in a frame"
    dut._log.info(f"{hits} of 160 one-cycle resets landed with sclk high in a frame")

    # the frame in progress, then the reset code in a frame of its own
    for _ in range(2 * FRAME_MAX_CYCLES):
        await FallingEdge(dut.clk)
    code = min(max(DAC_CENTRE, DAC_RANGE[0]), DAC_RANGE[1])
    assert not dac.errors, f"frame rules broken: {dac.errors[:5]}"
    assert not dac.aborted, f"frames cut short (start, end, sclk rises): {dac.aborted[:5]}"
    wrong = [frame for frame in dac.frames if frame[2] != code]
    assert dac.frames and not wrong, \
        f"{len(dac.frames)} frames, code {code:#06x} expected, (start, end, code) {wrong[:5]}"
    cut = [cycle for cycle in met if not any(start <= cycle < end for start, end, _ in dac.frames)]
    assert not cut, f"resets in cycles {cut[:5]} met a frame that did not go out whole"
    assert dac.frames[-1][0] > last_reset, \
        f"no frame after the last reset in cycle {last_reset}, last frame {dac.frames[-1]}"
    dut._log.info(f"{len(dac.frames)} whole frames with code {code:#06x}, {len(met)} resets "
                  f"met a frame")

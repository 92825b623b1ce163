"""Lock detector on its own: the window |err| < thr and the consecutive count."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.timefmt import signed  # noqa: E402


@cocotb.test()
async def window_and_count(dut):
    """Random thresholds (0, 1, the largest and random) and errors at and around them."""
    width = int(dut.ERR_W.value)
    rng = random.Random(11 + width)
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    dut.restart.value = 0
    dut.err_valid.value = 0
    dut.err.value = 0
    dut.cfg_lock_thr.value = 0
    dut.cfg_lock_count.value = 3
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    lowest, highest = -(1 << (width - 1)), (1 << (width - 1)) - 1
    for block in range(60):
        threshold = rng.choice([0, 1, 2, 0xFFFF_FFFF, 0x8000_0000, rng.getrandbits(32), rng.getrandbits(12)])
        need = rng.choice([0, 1, 2, 4])
        dut.cfg_lock_thr.value = threshold
        dut.cfg_lock_count.value = need
        dut.restart.value = 1
        await FallingEdge(dut.clk)
        dut.restart.value = 0
        await FallingEdge(dut.clk)
        count, locked = 0, False
        for step in range(40):
            pick = rng.random()
            if pick < 0.5:
                value = rng.choice([threshold, -threshold, threshold - 1, 1 - threshold, threshold + 1,
                                    -threshold - 1, 0, -1, 1])
            elif pick < 0.8:
                value = rng.randrange(-threshold - 2, threshold + 3)
            else:
                value = rng.choice([lowest, highest, signed(rng.getrandbits(width), width),
                                    (1 << 32) + rng.randrange(-3, 3), -(1 << 32) + rng.randrange(-3, 3)])
            value = max(lowest, min(highest, value))
            inside = abs(value) < threshold
            if not inside:
                count, locked = 0, False
            elif not locked:
                count += 1
                locked = count >= need
            dut.err_valid.value = 1
            dut.err.value = value & ((1 << width) - 1)
            await FallingEdge(dut.clk)
            dut.err_valid.value = 0
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            assert int(dut.locked.value) == int(locked), \
                f"block {block} step {step}: thr {threshold} count {need} err {value}, model {locked}"

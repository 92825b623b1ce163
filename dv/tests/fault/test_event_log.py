"""Event log: push, pop, full, coalescing, drops and counter clear against a cycle model."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.fault import DEPTH, LogModel  # noqa: E402


async def setup(dut):
    n = int(dut.NUM_SRC.value)
    rng = random.Random(7)
    codes = [rng.randrange(1, 256) for _ in range(n)]
    ports = [rng.randrange(16) for _ in range(n)]
    dut.src_code.value = sum(c << (8 * i) for i, c in enumerate(codes))
    dut.src_port.value = sum(p << (4 * i) for i, p in enumerate(ports))
    dut.src_valid.value = 0
    dut.src_data.value = 0
    dut.evt_pop.value = 0
    dut.cnt_clear.value = 0
    dut.tod_sec.value = 0
    dut.tod_ns.value = 0
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    return n, LogModel(codes, ports)


async def run(dut, model, n, cycles, rng, fire_rate, pop_rate, clear_rate=0.0, name=""):
    sec, ns = 1_800_000_000, 999_999_000
    checked = 0
    stats = {"full_pop_push": 0, "drops": 0, "coalesced": 0}
    for cycle in range(cycles):
        valid = [rng.random() < fire_rate for _ in range(n)]
        data = [rng.getrandbits(32) for _ in range(n)]
        pop = rng.random() < pop_rate
        clear = rng.random() < clear_rate
        dut.src_valid.value = sum(int(v) << i for i, v in enumerate(valid))
        dut.src_data.value = sum(d << (32 * i) for i, d in enumerate(data))
        dut.evt_pop.value = int(pop)
        dut.cnt_clear.value = int(clear)
        dut.tod_sec.value = sec
        dut.tod_ns.value = ns
        full_before = len(model.fifo) == DEPTH
        push, drop = model.step(valid, data, pop, clear, sec, ns)
        if full_before and pop and push:
            stats["full_pop_push"] += 1
        stats["drops"] += int(drop)
        ns += 16
        if ns >= 1_000_000_000:
            ns -= 1_000_000_000
            sec += 1
        await FallingEdge(dut.clk)
        level = int(dut.evt_level.value)
        assert level == len(model.fifo), f"{name} cycle {cycle}: level {level}, model {len(model.fifo)}"
        assert int(dut.evt_empty.value) == int(not model.fifo)
        if model.fifo:
            head = int(dut.evt_head.value)
            assert head == model.fifo[0], f"{name} cycle {cycle}: head {head:032x}, model {model.fifo[0]:032x}"
            checked += 1
        assert int(dut.cnt_evt_coalesced.value) == model.coalesced, f"{name} cycle {cycle}: coalesced"
        assert int(dut.cnt_evt_drop.value) == model.drops, f"{name} cycle {cycle}: drops"
        assert int(dut.sts_overflow.value) == int(model.overflow), f"{name} cycle {cycle}: overflow"
    stats["coalesced"] = model.coalesced
    dut._log.info(f"{name}: {checked} heads checked, {stats}")
    return stats


@cocotb.test()
async def push_pop_coalesce(dut):
    """Light traffic with frequent pops, then bursts that fill the log."""
    n, model = await setup(dut)
    rng = random.Random(11)
    await run(dut, model, n, 3000, rng, fire_rate=0.02, pop_rate=0.5, name="light")
    stats = await run(dut, model, n, 3000, rng, fire_rate=0.2, pop_rate=0.3, clear_rate=0.01, name="heavy")
    assert stats["drops"] > 0 and stats["full_pop_push"] > 0 and stats["coalesced"] > 0
    await run(dut, model, n, 400, rng, fire_rate=0.0, pop_rate=0.5, name="drain")
    assert model.fifo == []


@cocotb.test()
async def full_log(dut):
    """Fill the log without pops: drops are counted, and a pop with a push keeps the new record."""
    n, model = await setup(dut)
    rng = random.Random(12)
    stats = await run(dut, model, n, 200, rng, fire_rate=0.5, pop_rate=0.0, name="fill")
    assert len(model.fifo) == DEPTH and stats["drops"] > 0
    assert int(dut.sts_overflow.value) == 1
    stats = await run(dut, model, n, 200, rng, fire_rate=0.5, pop_rate=1.0, name="pop while full")
    assert stats["full_pop_push"] > 100 and stats["drops"] == 0
    # a counter clear in the cycle of a drop leaves the count at one
    await run(dut, model, n, 100, rng, fire_rate=0.5, pop_rate=0.0, clear_rate=0.3, name="clear")


@cocotb.test()
async def one_cycle_reset_while_writing(dut):
    """A one-cycle reset 0 to 5 cycles after every source fired, while records
    are being written. The log and its counters are empty in the cycle after
    it, and the log then runs against a fresh model."""
    n, model = await setup(dut)
    rng = random.Random(13)
    for delay in range(6):
        await run(dut, model, n, 40, rng, fire_rate=0.3, pop_rate=0.2, name=f"before reset {delay}")
        await run(dut, model, n, 1, rng, fire_rate=1.0, pop_rate=0.0, name=f"burst {delay}")
        await run(dut, model, n, delay, rng, fire_rate=0.0, pop_rate=0.0, name=f"writing {delay}")
        assert any(model.pending), "no record left to write at the reset"
        dut.src_valid.value = 0
        dut.evt_pop.value = 0
        dut.cnt_clear.value = 0
        dut.rst.value = 1
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        await FallingEdge(dut.clk)
        assert int(dut.evt_level.value) == 0 and int(dut.evt_empty.value) == 1, f"delay {delay}: log not empty"
        assert int(dut.cnt_evt_coalesced.value) == 0 and int(dut.cnt_evt_drop.value) == 0
        assert int(dut.sts_overflow.value) == 0
        model = LogModel(model.codes, model.ports)
        await run(dut, model, n, 60, rng, fire_rate=0.3, pop_rate=0.3, name=f"after reset {delay}")

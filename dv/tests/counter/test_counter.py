"""Saturating counter: counting, clear, saturation at 2^WIDTH - 1 and reset."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

PORTS = {"clk", "rst", "clear", "increment", "count", "WIDTH"}


class Counter:
    """Drives the counter on falling edges and checks it against a model after every rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.count)
        self.top = (1 << self.width) - 1
        self.expected = None
        self.cycles = 0

    async def start(self):
        dut = self.dut
        dut.clear.value = 0
        dut.increment.value = 0
        dut.rst.value = 1
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
        await self.cycle(rst=1)
        await self.cycle(rst=1)

    async def cycle(self, increment=0, clear=0, rst=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.increment.value = increment
        dut.clear.value = clear
        dut.rst.value = rst
        await RisingEdge(dut.clk)
        if rst or clear:
            self.expected = 1 if (clear and increment and not rst) else 0
        elif increment and self.expected is not None:
            self.expected = min(self.expected + 1, self.top)
        await FallingEdge(dut.clk)
        self.cycles += 1
        got = int(dut.count.value)
        assert got == self.expected, \
            f"cycle {self.cycles}: count {got}, expected {self.expected} " \
            f"(increment {increment}, clear {clear}, rst {rst})"
        dut.increment.value = 0
        dut.clear.value = 0
        dut.rst.value = 0

    async def preload(self, value):
        """Move the count near the top without counting there.

        At 32 bits the top is four billion increments away, so the state
        register is written directly. It is the only register of the
        counter's width that is not a port, and the test fails if that no
        longer holds.
        """
        dut = self.dut
        state = [h for h in dut if h._name not in PORTS and len(h) == self.width]
        assert len(state) == 1, f"no single state register: {[h._name for h in state]}"
        await FallingEdge(dut.clk)
        state[0].value = value
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.count.value) == value, f"preload of {value} not seen on count"
        self.expected = value

    async def reach(self, value):
        """Count up to value, or preload when that is too far."""
        if value - self.expected <= 70_000:
            while self.expected < value:
                await self.cycle(increment=1)
        else:
            await self.preload(value)


@cocotb.test()
async def count_and_clear(dut):
    """Reset to zero, random increments and clears, and a clear with an increment leaves 1."""
    counter = Counter(dut)
    await counter.start()
    assert int(dut.count.value) == 0
    rng = random.Random(32)
    for _ in range(2_000):
        roll = rng.random()
        await counter.cycle(increment=int(roll < 0.6), clear=int(0.97 < roll))
    await counter.reach(50)
    await counter.cycle(increment=1, clear=1)
    assert counter.expected == 1
    await counter.cycle(increment=1)
    assert int(dut.count.value) == 2


@cocotb.test()
async def saturation(dut):
    """The count stops at 2^WIDTH - 1 and leaves it only by clear or reset."""
    counter = Counter(dut)
    await counter.start()
    top = counter.top

    await counter.reach(top - 2)
    for _ in range(6):
        await counter.cycle(increment=1)
    assert int(dut.count.value) == top

    # no wrap with the increment held high
    for _ in range(40):
        await counter.cycle(increment=1)
    await counter.cycle()
    assert int(dut.count.value) == top

    # clear from the top, with and without an increment
    await counter.cycle(increment=1, clear=1)
    assert int(dut.count.value) == 1
    await counter.reach(top)
    await counter.cycle(clear=1)
    assert int(dut.count.value) == 0

    # reset from the top wins over an increment
    await counter.reach(top)
    await counter.cycle(increment=1)
    await counter.cycle(increment=1, rst=1)
    assert int(dut.count.value) == 0

    # the top is reached again after a clear, one below it still counts
    await counter.reach(top - 1)
    await counter.cycle(increment=1)
    assert int(dut.count.value) == top

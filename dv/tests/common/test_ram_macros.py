"""sq_ram_2p on the SG13G2 two-port macros against a dictionary model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PERIOD_A = 16.0
PERIOD_B = 16.3
RAMS = {"single": 10, "tiled": 11}
ROUNDS = 6
WRITES_PER_ROUND = 160
READS_PER_ROUND = 160


class Ram:
    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.rng = rng
        self.addr_w = RAMS[name]
        self.width = len(self.port("wr_data"))
        self.words = {}
        self.checked = 0

    def port(self, signal):
        return getattr(self.dut, f"{self.name}_{signal}")

    async def write(self, addresses):
        written = {}
        for address in addresses:
            await RisingEdge(self.dut.clk_a)
            data = self.rng.getrandbits(self.width)
            self.port("wr_en").value = 1
            self.port("wr_addr").value = address
            self.port("wr_data").value = data
            written[address] = data
            # idle cycles now and then
            while self.rng.random() < 0.25:
                await RisingEdge(self.dut.clk_a)
                self.port("wr_en").value = 0
                self.port("wr_addr").value = self.rng.getrandbits(self.addr_w)
        await RisingEdge(self.dut.clk_a)
        self.port("wr_en").value = 0
        return written

    async def read(self, addresses, count):
        pending = None
        expected = None
        for _ in range(count):
            await RisingEdge(self.dut.clk_b)
            if pending is not None:
                expected = self.words[pending]
            pending = None
            if addresses and self.rng.random() < 0.7:
                pending = self.rng.choice(addresses)
                self.port("rd_en").value = 1
                self.port("rd_addr").value = pending
            else:
                self.port("rd_en").value = 0
                self.port("rd_addr").value = self.rng.getrandbits(self.addr_w)
            await FallingEdge(self.dut.clk_b)
            if expected is not None:
                data = int(self.port("rd_data").value)
                assert data == expected, f"{self.name}: read {data:x}, expected {expected:x}"
                self.checked += 1
        await RisingEdge(self.dut.clk_b)
        self.port("rd_en").value = 0

    async def rounds(self):
        # The reader takes only words of earlier rounds and the writer only others, so no
        # read meets a write of the same word, whose result the macro leaves undefined.
        top = (1 << self.addr_w) - 1
        corners = [0, 1, top - 1, top, top >> 1, (top >> 1) + 1]
        for round_index in range(ROUNDS):
            settled = list(self.words)
            reading = self.rng.sample(settled, min(len(settled), 24))
            busy = set(reading)
            targets = corners if round_index == 0 else []
            while len(targets) < WRITES_PER_ROUND:
                address = self.rng.getrandbits(self.addr_w)
                if address not in busy:
                    targets.append(address)
            reader = cocotb.start_soon(self.read(reading, READS_PER_ROUND))
            written = await self.write(targets)
            await reader
            self.words.update(written)


@cocotb.test()
async def ram_macros_read_back(dut):
    """Words written through the macros read back one rd_clk cycle after rd_en and hold."""
    for name in RAMS:
        for signal in ("wr_en", "wr_addr", "wr_data", "rd_en", "rd_addr"):
            getattr(dut, f"{name}_{signal}").value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_a, PERIOD_A, unit="ns").start()
    await Timer(777, unit="ps")
    Clock(dut.clk_b, PERIOD_B, unit="ns").start()

    # a 1024 x 16 array takes one 16-bit macro, a 1024 x 32 one a 32-bit macro
    width = len(dut.single_wr_data)
    column = dut.single_inst.g_macros.g_row[0].g_column[0]
    macro = column.g_x16.macro if width <= 16 else column.g_x32.macro
    dut._log.info(f"single: {width} bits wide on a macro with {len(macro.A_DIN)}-bit words")
    assert len(macro.A_DIN) == (16 if width <= 16 else 32)

    rng = random.Random(1024)
    rams = [Ram(dut, name, rng) for name in RAMS]
    tasks = [cocotb.start_soon(ram.rounds()) for ram in rams]
    for task in tasks:
        await task
    for ram in rams:
        dut._log.info(f"{ram.name}: {ram.checked} reads checked, {len(ram.words)} words written")
        assert ram.checked > (ROUNDS - 1) * READS_PER_ROUND // 2
        high = [address for address in ram.words if address >> 10]
        if ram.addr_w > 10:
            assert high, "no word in the second row of macros"

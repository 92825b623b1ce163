"""Slave side alone: which record a Sync replaces when two windows end together."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

PS_MASTER = 6
MSG_SYNC, MSG_FOLLOW_UP = 0x0, 0x8
# messages of the parser come at least this many cycles apart
SPACING = 20


class Slave:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.pairs = []

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 16, unit="ns").start())
        cocotb.start_soon(self.monitor())
        d.port_state.value = PS_MASTER
        d.parent_port_id.value = 0
        d.cfg_clock_identity.value = self.rng.randrange(1 << 64)
        d.cfg_sync_interval.value = 1000
        d.cfg_delay_req_delay.value = 90
        d.msg_valid.value = 0
        d.msg_type.value = 0
        d.msg_seq.value = 0
        d.msg_source.value = 0
        d.msg_correction.value = 0
        d.msg_ts_sec.value = 0
        d.msg_ts_ns.value = 0
        d.msg_requesting.value = 0
        d.msg_rx_ts.value = 0
        d.msg_rx_epoch.value = 0
        d.msg_rx_ts_valid.value = 1
        d.tx_cpl_valid.value = 0
        d.tx_cpl_tag.value = 0
        d.tx_cpl_abort.value = 0
        d.tx_cpl_ts.value = 0
        d.tx_cpl_epoch.value = 0
        d.dreq_ready.value = 1
        d.rst.value = 1
        for _ in range(4):
            await RisingEdge(d.clk)
        d.rst.value = 0
        await self.idle(4)

    async def monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            self.cycle += 1
            if d.sync_pair_valid.value:
                self.pairs.append(int(d.sync_pair_src.value))

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def message(self, msg_type, source, seq, interval=None):
        """One parser message, with `interval` in cfg_sync_interval from its cycle on."""
        d = self.dut
        if interval is not None:
            d.cfg_sync_interval.value = interval
        d.msg_valid.value = 1
        d.msg_type.value = msg_type
        d.msg_source.value = source
        d.msg_seq.value = seq
        d.msg_ts_sec.value = self.rng.randrange(1 << 48)
        d.msg_ts_ns.value = self.rng.randrange(10 ** 9)
        await RisingEdge(d.clk)
        d.msg_valid.value = 0
        await self.idle(SPACING - 1)


async def replaced_record(dut, seed, intervals):
    """Syncs of four sources with the given windows, then a fifth source's Sync.

    The four Syncs are SPACING cycles apart and take the free records 0 to 3
    in turn. Returns the sources whose pair is reported afterwards.
    """
    slave = Slave(dut, seed)
    await slave.start()
    sources = [slave.rng.randrange(1, 1 << 80) for _ in range(5)]
    for source, interval in zip(sources[:4], intervals):
        await slave.message(MSG_SYNC, source, 7, interval)
    dut.cfg_sync_interval.value = 1000
    await slave.message(MSG_SYNC, sources[4], 7)
    for source in sources:
        await slave.message(MSG_FOLLOW_UP, source, 7)
    await slave.idle(8)
    return sources, slave.pairs


@cocotb.test()
async def tie_in_first_half(dut):
    """Records 0 and 1 end together and first: record 0 is replaced."""
    # windows end at 500 and 20 + 480
    sources, pairs = await replaced_record(dut, 1001, (500, 480, 1000, 1000))
    assert pairs == [sources[i] for i in (1, 2, 3, 4)], [sources.index(p) for p in pairs]


@cocotb.test()
async def tie_in_second_half(dut):
    """Records 2 and 3 end together and first: record 2 is replaced."""
    # windows end at 40 + 500 and 60 + 480
    sources, pairs = await replaced_record(dut, 1002, (1000, 1000, 500, 480))
    assert pairs == [sources[i] for i in (0, 1, 3, 4)], [sources.index(p) for p in pairs]


@cocotb.test()
async def tie_across_halves(dut):
    """Records 1 and 3 end together and first: record 1 is replaced."""
    # windows end at 20 + 500 and 60 + 460
    sources, pairs = await replaced_record(dut, 1003, (1000, 500, 1000, 460))
    assert pairs == [sources[i] for i in (0, 2, 3, 4)], [sources.index(p) for p in pairs]


@cocotb.test()
async def no_tie(dut):
    """Without a tie the record whose window ends first is replaced."""
    # windows end at 700, 20 + 900, 40 + 600 and 60 + 800
    sources, pairs = await replaced_record(dut, 1004, (700, 900, 600, 800))
    assert pairs == [sources[i] for i in (0, 1, 3, 4)], [sources.index(p) for p in pairs]

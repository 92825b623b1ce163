"""Random resets of the crossings in every order and overlap."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from crossing_board import (EdgeLog, check_async_fifo, check_toggle_crossing, drive_resets,
                            log_edges, log_samples, now, reset_plan)

PERIOD_A = 16.0
PERIOD_B = 16.3
SEEDS = [101, 202, 303]
SCENARIOS = 30

RESETS = ["level_rst", "pulse_src_rst", "pulse_dst_rst", "hs_src_rst", "hs_dst_rst",
          "af_wr_rst", "af_rd_rst", "sf_rst", "des_rst", "cs_rst"]
INPUTS = ["level_d", "pulse_src", "hs_src_valid", "hs_src_data", "af_wr_valid",
          "af_wr_data", "af_rd_ready", "sf_wr_valid", "sf_wr_data", "sf_rd_ready",
          "ram_wr_en", "ram_wr_addr", "ram_wr_data", "ram_rd_en", "ram_rd_addr", "des_d"]


async def start(dut):
    """Start the clocks and reset every block together, as at power-up."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_por.value = 1
    for name in RESETS:
        getattr(dut, name).value = 1
    await Timer(1, unit="ns")
    Clock(dut.clk_a, PERIOD_A, unit="ns").start()
    await Timer(777, unit="ps")
    Clock(dut.clk_b, PERIOD_B, unit="ns").start()
    await Timer(457, unit="ps")
    Clock(dut.clk_c, PERIOD_C, unit="ns").start()
    await ClockCycles(dut.clk_b, 12)
    dut.rst_por.value = 0
    await ClockCycles(dut.clk_b, 5)
    await RisingEdge(dut.clk_a)
    for name in RESETS:
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_b, 12)


PERIOD_C = 16.3


def shifted(plan, offset):
    return [(side, start + offset, cycles) for side, start, cycles in plan]


# the three seeds of a test take about 130 us of traffic
TIMEOUT_US = 1000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def pulse_random_resets(dut):
    """Every pulse once, at its third destination edge, unless a destination
    reset falls in its flight; no phantom pulse for any order of resets."""
    await start(dut)
    total_delivered = total_discarded = 0
    for seed in SEEDS:
        rng = random.Random(seed)
        plan, names = reset_plan(rng, SCENARIOS, PERIOD_A, PERIOD_B)
        plan = shifted(plan, now())
        end_time = max(start + cycles * PERIOD_B for _, start, cycles in plan) + 600
        sent = []
        delivered = []
        dst_edges = EdgeLog()
        stop = {"done": False}

        async def source():
            gap = 0
            while now() < end_time:
                await RisingEdge(dut.clk_a)
                gap -= 1
                fire = gap <= 0 and rng.random() < 0.5 and now() < end_time - 300
                dut.pulse_src.value = int(fire)
                if fire:
                    gap = 4
                await FallingEdge(dut.clk_a)
                if fire and not int(dut.pulse_src_rst.value):
                    sent.append(now() + PERIOD_A / 2)
            dut.pulse_src.value = 0

        async def destination():
            while now() < end_time:
                await FallingEdge(dut.clk_b)
                if int(dut.pulse_dst.value):
                    delivered.append(now() - PERIOD_B / 2)

        cocotb.start_soon(log_edges(dut.clk_b, dut.pulse_dst_rst, PERIOD_B, dst_edges, stop))
        cocotb.start_soon(drive_resets(dut.clk_a, dut.pulse_src_rst, plan, "a", []))
        cocotb.start_soon(drive_resets(dut.clk_b, dut.pulse_dst_rst, plan, "b", []))
        cocotb.start_soon(source())
        await destination()
        stop["done"] = True
        await ClockCycles(dut.clk_b, 2)

        # pulses carry no data, so each is known by the edge it is due at
        due = []
        errors = []
        for t in sent:
            edges = dst_edges.after(t, 3)
            if len(edges) == 3:
                due.append((edges[2][0], any(r for _, r in edges)))
        due_times = {round(t, 3): lossy for t, lossy in due}
        got = [round(t, 3) for t in delivered]
        if len(set(got)) != len(got):
            errors.append("a pulse delivered twice in one cycle")
        for t in got:
            if t not in due_times:
                errors.append(f"phantom pulse at {t}")
        for t, lossy in due_times.items():
            if not lossy and t not in got:
                errors.append(f"pulse due at {t} lost without a destination reset")
        assert not errors, f"seed {seed}: " + "; ".join(errors[:10])
        discarded = sum(1 for t, lossy in due_times.items() if t not in got)
        total_delivered += len(got)
        total_discarded += discarded
        dut._log.info(f"seed {seed}: {len(sent)} pulses, {len(got)} delivered, "
                      f"{discarded} discarded by destination resets, scenarios {names}")
    assert total_delivered > 500 and total_discarded > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def handshake_random_resets(dut):
    """Every taken word once, in order, with its data, at its third
    destination edge or at the first edge out of a destination reset, and
    discarded only by a destination reset that sees the source reset."""
    await start(dut)
    total_delivered = total_discarded = 0
    word = 0
    for seed in SEEDS:
        rng = random.Random(seed)
        plan, names = reset_plan(rng, SCENARIOS, PERIOD_A, PERIOD_B)
        plan = shifted(plan, now())
        end_time = max(start + cycles * PERIOD_B for _, start, cycles in plan) + 600
        taken = []
        delivered = []
        dst_edges = EdgeLog()
        src_seen = EdgeLog()
        stop = {"done": False}

        async def source():
            nonlocal word
            while now() < end_time:
                await RisingEdge(dut.clk_a)
                valid = rng.random() < 0.8 and now() < end_time - 300
                dut.hs_src_valid.value = int(valid)
                dut.hs_src_data.value = word & 0xFFFF
                await FallingEdge(dut.clk_a)
                if valid and int(dut.hs_src_ready.value):
                    taken.append((now() + PERIOD_A / 2, word & 0xFFFF))
                    word += 1
            dut.hs_src_valid.value = 0

        async def destination():
            while now() < end_time:
                await FallingEdge(dut.clk_b)
                if int(dut.hs_dst_valid.value):
                    delivered.append((now() - PERIOD_B / 2, int(dut.hs_dst_data.value)))

        cocotb.start_soon(log_edges(dut.clk_b, dut.hs_dst_rst, PERIOD_B, dst_edges, stop))
        cocotb.start_soon(log_samples(dut.clk_b, dut.hs_src_rst, src_seen, stop))
        cocotb.start_soon(drive_resets(dut.clk_a, dut.hs_src_rst, plan, "a", []))
        cocotb.start_soon(drive_resets(dut.clk_b, dut.hs_dst_rst, plan, "b", []))
        cocotb.start_soon(source())
        await destination()
        stop["done"] = True
        await ClockCycles(dut.clk_b, 2)
        got, discarded = check_toggle_crossing(f"handshake seed {seed}", taken, delivered,
                                               dst_edges, src_seen)
        total_delivered += got
        total_discarded += discarded
        dut._log.info(f"seed {seed}: {len(taken)} taken, {got} delivered, {discarded} "
                      f"discarded by overlapping resets, scenarios {names}")
    assert total_delivered > 500 and total_discarded > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def async_fifo_random_resets(dut):
    """Order, at most once, flush on every reset, no word from before a flush
    after it, every other word read, and the active rule, for every order and
    overlap of the two resets and resets in a flush."""
    await start(dut)
    sequence = 0
    total_read = total_flushed = 0
    for seed in SEEDS:
        rng = random.Random(seed)
        plan, names = reset_plan(rng, SCENARIOS, PERIOD_A, PERIOD_B, flush_side=True)
        plan = shifted(plan, now())
        resets_end = max(start + cycles * PERIOD_B for _, start, cycles in plan)
        end_time = resets_end + 1500
        writes = []
        reads = []
        wr_edges = EdgeLog()
        rd_edges = EdgeLog()
        stop = {"done": False}
        rates = {"wr": 0.7, "rd": 0.6}

        async def writer():
            nonlocal sequence
            while now() < end_time:
                await RisingEdge(dut.clk_a)
                if rng.random() < 0.01:
                    rates["wr"] = rng.choice([0.2, 0.7, 1.0])
                valid = rng.random() < rates["wr"] and now() < end_time - 800
                dut.af_wr_valid.value = int(valid)
                dut.af_wr_data.value = sequence & 0xFFFF
                await FallingEdge(dut.clk_a)
                if valid and int(dut.af_wr_ready.value):
                    writes.append((now() + PERIOD_A / 2, sequence))
                    sequence += 1
            dut.af_wr_valid.value = 0

        async def reader():
            while now() < end_time:
                await RisingEdge(dut.clk_b)
                if rng.random() < 0.01:
                    rates["rd"] = rng.choice([0.0, 0.3, 0.6, 1.0])
                ready = rng.random() < rates["rd"] or now() > end_time - 800
                dut.af_rd_ready.value = int(ready)
                await FallingEdge(dut.clk_b)
                if ready and int(dut.af_rd_valid.value):
                    reads.append((now() + PERIOD_B / 2, int(dut.af_rd_data.value)))

        cocotb.start_soon(log_edges(dut.clk_a, dut.af_wr_rst, PERIOD_A, wr_edges, stop,
                                    dut.af_wr_active))
        cocotb.start_soon(log_edges(dut.clk_b, dut.af_rd_rst, PERIOD_B, rd_edges, stop,
                                    dut.af_rd_active))
        cocotb.start_soon(drive_resets(dut.clk_a, dut.af_wr_rst, plan, "a", []))
        cocotb.start_soon(drive_resets(dut.clk_b, dut.af_rd_rst, plan, "b", []))
        cocotb.start_soon(writer())
        await reader()
        stop["done"] = True
        await ClockCycles(dut.clk_b, 2)
        dut.af_rd_ready.value = 0

        # words are sequence numbers modulo 2**16, unique within a seed
        base = writes[0][1] if writes else 0
        writes16 = [(t, w - base) for t, w in writes]
        reads16 = [(t, (w - base) & 0xFFFF) for t, w in reads]
        got, flushed = check_async_fifo(writes16, reads16, wr_edges, rd_edges,
                                        PERIOD_A, PERIOD_B, resets_end + 100)
        total_read += got
        total_flushed += flushed
        dut._log.info(f"seed {seed}: {len(writes)} written, {got} read, {flushed} flushed, "
                      f"scenarios {names}")
    assert total_read > 1000 and total_flushed > 0

"""The plant testbench (oscillators, SPI DACs, recovered clocks) and the model checks."""

import json
import math
import os
import random
import sys
import time
import traceback
from pathlib import Path

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "top"))

import test_bc_checkers  # noqa: E402
import test_checkers  # noqa: E402
import test_esmc  # noqa: E402
import test_esmc_checkers  # noqa: E402
import test_model  # noqa: E402
from sqmodel.link import MasterEnd, LinkConfig, CYCLE_FS  # noqa: E402
from wordpump import WordPump  # noqa: E402

ROOT = Path(os.environ.get("SQ_ROOT", HERE.parents[2]))
PPM_PER_CODE = 20.0 / 65536


def now_fs():
    return int(get_sim_time("step"))


async def idle_inputs(dut):
    for name in ("main_dac_sclk", "main_dac_mosi", "helper_dac_sclk", "helper_dac_mosi"):
        getattr(dut, name).value = 0
    dut.main_dac_cs_n.value = 1
    dut.helper_dac_cs_n.value = 1
    dut.serdes_tx_data.value = 0
    dut.serdes_rx_bitslip.value = 0
    dut.rst_rx.value = 0
    await Timer(1, "ns")


async def spi_frame(dut, prefix, code, bits=24, lead=1, early=False):
    """One DAC frame at clk_ref / 4, as the block must send it."""
    clk = dut.clk_ref
    sclk, mosi, cs_n = (getattr(dut, f"{prefix}_dac_{s}") for s in ("sclk", "mosi", "cs_n"))
    word = code & 0xFFFF
    await RisingEdge(clk)
    cs_n.value = 0
    if early:
        sclk.value = 1
        await RisingEdge(clk)
        sclk.value = 0
    for _ in range(lead):
        await RisingEdge(clk)
    for n in range(bits):
        mosi.value = (word >> (bits - 1 - n)) & 1 if bits - 1 - n < 16 else 0
        await RisingEdge(clk)
        sclk.value = 1
        await RisingEdge(clk)
        await RisingEdge(clk)
        sclk.value = 0
        await RisingEdge(clk)
    await RisingEdge(clk)
    cs_n.value = 1
    await RisingEdge(clk)


async def measure_period_fs(clk, cycles):
    await RisingEdge(clk)
    start = now_fs()
    for _ in range(cycles):
        await RisingEdge(clk)
    return (now_fs() - start) / cycles


@cocotb.test()
async def test_model_checks(dut):
    """Every pure-Python model check, so they run in CI without pytest."""
    await idle_inputs(dut)
    failed = []
    modules = (test_model, test_checkers, test_bc_checkers, test_esmc, test_esmc_checkers)
    checks = [(module, name) for module in modules
              for name in sorted(dir(module)) if name.startswith("test_")]
    names = [name for _, name in checks]
    for module, name in checks:
        try:
            getattr(module, name)()
        except Exception:  # report every failing check, not only the first
            failed.append(name)
            dut._log.error(f"{name}:\n{traceback.format_exc()}")
    dut._log.info(f"{len(names) - len(failed)} of {len(names)} model checks passed")
    assert not failed, f"model checks failed: {failed}"


@cocotb.test()
async def test_vcxo_follows_dac(dut):
    await idle_inputs(dut)
    plant = dut.u_plant
    plant.main_offset_ppt.value = 2_000_000
    plant.helper_offset_ppt.value = -1_500_000
    cycles = 4000
    for code, helper in ((32768, 32768), (0x1234, 0xEDCB), (0xF00D, 0x0FF2)):
        if code != 32768:
            await spi_frame(dut, "main", code)
            await spi_frame(dut, "helper", helper)
        assert int(plant.main_dac_code.value) == code
        assert int(plant.helper_dac_code.value) == helper
        period = await measure_period_fs(dut.clk_ref, cycles)
        want = 16e6 / (1 + 2e-6 + (code - 32768) * PPM_PER_CODE * 1e-6)
        # one femtosecond of rounding over the run is the only allowed error
        assert abs(period - want) * cycles <= 2, (code, period, want)
        period = await measure_period_fs(dut.clk_dmtd, cycles)
        want = 16e6 * 257 / 256 / (1 - 1.5e-6 + (helper - 32768) * PPM_PER_CODE * 1e-6)
        assert abs(period - want) * cycles <= 2, (code, period, want)
    assert int(plant.spi_violations.value) == 0
    # a short frame is refused and counted
    await spi_frame(dut, "main", 0x4444, bits=23)
    assert int(plant.main_dac_code.value) == 0xF00D
    assert int(plant.spi_violations.value) == 1
    # and so is an sclk edge in the cycle cs_n falls
    await spi_frame(dut, "main", 0x5555, bits=23, early=True)
    assert int(plant.spi_violations.value) >= 2
    assert int(plant.main_dac_frames.value) == 3


@cocotb.test()
async def test_recovered_clock(dut):
    await idle_inputs(dut)
    plant = dut.u_plant
    plant.noise_sigma_fs.value = 0
    plant.far_phase_fs.value = 3_000_000
    plant.rx_phase_fs[0].value = 1_234_567
    plant.rx_locked.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk_rx)
    for _ in range(200):
        await RisingEdge(dut.clk_rx)
        assert (now_fs() - 3_000_000 - 1_234_567) % CYCLE_FS == 0
    plant.noise_sigma_fs.value = 20_000
    deviations = []
    for _ in range(4000):
        await RisingEdge(dut.clk_rx)
        deviation = (now_fs() - 3_000_000 - 1_234_567) % CYCLE_FS
        deviations.append(deviation - CYCLE_FS if deviation > CYCLE_FS // 2 else deviation)
    rms = math.sqrt(sum(d * d for d in deviations) / len(deviations))
    mean = sum(deviations) / len(deviations)
    assert 18_000 < rms < 22_000 and abs(mean) < 1_500, (rms, mean)
    # unlocked, the CDR free-runs 50 ppm fast
    plant.rx_locked.value = 0
    period = await measure_period_fs(dut.clk_rx, 1000)
    assert abs(period - 16e6 / (1 + 50e-6)) < 1.0, period
    # a relock produces no runt pulse
    plant.noise_sigma_fs.value = 0
    plant.rx_phase_fs[0].value = 9_000_000
    plant.rx_locked.value = 1
    last = now_fs()
    for _ in range(50):
        await RisingEdge(dut.clk_rx)
        assert now_fs() - last >= CYCLE_FS // 2
        last = now_fs()
    assert (last - 3_000_000 - 9_000_000) % CYCLE_FS == 0


@cocotb.test()
async def test_link_throughput(dut):
    """Batched per-word cost of one port, both directions, with the model master."""
    await idle_inputs(dut)
    plant = dut.u_plant
    master = MasterEnd(0, LinkConfig(fiber_sm_subns=500 << 16), random.Random(1),
                       epoch_fs=1_800_000_000 * 10**15)
    plant.rx_locked.value = 1
    plant.far_phase_fs.value = 0
    plant.rx_phase_fs[0].value = master.connect()
    pump = WordPump(dut.u_serdes, [master])
    tasks = [cocotb.start_soon(pump.tx_loop()), cocotb.start_soon(pump.rx_loop(0))]
    cycles = 40000
    await RisingEdge(dut.clk_ref)
    start = int(plant.ref_cycles.value)
    wall = time.time()
    await Timer(cycles * 16, "ns")
    done = int(plant.ref_cycles.value) - start
    rate = done / (time.time() - wall)
    for task in tasks:
        task.cancel()
    dut._log.info(f"{rate:.0f} cycles per second with the plant alone")
    out = ROOT / "build" / "model_plant"
    out.mkdir(parents=True, exist_ok=True)
    (out / "results.json").write_text(json.dumps({"plant_cycles_per_second": rate}))
    assert len(pump.edges) >= done - 8
    assert all(b - a > 15_000_000 for a, b in zip(pump.edges[:100], pump.edges[1:100]))
    assert master.serdes.violations == []
    assert rate > 1000


@cocotb.test()
async def test_word_pump_timing(dut):
    """A word written at a batch strobe is sampled exactly where the model placed it."""
    await idle_inputs(dut)
    plant = dut.u_plant
    plant.noise_sigma_fs.value = 0
    plant.far_phase_fs.value = 0
    plant.rx_phase_fs[0].value = 5_000_000
    plant.rx_locked.value = 1

    class Probe:
        def __init__(self):
            self.slips = []
            self.resets = []

        def rx_word(self, edge_fs):
            # the word names the edge after which it is driven
            return ((edge_fs - 5_000_000) // CYCLE_FS) & 0xFFFFF

        def bitslip(self, cycle, committed):
            self.slips.append((cycle, committed))

        def rx_reset(self, cycle):
            self.resets.append(cycle)

        def tx_word(self, word, edge_fs):
            pass

    probe = Probe()
    pump = WordPump(dut.u_serdes, [probe])
    task = cocotb.start_soon(pump.rx_loop(0))
    for _ in range(40):
        await RisingEdge(dut.clk_rx)
    for _ in range(64):
        await RisingEdge(dut.clk_rx)
        await ReadOnly()
        driven = int(dut.serdes_rx_data.value)
        edge = (now_fs() - 5_000_000) // CYCLE_FS
        assert driven == edge & 0xFFFFF, (driven, edge)
        await RisingEdge(dut.clk_rx)
        # a bit-slip pulse reaches the model with the edge that sampled it
        dut.serdes_rx_bitslip.value = 1
        await RisingEdge(dut.clk_rx)
        dut.serdes_rx_bitslip.value = 0
        sampled = int(dut.u_serdes.g_rx[0].rx_count.value) - 1
        break
    for _ in range(24):
        await RisingEdge(dut.clk_rx)
    # rst_rx reaches the model with every edge that sampled it high, and a pulse
    # sampled in reset is not passed on as a slip
    dut.rst_rx.value = 1
    dut.serdes_rx_bitslip.value = 1
    await RisingEdge(dut.clk_rx)
    first_reset = int(dut.u_serdes.g_rx[0].rx_count.value) - 1
    for _ in range(2):
        await RisingEdge(dut.clk_rx)
    dut.rst_rx.value = 0
    dut.serdes_rx_bitslip.value = 0
    for _ in range(24):
        await RisingEdge(dut.clk_rx)
    task.cancel()
    assert len(probe.slips) == 1
    cycle, committed = probe.slips[0]
    assert cycle == sampled and 8 < committed <= 16, (probe.slips, sampled)
    assert probe.resets == [first_reset, first_reset + 1, first_reset + 2], \
        (probe.resets, first_reset)

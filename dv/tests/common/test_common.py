"""Unit tests of the common library: crossings, FIFOs, RAM and samplers."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from crossing_board import EdgeLog, check_toggle_crossing, log_edges, log_samples

PERIOD_A = 16.0
PERIOD_B = 16.3
PERIOD_C = 16.3

RESETS = ["level_rst", "pulse_src_rst", "pulse_dst_rst", "hs_src_rst", "hs_dst_rst",
          "af_wr_rst", "af_rd_rst", "sf_rst", "des_rst", "cs_rst"]
INPUTS = ["level_d", "pulse_src", "hs_src_valid", "hs_src_data", "af_wr_valid",
          "af_wr_data", "af_rd_ready", "sf_wr_valid", "sf_wr_data", "sf_rd_ready",
          "ram_wr_en", "ram_wr_addr", "ram_wr_data", "ram_rd_en", "ram_rd_addr", "des_d"]


def now():
    return get_sim_time(unit="ps") / 1000.0


async def start(dut):
    """Start the clocks and reset every block together."""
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


def bit(signal):
    return int(signal.value)


# Every test runs a few thousand cycles, so a lost transfer that leaves a loop
# waiting ends at this bound as a failure.
TIMEOUT_US = 200
FIFO_CYCLES = 4000


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_level_latency(dut):
    """q is d as sampled one edge earlier, after two flops."""
    await start(dut)
    rng = random.Random(1)
    samples = []

    async def drive():
        for _ in range(400):
            await FallingEdge(dut.clk_a)
            if rng.random() < 0.4:
                dut.level_d.value = rng.randrange(16)

    task = cocotb.start_soon(drive())
    errors = 0
    for cycle in range(380):
        await RisingEdge(dut.clk_b)
        samples.append(int(dut.level_d.value))
        await FallingEdge(dut.clk_b)
        if cycle == 200:
            dut.level_rst.value = 1
        if cycle == 203:
            dut.level_rst.value = 0
        q = int(dut.level_q.value)
        if 200 < cycle <= 204:
            expected = 0b1010
        elif cycle >= 1 and not 204 < cycle <= 205:
            expected = samples[-2]
        else:
            continue
        if q != expected:
            errors += 1
            dut._log.error(f"cycle {cycle}: q {q:x}, expected {expected:x}")
    task.cancel()
    assert errors == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_pulse_resets(dut):
    """Every pulse arrives once, also around a reset of either side alone."""
    await start(dut)
    rng = random.Random(2)
    sent = []          # (time, required)
    delivered = []
    dst_reset_windows = []
    done = False

    async def source():
        nonlocal done
        gap = 0
        for cycle in range(900):
            await RisingEdge(dut.clk_a)
            dut.pulse_src.value = 0
            if cycle == 300:
                dut.pulse_src_rst.value = 1
            if cycle == 305:
                dut.pulse_src_rst.value = 0
            first_after_reset = cycle == 305
            gap -= 1
            if first_after_reset or (gap <= 0 and rng.random() < 0.5):
                dut.pulse_src.value = 1
                gap = 4
            await FallingEdge(dut.clk_a)
            if bit(dut.pulse_src):
                if not bit(dut.pulse_src_rst):
                    sent.append(now())
        done = True

    async def destination():
        cycle = 0
        tail = 10
        while tail:
            assert cycle < 1000, "source still sending after 1,000 destination cycles"
            tail -= done
            await RisingEdge(dut.clk_b)
            if cycle == 500:
                dut.pulse_dst_rst.value = 1
                reset_start = now()
            if cycle == 507:
                dut.pulse_dst_rst.value = 0
                dst_reset_windows.append((reset_start, now()))
            await FallingEdge(dut.clk_b)
            if bit(dut.pulse_dst):
                delivered.append(now())
            cycle += 1

    cocotb.start_soon(source())
    await destination()

    def optional(t):
        return any(start - 5 * PERIOD_B <= t <= end for start, end in dst_reset_windows)

    pending = list(sent)
    for t_dst in delivered:
        match = [t for t in pending if t < t_dst <= t + 6 * PERIOD_B]
        assert match, f"pulse at {t_dst} ns matches no source pulse"
        # drop required pulses skipped over, they are reported below
        index = pending.index(match[0])
        skipped = [t for t in pending[:index] if not optional(t)]
        assert not skipped, f"source pulses {skipped} lost"
        pending = pending[index + 1:]
    lost = [t for t in pending if not optional(t)]
    assert not lost, f"source pulses {lost} lost"
    assert len(delivered) > 100
    dut._log.info(f"{len(sent)} sent, {len(delivered)} delivered")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_handshake_resets(dut):
    """Every taken word arrives once, in order, with its data, across resets
    of each side alone: at its third destination edge, or at the first edge
    after a destination reset. A reset of one side alone loses nothing."""
    await start(dut)
    rng = random.Random(3)
    taken = []
    arrived = []
    dst_edges = EdgeLog()
    src_seen = EdgeLog()
    stop = {"done": False}
    done = False
    word = 0x1234

    async def source():
        nonlocal done, word
        for cycle in range(1500):
            await RisingEdge(dut.clk_a)
            if cycle == 400:
                dut.hs_src_rst.value = 1
            if cycle == 404:
                dut.hs_src_rst.value = 0
            force = cycle == 404
            if force or rng.random() < 0.7:
                dut.hs_src_valid.value = 1
                dut.hs_src_data.value = word
            else:
                dut.hs_src_valid.value = 0
            await FallingEdge(dut.clk_a)
            if bit(dut.hs_src_rst):
                assert not bit(dut.hs_src_ready), "src_ready high in reset"
            if bit(dut.hs_src_valid) and bit(dut.hs_src_ready):
                taken.append((now() + PERIOD_A / 2, word))
                word = (word + 1) & 0xFFFF
        await RisingEdge(dut.clk_a)
        dut.hs_src_valid.value = 0
        done = True

    async def destination():
        cycle = 0
        while not done:
            assert cycle < 1600, "source still sending after 1,600 destination cycles"
            await RisingEdge(dut.clk_b)
            if cycle == 800:
                dut.hs_dst_rst.value = 1
            if cycle == 809:
                dut.hs_dst_rst.value = 0
            await FallingEdge(dut.clk_b)
            if bit(dut.hs_dst_valid):
                arrived.append((now() - PERIOD_B / 2, int(dut.hs_dst_data.value)))
            cycle += 1

    cocotb.start_soon(log_edges(dut.clk_b, dut.hs_dst_rst, PERIOD_B, dst_edges, stop))
    cocotb.start_soon(log_samples(dut.clk_b, dut.hs_src_rst, src_seen, stop))
    cocotb.start_soon(source())
    await destination()
    for _ in range(12):
        await FallingEdge(dut.clk_b)
        if bit(dut.hs_dst_valid):
            arrived.append((now() - PERIOD_B / 2, int(dut.hs_dst_data.value)))
    stop["done"] = True
    # words are consecutive numbers, unique in this test
    got, discarded = check_toggle_crossing("handshake", taken, arrived, dst_edges, src_seen)
    assert len(taken) > 100
    assert discarded == 0 and got == len(taken), f"{len(taken)} taken, {got} delivered"
    dut._log.info(f"{len(taken)} taken, {got} delivered")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def async_fifo_traffic_and_resets(dut):
    """Order, capacity, and the flush handshake for resets of either side alone."""
    await start(dut)
    rng = random.Random(4)
    writes = []        # (time, word)
    reads = []         # (time, word)
    resets = []        # [start, end, both active again]
    state = {"wr_prob": 0.7, "rd_prob": 0.6, "stop": False, "sequence": 0}

    async def writer():
        for _ in range(FIFO_CYCLES):
            if state["stop"]:
                break
            await RisingEdge(dut.clk_a)
            if rng.random() < state["wr_prob"] or state.get("force_write"):
                state["force_write"] = False
                dut.af_wr_valid.value = 1
                dut.af_wr_data.value = state["sequence"] & 0xFFFF
            else:
                dut.af_wr_valid.value = 0
            await FallingEdge(dut.clk_a)
            if bit(dut.af_wr_rst) or not bit(dut.af_wr_active):
                assert not bit(dut.af_wr_ready), "wr_ready while inactive"
            if bit(dut.af_wr_valid) and bit(dut.af_wr_ready):
                writes.append((now(), state["sequence"]))
                state["sequence"] += 1
        else:
            raise AssertionError(f"writer still running after {FIFO_CYCLES} cycles")

    async def reader():
        for _ in range(FIFO_CYCLES):
            if state["stop"]:
                break
            await RisingEdge(dut.clk_b)
            force = state.get("force_read", False)
            state["force_read"] = False
            dut.af_rd_ready.value = 1 if force or rng.random() < state["rd_prob"] else 0
            await FallingEdge(dut.clk_b)
            if bit(dut.af_rd_valid) and bit(dut.af_rd_ready):
                reads.append((now(), int(dut.af_rd_data.value)))
        else:
            raise AssertionError(f"reader still running after {FIFO_CYCLES} cycles")

    async def reset_side(name, clock, cycles, first_access):
        await RisingEdge(clock)
        getattr(dut, name).value = 1
        begin = now()
        await ClockCycles(clock, cycles)
        getattr(dut, name).value = 0
        state[first_access] = True
        end = now()
        for waited in range(40):
            await FallingEdge(dut.clk_b)
            if bit(dut.af_wr_active) and bit(dut.af_rd_active):
                break
        assert waited < 30, f"{name}: handshake not done {waited} cycles after reset"
        resets.append((begin, end, now()))
        dut._log.info(f"{name} {cycles} cycles: both sides active {waited} cycles after release")

    cocotb.start_soon(writer())
    cocotb.start_soon(reader())

    # random traffic
    await ClockCycles(dut.clk_a, 600)

    # capacity with the reader stopped
    state["wr_prob"] = 0.0
    state["rd_prob"] = 1.0
    await ClockCycles(dut.clk_b, 40)
    state["rd_prob"] = 0.0
    await ClockCycles(dut.clk_b, 4)
    stalled_from = len(writes)
    state["wr_prob"] = 1.0
    await ClockCycles(dut.clk_a, 60)
    assert len(writes) - stalled_from == 16, \
        f"{len(writes) - stalled_from} words stored with the reader stopped"
    state["rd_prob"] = 0.6
    state["wr_prob"] = 0.7
    await ClockCycles(dut.clk_a, 200)

    # write side reset alone, mid-traffic
    await reset_side("af_wr_rst", dut.clk_a, 3, "force_write")
    await ClockCycles(dut.clk_a, 200)

    # read side reset alone, mid-traffic
    await reset_side("af_rd_rst", dut.clk_b, 2, "force_read")
    await ClockCycles(dut.clk_a, 200)

    # a long read reset stops the writer, a full FIFO is flushed by a write reset
    state["rd_prob"] = 0.0
    await ClockCycles(dut.clk_a, 40)
    await reset_side("af_rd_rst", dut.clk_b, 60, "force_read")
    state["rd_prob"] = 0.0
    await ClockCycles(dut.clk_a, 40)
    await reset_side("af_wr_rst", dut.clk_a, 1, "force_write")
    state["rd_prob"] = 0.6
    await ClockCycles(dut.clk_a, 300)

    # drain
    state["wr_prob"] = 0.0
    state["rd_prob"] = 1.0
    await ClockCycles(dut.clk_b, 60)
    state["stop"] = True
    await ClockCycles(dut.clk_b, 4)

    # words are unique sequence numbers
    written_at = {word: t for t, word in writes}
    read_words = [word for _, word in reads]
    assert all(b > a for a, b in zip(read_words, read_words[1:])), "read out of order or twice"
    read_set = set(read_words)
    for t_read, word in reads:
        for begin, _end, _active in resets:
            if written_at[word] < begin:
                assert t_read < begin + 6 * PERIOD_B, \
                    f"word {word} from before the reset at {begin} read at {t_read}"
    for t_write, word in writes:
        if word in read_set:
            continue
        assert any(t_write < active for _b, _e, active in resets), \
            f"word {word} written at {t_write} lost without a reset"
    last_active = resets[-1][2]
    late = [word for t, word in writes if t > last_active]
    assert late and all(word in read_set for word in late)
    assert len(reads) > 500
    dut._log.info(f"{len(writes)} written, {len(reads)} read, "
                  f"{len(writes) - len(reads)} flushed by {len(resets)} resets")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sync_fifo_model(dut):
    """Level, capacity and order against a queue model, reset mid-traffic."""
    await start(dut)
    rng = random.Random(5)
    model = []
    depth = 8
    popped = 0
    for cycle in range(1500):
        await RisingEdge(dut.clk_a)
        if cycle == 700:
            dut.sf_rst.value = 1
        if cycle == 703:
            dut.sf_rst.value = 0
        phase = (cycle // 150) % 3
        wr_prob, rd_prob = [(0.6, 0.6), (0.9, 0.2), (0.2, 0.9)][phase]
        dut.sf_wr_valid.value = 1 if cycle == 703 or rng.random() < wr_prob else 0
        dut.sf_wr_data.value = rng.randrange(1 << 16)
        dut.sf_rd_ready.value = 1 if rng.random() < rd_prob else 0
        await FallingEdge(dut.clk_a)
        if bit(dut.sf_rst):
            assert not bit(dut.sf_wr_ready) and not bit(dut.sf_rd_valid)
            model = []
            continue
        assert int(dut.sf_level.value) == len(model), f"cycle {cycle}: level"
        assert bit(dut.sf_wr_ready) == (len(model) < depth), f"cycle {cycle}: wr_ready"
        if cycle == 703:
            assert bit(dut.sf_wr_ready), "no write in the first cycle after reset"
        if bit(dut.sf_rd_valid):
            assert model and int(dut.sf_rd_data.value) == model[0], f"cycle {cycle}: data"
        pop = bit(dut.sf_rd_valid) and bit(dut.sf_rd_ready)
        if bit(dut.sf_wr_valid) and bit(dut.sf_wr_ready):
            model.append(int(dut.sf_wr_data.value))
        if pop:
            model.pop(0)
            popped += 1
    assert popped > 500


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ram_across_clocks(dut):
    """Words written on clk_a read back on clk_b one cycle after rd_en."""
    await start(dut)
    rng = random.Random(6)
    history = {}       # address -> [(write edge time, word)]

    async def writer():
        for _ in range(500):
            await RisingEdge(dut.clk_a)
            address = rng.randrange(64)
            if rng.random() < 0.5:
                dut.ram_wr_en.value = 1
                dut.ram_wr_addr.value = address
                dut.ram_wr_data.value = rng.randrange(1 << 16)
            else:
                dut.ram_wr_en.value = 0
            await FallingEdge(dut.clk_a)
            if bit(dut.ram_wr_en):
                edge = now() + PERIOD_A / 2
                history.setdefault(address, []).append((edge, int(dut.ram_wr_data.value)))
        await RisingEdge(dut.clk_a)
        dut.ram_wr_en.value = 0

    def word_at(address, time):
        older = [word for edge, word in history.get(address, []) if edge < time]
        return older[-1] if older else None

    cocotb.start_soon(writer())
    checked = 0
    pending = None
    expected = None
    for _ in range(480):
        await RisingEdge(dut.clk_b)
        if pending is not None:
            word = word_at(pending, now())
            expected = word if word is not None else None
        pending = None
        if history and rng.random() < 0.6:
            pending = rng.choice(list(history))
            dut.ram_rd_en.value = 1
            dut.ram_rd_addr.value = pending
        else:
            dut.ram_rd_en.value = 0
        await FallingEdge(dut.clk_b)
        if expected is not None:
            data = int(dut.ram_rd_data.value)
            assert data == expected, f"read {data:04x}, expected {expected:04x}"
            checked += 1
    assert checked > 400


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def dual_edge_sampler_timing(dut):
    """Samples of rising edge m and falling edge m + 1/2 appear from edge m + 3."""
    await start(dut)
    rng = random.Random(7)
    rise = {}
    fall = {}
    reset_at = {}
    errors = 0
    checked = 0

    async def drive():
        # change d 3 ns and 11 ns after each rising edge, away from both edges
        while True:
            await RisingEdge(dut.clk_a)
            await Timer(3, unit="ns")
            dut.des_d.value = rng.randrange(2)
            await Timer(8, unit="ns")
            dut.des_d.value = rng.randrange(2)

    task = cocotb.start_soon(drive())
    for edge in range(600):
        await RisingEdge(dut.clk_a)
        rise[edge] = bit(dut.des_d)
        reset_at[edge] = bit(dut.des_rst)
        if edge == 300:
            dut.des_rst.value = 1
        if edge == 302:
            dut.des_rst.value = 0
        await FallingEdge(dut.clk_a)
        fall[edge] = bit(dut.des_d)
        if edge < 3 or any(reset_at[e] for e in range(edge - 3, edge + 1)):
            continue
        q_rise, q_fall = bit(dut.des_q_rise), bit(dut.des_q_fall)
        if q_rise != rise[edge - 3] or q_fall != fall[edge - 3]:
            errors += 1
            dut._log.error(f"edge {edge}: q_rise {q_rise} q_fall {q_fall}, expected "
                           f"{rise[edge - 3]} {fall[edge - 3]}")
        checked += 1
    task.cancel()
    assert errors == 0 and checked > 500


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def clk_sampler_follows_clock(dut):
    """q is clk_c as sampled at the previous rising edge of clk_a."""
    await start(dut)
    samples = []
    ones = 0
    for edge in range(400):
        await RisingEdge(dut.clk_a)
        samples.append(bit(dut.clk_c))
        await FallingEdge(dut.clk_a)
        if edge >= 2:
            assert bit(dut.cs_q) == samples[-2], f"edge {edge}"
            ones += bit(dut.cs_q)
    assert 100 < ones < 300

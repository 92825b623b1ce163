"""DDMTD detector at the product size (N = 2^14) with noisy recovered clocks."""

import math
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.dmtd import REF_PERIOD_FS, EdgeClock, deglitch  # noqa: E402

LOG2N = 14
N = 1 << LOG2N
LSB_FS = REF_PERIOD_FS / N
HALF_FS = REF_PERIOD_FS // 2
BEAT_FS = (N + 1) * REF_PERIOD_FS
MASK64 = (1 << 64) - 1

# must match the parameters of sq_dmtd_noise_tb
REF_START_FS = 100_000_001
HELPER_START_FS = 100_012_346
HELPER_NUM = REF_PERIOD_FS * (N + 1)

# tags reach the ref-side outputs a few cycles after the helper sample
LATENCY_MAX_FS = 400_000_000
THR = 512

PORTS = [
    dict(seed=0x9E3779B97F4A7C15, sigma=5_000, delay=3_300_000),
    dict(seed=0xD1B54A32D192ED03, sigma=40_000, delay=11_100_000),
]


def now_fs():
    return int(round(get_sim_time("fs")))


def helper_time(k):
    """Rising edge k of the helper clock, as the testbench makes it."""
    return HELPER_START_FS + 2 * ((k * HELPER_NUM) // (2 * N))


def helper_index_after(t):
    k = max(0, (t - HELPER_START_FS) * N // HELPER_NUM - 2)
    while helper_time(k) <= t:
        k += 1
    return k


def noise_sequence(seed, sigma):
    """Edge noise of the testbench, one value per cycle."""
    state = seed
    while True:
        total = 0
        for _ in range(3):
            state ^= (state << 13) & MASK64
            state ^= state >> 7
            state ^= (state << 17) & MASK64
            for j in range(4):
                total += (state >> (16 * j)) & 0xFFFF
        yield ((total - 393210) * sigma) >> 16


def recovered_edges(port, t_end):
    """Transitions of a recovered clock of the testbench up to t_end."""
    noise = noise_sequence(port["seed"], port["sigma"])
    now = REF_START_FS // 2
    out = []
    k = 0
    while now < t_end:
        rise = (REF_START_FS + port["delay"] + k * REF_PERIOD_FS + next(noise)) | 1
        if rise <= now:
            rise = now + 2
        out += [(rise, 1), (rise + HALF_FS, 0)]
        now = rise + HALF_FS
        k += 1
    return out


class RefClock:
    def value(self, t):
        if t <= REF_START_FS:
            return 0
        return 1 if (t - REF_START_FS) % REF_PERIOD_FS < HALF_FS else 0


class XorClock:
    def __init__(self, first, second):
        self.first = first
        self.second = second

    def value(self, t):
        return self.first.value(t) ^ self.second.value(t)


def model_tags(clock, t_from, t_to, thr):
    """Model tags [(emit_time_fs, raw_tag, glitch)] between two times."""
    first = helper_index_after(t_from)
    last = helper_index_after(t_to)
    samples = [(k, clock.value(helper_time(k))) for k in range(first, last)]
    return [(helper_time(k), raw, g) for k, raw, g in deglitch(samples, thr)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.tags = [[], [], []]
        self.phases = [[], []]
        self.glitch_events = [[], [], []]
        self.lost_events = [[], [], []]
        self.flips = [[], []]

    async def start(self):
        dut = self.dut
        dut.rst_ref.value = 1
        dut.rst_dmtd.value = 1
        dut.por_ref.value = 1
        dut.por_dmtd.value = 1
        dut.cfg_deglitch_thr.value = THR
        dut.rx_flip.value = 0
        dut.seed0.value = PORTS[0]["seed"]
        dut.seed1.value = PORTS[1]["seed"]
        dut.sigma0_fs.value = PORTS[0]["sigma"]
        dut.sigma1_fs.value = PORTS[1]["sigma"]
        dut.delay0_fs.value = PORTS[0]["delay"]
        dut.delay1_fs.value = PORTS[1]["delay"]
        await Timer(REF_START_FS + 1_000 - now_fs(), "fs")
        await ClockCycles(dut.clk_ref, 3)
        dut.por_ref.value = 0
        dut.por_dmtd.value = 0
        await ClockCycles(dut.clk_ref, 1)
        dut.rst_ref.value = 0
        await ClockCycles(dut.clk_dmtd, 4)
        dut.rst_dmtd.value = 0

    async def monitor(self):
        """Sample the outputs mid-cycle while any of them is active."""
        dut = self.dut
        while True:
            await RisingEdge(dut.any_event)
            while True:
                await FallingEdge(dut.clk_ref)
                if not int(dut.any_event.value):
                    break
                self.record(now_fs())

    def record(self, t):
        dut = self.dut
        tag_valid = int(dut.tag_valid.value)
        tags = int(dut.tag.value)
        glitches = int(dut.glitch.value)
        phase_valid = int(dut.phase_valid.value)
        phases = int(dut.phase.value)
        glitch = int(dut.evt_glitch.value)
        lost = int(dut.evt_channel_lost.value)
        for ch in range(3):
            if tag_valid >> ch & 1:
                self.tags[ch].append((t, (tags >> (ch * LOG2N)) & (N - 1), bool(glitches >> ch & 1)))
            if glitch >> ch & 1:
                self.glitch_events[ch].append(t)
            if lost >> ch & 1:
                self.lost_events[ch].append(t)
        for p in range(2):
            if phase_valid >> p & 1:
                self.phases[p].append((t, (phases >> (p * LOG2N)) & (N - 1)))

    async def flip(self, port, t_on, t_off):
        """Invert a recovered clock between two odd times."""
        signal = self.dut.rx_flip
        for t, level in ((t_on, 1), (t_off, 0)):
            await Timer(t - now_fs(), "fs")
            signal.value = (int(signal.value) & ~(1 << port)) | (level << port)
            self.flips[port].append((t, level))

    def clocks(self, t_end):
        out = [RefClock()]
        for p in range(2):
            clock = EdgeClock(recovered_edges(PORTS[p], t_end))
            if self.flips[p]:
                clock = XorClock(clock, EdgeClock(self.flips[p]))
            out.append(clock)
        return out

    def check_tags(self, t_from, t_to, skip_fs):
        """Every observed tag in (t_from + skip_fs, t_to) matches the model."""
        clocks = self.clocks(t_to)
        origin = None
        for ch in range(3):
            model = model_tags(clocks[ch], t_from, t_to, THR)
            observed = [o for o in self.tags[ch] if t_from + skip_fs < o[0] < t_to]
            used = []
            for t_obs, tag, glitch in observed:
                match = [i for i, m in enumerate(model) if 0 < t_obs - m[0] < LATENCY_MAX_FS]
                assert len(match) == 1, f"ch {ch}: tag at {t_obs} fs has {len(match)} model edges"
                i = match[0]
                used.append(i)
                raw, expected_glitch = model[i][1], model[i][2]
                if origin is None:
                    assert ch == 0, "the check must start with channel 0 tags"
                    origin = (tag - raw) % N
                assert tag == (raw + origin) % N, \
                    f"ch {ch} at {t_obs} fs: tag {tag}, model {(raw + origin) % N}"
                assert glitch == expected_glitch, \
                    f"ch {ch} at {t_obs} fs: glitch {glitch}, model {expected_glitch}"
            assert used, f"ch {ch}: no tag"
            missing = [m for i, m in enumerate(model) if min(used) <= i <= max(used) and i not in used]
            assert not missing, f"ch {ch}: model edges not seen: {missing[:3]}"

    def check_phases(self, port, t_from, t_to):
        """Phases are tag differences and average to the true delay."""
        errors = []
        for t, phase in self.phases[port]:
            if not t_from < t < t_to:
                continue
            rx = [o for o in self.tags[port + 1] if o[0] < t][-1]
            ref = [o for o in self.tags[0] if o[0] <= rx[0]][-1]
            assert phase == (rx[1] - ref[1]) % N, f"port {port} at {t}: phase {phase}"
            err = (phase * LSB_FS - PORTS[port]["delay"]) % REF_PERIOD_FS
            errors.append(err - REF_PERIOD_FS if err >= HALF_FS else err)
        count = len(errors)
        mean = sum(errors) / count
        spread = math.sqrt(sum((e - mean) ** 2 for e in errors) / max(count - 1, 1))
        bound = LSB_FS + 4 * spread / math.sqrt(count)
        assert abs(mean) <= bound, f"port {port}: mean phase error {mean:.0f} fs, bound {bound:.0f} fs"
        return count, mean, spread


# the clocks keep running from one test to the next, and so does the bench
BENCH = {}


async def bench_for(dut):
    if "bench" not in BENCH:
        BENCH["bench"] = Bench(dut)
        await BENCH["bench"].start()
    bench = BENCH["bench"]
    cocotb.start_soon(bench.monitor())
    return bench


def beat_edge_index(port, t_after):
    """Helper index where the noise-free clock of a port first samples high."""
    start = REF_START_FS + PORTS[port]["delay"]

    def level(k):
        t = helper_time(k)
        return 1 if t > start and (t - start) % REF_PERIOD_FS < HALF_FS else 0

    k = helper_index_after(t_after)
    while level(k):
        k += 1
    while not level(k):
        k += 1
    return k


@cocotb.test()
async def product_clean(dut):
    """5 ps and 40 ps RMS on the two recovered clocks, threshold 512: no
    glitch over ten beats, tags model exact, phases at the true delay."""
    bench = await bench_for(dut)
    t_from = now_fs()
    await Timer(12 * BEAT_FS, "fs")
    t_to = now_fs()
    bench.check_tags(t_from, t_to, skip_fs=2 * BEAT_FS)
    for ch in range(3):
        tags = [o for o in bench.tags[ch] if t_from + 2 * BEAT_FS < o[0] < t_to]
        assert len(tags) >= 9, f"ch {ch}: {len(tags)} tags"
        assert not any(g for _, _, g in tags), f"ch {ch}: glitch flag on a clean clock"
    for p in range(2):
        count, mean, spread = bench.check_phases(p, t_from + 2 * BEAT_FS, t_to)
        dut._log.info("port %d, %d fs RMS: %d phases, mean error %.0f fs, spread %.0f fs",
                      p, PORTS[p]["sigma"], count, mean, spread)
    assert not any(bench.glitch_events), f"glitch events {bench.glitch_events}"
    assert not any(bench.lost_events), f"lost events {bench.lost_events}"


@cocotb.test()
async def product_glitch(dut):
    """Runts on port 0 at the product size: one 300 samples ahead of the beat
    edge is bounce, ones 700 samples ahead and in the middle of either half
    are flagged with the next tag."""
    bench = await bench_for(dut)
    t_from = now_fs()
    edge = beat_edge_index(0, t_from + BEAT_FS)
    plan = [(edge - 300, False), (edge + 2 * N - 700, True),
            (edge + 4 * N - N // 4, True), (edge + 5 * N + N // 4, True)]
    for k, _ in plan:
        t = helper_time(k)
        await bench.flip(0, t - 200_001, t + 150_001)
    await Timer(helper_time(edge + 8 * N) - now_fs(), "fs")
    t_to = now_fs()
    bench.check_tags(t_from, t_to, skip_fs=BEAT_FS // 2)

    flagged = [t for t, _, g in bench.tags[1] if g and t_from < t < t_to]
    window = BEAT_FS + LATENCY_MAX_FS
    for k, expect in plan:
        t_fault = helper_time(k)
        hits = [t for t in flagged if 0 < t - t_fault < window]
        assert len(hits) == (1 if expect else 0), f"runt at sample {k - edge}: flags at {hits}"
        if hits:
            dut._log.info("runt at sample %d flagged after %.2f beats", k - edge,
                          (hits[0] - t_fault) / BEAT_FS)
    assert len(flagged) == 3, f"flagged tags at {flagged}"
    assert bench.glitch_events[1] == flagged
    assert not bench.glitch_events[0] and not bench.glitch_events[2]

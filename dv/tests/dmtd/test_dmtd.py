"""DDMTD detector tests against the detector model of sqmodel."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.dmtd import (REF_PERIOD_FS, EdgeClock, IdealClock, channel_tags,  # noqa: E402
                          helper_period_fs, wrap_phase_error_fs)

LOG2N = 8
N = 1 << LOG2N
LSB_FS = REF_PERIOD_FS >> LOG2N
HELPER_FS = helper_period_fs(LOG2N)
BEAT_FS = (N + 1) * REF_PERIOD_FS
# every test runs in the same simulation, so the clocks of a test start at a
# multiple of this after the previous one ends
TEST_GRID_FS = 1_000_000_000
REF_OFFSET_FS = 100_000_000
HELPER_OFFSET_FS = REF_OFFSET_FS + 12_345
# tags reach the ref-side outputs a few cycles after the window closes
LATENCY_MAX_FS = 400_000_000
THR_DEFAULT = 16


def now_fs():
    return int(round(get_sim_time("fs")))


def safe_delay(delay_fs):
    """Nudge a delay so that no recovered edge meets a helper edge exactly."""
    delay_fs %= REF_PERIOD_FS
    if (HELPER_OFFSET_FS - REF_OFFSET_FS - delay_fs) % 62_500 == 0:
        delay_fs += 7
    return delay_fs


class PiecewiseClock:
    """Clock model made of segments that begin at given times."""

    def __init__(self):
        self.segments = []

    def add(self, start_fs, model):
        self.segments.append((start_fs, model))

    def value(self, t):
        current = None
        for start, model in self.segments:
            if start < t:
                current = model
            else:
                break
        return current.value(t) if current is not None else 0


class Constant:
    def __init__(self, level):
        self.level = level

    def value(self, _t):
        return self.level


class Bench:
    def __init__(self, dut, thr=THR_DEFAULT):
        self.dut = dut
        base = (now_fs() // TEST_GRID_FS + 1) * TEST_GRID_FS
        self.base = base
        self.ref_start = base + REF_OFFSET_FS
        self.helper_start = base + HELPER_OFFSET_FS
        self.thr = thr
        self.thr_changes = []
        self.ref_model = IdealClock(self.ref_start)
        self.rx_models = [PiecewiseClock(), PiecewiseClock()]
        self.rx_signals = [dut.clk_rx0, dut.clk_rx1]
        self.rx_clocks = [None, None]
        self.tags = [[], [], []]
        self.phases = [[], []]
        self.lost_events = [[], [], []]
        self.glitch_events = [[], [], []]
        self.lost_trace = []
        self.dmtd_resets = []
        self.ref_resets = []

    async def start(self, delays_fs):
        dut = self.dut
        for sig in [dut.clk_ref, dut.clk_dmtd, dut.clk_rx0, dut.clk_rx1]:
            sig.value = 0
        dut.rst_ref.value = 1
        dut.rst_dmtd.value = 1
        dut.por_ref.value = 1
        dut.por_dmtd.value = 1
        dut.cfg_deglitch_thr.value = self.thr
        for p in range(2):
            self.rx_models[p].add(0, Constant(0))
        cocotb.start_soon(self._start_clock(dut.clk_ref, REF_PERIOD_FS, self.ref_start))
        cocotb.start_soon(self._start_clock(dut.clk_dmtd, HELPER_FS, self.helper_start))
        for p, delay in enumerate(delays_fs):
            if delay is not None:
                cocotb.start_soon(self.start_rx(p, self.ref_start + safe_delay(delay)))
        await Timer(self.ref_start + 1_000 - now_fs(), "fs")
        await ClockCycles(dut.clk_ref, 3)
        dut.por_ref.value = 0
        dut.por_dmtd.value = 0
        await ClockCycles(dut.clk_ref, 1)
        dut.rst_ref.value = 0
        await ClockCycles(dut.clk_dmtd, 4)
        dut.rst_dmtd.value = 0
        cocotb.start_soon(self.monitor())
        # A beat is a whole number of helper periods, so every later action
        # timed in beats stays this far from the helper edges.
        await Timer(3_333, "fs")

    async def _start_clock(self, signal, period, start):
        await Timer(start - now_fs(), "fs")
        Clock(signal, period, unit="fs", impl="gpi").start(start_high=True)

    async def start_rx(self, port, start_fs):
        """Start an ideal recovered clock whose first rising edge is at start_fs."""
        await Timer(start_fs - now_fs(), "fs")
        self.rx_models[port].add(start_fs, IdealClock(start_fs))
        self.rx_clocks[port] = Clock(self.rx_signals[port], REF_PERIOD_FS, unit="fs", impl="gpi")
        self.rx_clocks[port].start(start_high=True)

    def stop_rx(self, port):
        """Stop a recovered clock now and hold it low."""
        t = now_fs()
        if self.rx_clocks[port] is not None:
            self.rx_clocks[port].stop()
            self.rx_clocks[port] = None
        self.rx_signals[port].value = 0
        self.rx_models[port].add(t, Constant(0))

    async def restart_rx(self, port, delay_fs):
        """Restart a recovered clock on the grid of clk_ref plus delay_fs."""
        self.stop_rx(port)
        t = now_fs()
        grid = self.ref_start + safe_delay(delay_fs)
        start = grid + ((t - grid) // REF_PERIOD_FS + 2) * REF_PERIOD_FS
        await self.start_rx(port, start)

    async def drive_edges(self, port, transitions):
        """Drive a recovered clock from an explicit list of transitions."""
        self.stop_rx(port)
        self.rx_models[port].add(transitions[0][0] - 1, EdgeClock(transitions))
        for t, v in transitions:
            await Timer(t - now_fs(), "fs")
            self.rx_signals[port].value = v

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_ref)
            t = now_fs()
            tag_valid = int(dut.tag_valid.value)
            if tag_valid:
                tags = int(dut.tag.value)
                glitches = int(dut.glitch.value)
                for ch in range(3):
                    if tag_valid >> ch & 1:
                        self.tags[ch].append((t, (tags >> (ch * LOG2N)) & (N - 1),
                                              bool(glitches >> ch & 1)))
            phase_valid = int(dut.phase_valid.value)
            if phase_valid:
                phases = int(dut.phase.value)
                for p in range(2):
                    if phase_valid >> p & 1:
                        self.phases[p].append((t, (phases >> (p * LOG2N)) & (N - 1)))
            lost = int(dut.evt_channel_lost.value)
            glitch = int(dut.evt_glitch.value)
            for ch in range(3):
                if lost >> ch & 1:
                    self.lost_events[ch].append(t)
                if glitch >> ch & 1:
                    self.glitch_events[ch].append(t)
            self.lost_trace.append((t, int(dut.lost.value)))

    def set_thr(self, thr):
        self.dut.cfg_deglitch_thr.value = thr
        self.thr_changes.append((now_fs(), thr))
        self.thr = thr

    async def beats(self, count):
        await Timer(count * BEAT_FS, "fs")

    # checking

    def model_tags(self, ch, t_from, t_to, thr):
        clock = self.ref_model if ch == 0 else self.rx_models[ch - 1]
        first = max(0, (t_from - self.helper_start) // HELPER_FS)
        last = (t_to - self.helper_start) // HELPER_FS
        return channel_tags(clock, self.helper_start, HELPER_FS, first, last, thr)

    def check_segment(self, t_from, t_to, thr, skip_fs=BEAT_FS):
        """Match every observed tag in (t_from + skip, t_to) with the model.

        The model runs from t_from, and the first skip_fs are ignored because the
        detector may start from a different state there. The counter origin is
        taken from the first matched channel 0 tag and then holds for every
        tag of every channel in the segment.
        """
        origin = None
        checked = 0
        for ch in range(3):
            model = self.model_tags(ch, t_from, t_to, thr)
            observed = [o for o in self.tags[ch] if t_from + skip_fs < o[0] < t_to]
            used = set()
            for t_obs, tag, glitch in observed:
                match = [i for i, m in enumerate(model) if 0 < t_obs - m[0] < LATENCY_MAX_FS]
                if len(match) != 1:
                    near = min((abs(t_obs - m[0]), t_obs - m[0]) for m in model) if model else None
                    raise AssertionError(
                        f"ch {ch}: tag at {t_obs} fs has {len(match)} model edges, nearest {near}")
                i = match[0]
                used.add(i)
                raw, mglitch = model[i][1], model[i][2]
                if origin is None:
                    assert ch == 0, "segment must start with channel 0 tags"
                    origin = (tag - raw) % N
                if tag != (raw + origin) % N:
                    clock = self.ref_model if ch == 0 else self.rx_models[ch - 1]
                    k0 = (model[i][0] - self.helper_start) // HELPER_FS
                    seq = [(k, clock.value(self.helper_start + k * HELPER_FS),
                            (self.helper_start + k * HELPER_FS) % REF_PERIOD_FS)
                           for k in range(k0 - 40, k0 + 1)]
                    self.dut._log.info("samples before emit: %s", seq)
                    self.dut._log.info("segments: %s", [(a, type(b).__name__, getattr(b, 'start', None)) for a, b in clock.segments] if hasattr(clock, 'segments') else None)
                assert tag == (raw + origin) % N, \
                    f"ch {ch} at {t_obs} fs: tag {tag}, model {(raw + origin) % N}"
                assert glitch == mglitch, f"ch {ch} at {t_obs} fs: glitch {glitch}, model {mglitch}"
                checked += 1
            # every model edge between the first and last observed must be seen
            if observed:
                lo, hi = min(used), max(used)
                missing = [m for i, m in enumerate(model) if lo <= i <= hi and i not in used]
                assert not missing, f"ch {ch}: model edges not seen: {missing[:3]}"
        return checked

    def check_phases(self, t_from, t_to, delays):
        """Each phase is the port's tag minus the latest clk_ref tag, and is
        within one LSB of the true delay."""
        count = 0
        for p in range(2):
            for t, phase in self.phases[p]:
                if not t_from < t < t_to:
                    continue
                rx = [o for o in self.tags[p + 1] if o[0] < t][-1]
                ref = [o for o in self.tags[0] if o[0] <= rx[0]][-1]
                assert phase == (rx[1] - ref[1]) % N, f"port {p} at {t}: phase {phase}"
                if delays[p] is not None:
                    err = wrap_phase_error_fs(phase, safe_delay(delays[p]), LOG2N)
                    assert -LSB_FS <= err <= LSB_FS, \
                        f"port {p}: phase {phase} for delay {delays[p]} fs, error {err} fs"
                count += 1
        return count


@cocotb.test()
async def tag_period(dut):
    """Tags come once per N + 1 reference cycles and are steady on every channel."""
    bench = Bench(dut)
    delays = [3_100_000, 11_700_000]
    await bench.start(delays)
    t0 = now_fs()
    await bench.beats(12)
    t1 = now_fs()
    for ch in range(3):
        times = [t for t, _, _ in bench.tags[ch] if t > t0 + BEAT_FS]
        assert len(times) >= 9, f"ch {ch}: only {len(times)} tags"
        gaps = [(b - a) // REF_PERIOD_FS for a, b in zip(times, times[1:])]
        assert all(N <= g <= N + 2 for g in gaps), f"ch {ch}: gaps {gaps}"
        span = (times[-1] - times[0]) / REF_PERIOD_FS
        assert abs(span - (N + 1) * len(gaps)) <= 1, f"ch {ch}: {span} cycles for {len(gaps)} beats"
        values = {tag for t, tag, _ in bench.tags[ch] if t > t0 + BEAT_FS}
        assert len(values) == 1, f"ch {ch}: tags move {values}"
    checked = bench.check_segment(bench.ref_start, t1, THR_DEFAULT, skip_fs=t0 - bench.ref_start + BEAT_FS)
    assert checked >= 27
    assert bench.check_phases(t0 + BEAT_FS, t1, delays) >= 18
    assert not any(bench.glitch_events), "clean clocks must not glitch"
    assert int(dut.lost.value) == 0 and int(dut.phase_ok.value) == 3


@cocotb.test()
async def phase_sweep(dut):
    """Phase against the model over the whole cycle, including both sides of the wrap."""
    rng = random.Random(11)
    bench = Bench(dut)
    points = [0, 20_000, LSB_FS - 1_000, LSB_FS + 1_000, 4_000_000, 7_999_000,
              8_030_000, 12_345_678, REF_PERIOD_FS - LSB_FS, REF_PERIOD_FS - 30_000,
              REF_PERIOD_FS - 1_000]
    points += [rng.randrange(REF_PERIOD_FS) for _ in range(5)]
    pairs = list(zip(points, reversed(points)))
    await bench.start([pairs[0][0], pairs[0][1]])
    await bench.beats(2)
    total = 0
    for i, (d0, d1) in enumerate(pairs):
        if i:
            cocotb.start_soon(bench.restart_rx(0, d0))
            await bench.restart_rx(1, d1)
        t_from = now_fs()
        await bench.beats(4)
        t_to = now_fs()
        total += bench.check_phases(t_from + 2 * BEAT_FS, t_to, [d0, d1])
    assert total >= 2 * len(pairs) * 2, f"only {total} phases checked"
    bench.check_segment(bench.ref_start, now_fs(), THR_DEFAULT, skip_fs=BEAT_FS)


def jittered_edges(start_fs, cycles, sigma_fs, rng, extra=()):
    """Transitions of a 16 ns clock whose edges carry white Gaussian jitter.

    Edge times are kept off the 500 fs grid of the helper edges.
    """
    out = []
    for k in range(cycles):
        for half, level in ((0, 1), (1, 0)):
            t = start_fs + k * REF_PERIOD_FS + half * REF_PERIOD_FS // 2
            t += int(rng.gauss(0, sigma_fs))
            t = t - t % 500 + 137
            out.append((t, level))
    out += list(extra)
    out.sort()
    # a jittered edge may pass its neighbour, keep the order of levels sane
    cleaned = []
    for t, v in out:
        if cleaned and cleaned[-1][0] >= t:
            t = cleaned[-1][0] + 500
        cleaned.append((t, v))
    return cleaned


@cocotb.test()
async def jitter_deglitch(dut):
    """Jittered recovered edges: tags exactly as the model, no glitch flag,
    and the mean phase stays within one LSB of the true delay."""
    rng = random.Random(7)
    bench = Bench(dut, thr=24)
    delay = 5_431_000
    await bench.start([None, 9_000_000])
    await bench.beats(1)
    start = bench.ref_start + delay + ((now_fs() - bench.ref_start) // REF_PERIOD_FS + 2) * REF_PERIOD_FS
    cycles = 40 * (N + 1)
    edges = jittered_edges(start, cycles, 45_000, rng)
    t_from = now_fs()
    await bench.drive_edges(0, edges)
    t_to = now_fs()
    bench.check_segment(t_from, t_to, 24, skip_fs=2 * BEAT_FS)
    phases = [ph for t, ph in bench.phases[0] if t_from + 2 * BEAT_FS < t < t_to]
    assert len(phases) >= 30
    errors = [wrap_phase_error_fs(ph, delay, LOG2N) for ph in phases]
    mean = sum(errors) / len(errors)
    assert abs(mean) < LSB_FS, f"mean phase error {mean} fs"
    assert not any(bench.glitch_events), f"glitch events {bench.glitch_events}"
    dut._log.info("jitter: %d beats, mean error %.0f fs", len(phases), mean)


@cocotb.test()
async def clean_jitter(dut):
    """100 ps and 130 ps RMS on the two recovered clocks with the reset
    threshold of the test build: no glitch, tags model exact, mean phase
    within one LSB."""
    rng = random.Random(29)
    bench = Bench(dut)
    delays = [7_777_000, 13_210_000]
    sigmas = [100_000, 130_000]
    await bench.start([None, None])
    await bench.beats(1)
    grid = bench.ref_start + ((now_fs() - bench.ref_start) // REF_PERIOD_FS + 2) * REF_PERIOD_FS
    cycles = 60 * (N + 1)
    t_from = now_fs()
    drives = [cocotb.start_soon(bench.drive_edges(p, jittered_edges(grid + delays[p], cycles,
                                                                       sigmas[p], rng)))
              for p in range(2)]
    for drive in drives:
        await drive
    t_to = now_fs()
    bench.check_segment(t_from, t_to, THR_DEFAULT, skip_fs=2 * BEAT_FS)
    for p in range(2):
        tags = [o for o in bench.tags[p + 1] if t_from + 2 * BEAT_FS < o[0] < t_to]
        assert len(tags) >= 55, f"port {p}: {len(tags)} tags"
        assert not any(g for _, _, g in tags), f"port {p}: glitch flag on a clean clock"
        phases = [ph for t, ph in bench.phases[p] if t_from + 2 * BEAT_FS < t < t_to]
        errors = [wrap_phase_error_fs(ph, delays[p], LOG2N) for ph in phases]
        mean = sum(errors) / len(errors)
        assert abs(mean) < LSB_FS, f"port {p}: mean phase error {mean} fs"
        dut._log.info("port %d, %d fs RMS: %d beats, mean error %.0f fs",
                      p, sigmas[p], len(phases), mean)
    assert not any(bench.glitch_events), f"glitch events {bench.glitch_events}"
    assert not any(bench.lost_events)


def pulse(t_fs, level):
    """A 350 ps pulse to level around a helper sample at t_fs, and back."""
    return [(t_fs - 200_137, level), (t_fs + 150_137, 1 - level)]


def beat_edges(bench, clock, t_from, t_to):
    """Helper indices of the first high sample of each beat of a clean clock."""
    k = (t_from - bench.helper_start) // HELPER_FS + 1
    previous = 1
    found = []
    while bench.helper_start + k * HELPER_FS < t_to:
        v = clock.value(bench.helper_start + k * HELPER_FS)
        if v and not previous:
            found.append(k)
        previous = v
        k += 1
    return found


def burst_edges(start_fs, cycles, sigma_fs, burst_from, burst_cycles, burst_sigma_fs, rng):
    """Jittered edges whose jitter rises to burst_sigma_fs for a run of cycles."""
    out = []
    for k in range(cycles):
        sigma = burst_sigma_fs if burst_from <= k < burst_from + burst_cycles else sigma_fs
        rise = start_fs + k * REF_PERIOD_FS + int(rng.gauss(0, sigma))
        rise = rise - rise % 500 + 137
        out += [(rise, 1), (rise + REF_PERIOD_FS // 2, 0)]
    return out


@cocotb.test()
async def glitch_flag(dut):
    """Faults on a jittery clock are flagged with the next tag, edge bounce is not.

    Beat by beat we inject, with clean beats between them: a runt five samples
    ahead of the beat edge (bounce, not flagged), a runt 20 samples ahead
    (flagged), a runt in the middle of the low half, a dip in the middle of
    the high half and a 400-cycle burst of 1.5 ns RMS jitter."""
    rng = random.Random(3)
    bench = Bench(dut)
    delay = 2_500_000
    await bench.start([None, 6_000_000])
    await bench.beats(1)
    start = bench.ref_start + delay + ((now_fs() - bench.ref_start) // REF_PERIOD_FS + 2) * REF_PERIOD_FS
    cycles = 16 * (N + 1)
    edges_k = beat_edges(bench, IdealClock(start), start + 2 * BEAT_FS, start + cycles * REF_PERIOD_FS)

    def at(k):
        return bench.helper_start + k * HELPER_FS

    # (extra transitions, flagged)
    plan = [
        (pulse(at(edges_k[2] - 5), 1), False),
        (pulse(at(edges_k[4] - 20), 1), True),
        (pulse(at(edges_k[6] - N // 4), 1), True),
        (pulse(at(edges_k[8] + N // 4), 0), True),
    ]
    burst_from = (at(edges_k[10]) - start) // REF_PERIOD_FS - 100
    edges = burst_edges(start, cycles, 45_000, burst_from, 400, 1_500_000, rng)
    extra = [e for pulses, _ in plan for e in pulses]
    edges = sorted(edges + extra)
    # (fault time, window in which its flag must come, flagged)
    runt_window = BEAT_FS + LATENCY_MAX_FS
    faults = [(min(t for t, _ in pulses), runt_window, flagged) for pulses, flagged in plan]
    burst_start = start + burst_from * REF_PERIOD_FS
    burst_fs = 400 * REF_PERIOD_FS
    faults.append((burst_start, burst_fs + BEAT_FS + LATENCY_MAX_FS, True))

    t_from = now_fs()
    await bench.drive_edges(0, edges)
    t_to = now_fs()
    bench.check_segment(t_from, t_to, THR_DEFAULT, skip_fs=BEAT_FS)

    flagged = [t for t, _, g in bench.tags[1] if g and t_from < t < t_to]
    for t_fault, window, expect in faults:
        hits = [t for t in flagged if 0 < t - t_fault < window]
        if not expect:
            assert not hits, f"bounce at {t_fault} flagged at {hits}"
        elif t_fault == burst_start:
            assert hits and hits[0] - t_fault < burst_fs + LATENCY_MAX_FS, \
                f"burst at {t_fault} flagged at {hits}"
        else:
            assert len(hits) == 1, f"fault at {t_fault} flagged at {hits}"
        if hits:
            dut._log.info("fault flagged after %.2f beats", (hits[0] - t_fault) / BEAT_FS)
    for t in flagged:
        assert any(expect and 0 < t - t_fault < window for t_fault, window, expect in faults), \
            f"flag at {t} has no fault"
    assert bench.glitch_events[1] == flagged
    assert not bench.glitch_events[0] and not bench.glitch_events[2]


@cocotb.test()
async def phase_step(dut):
    """A 2 ns phase step in the middle of a half is measured and not flagged.
    The same step landing in a rising transition is flagged."""
    bench = Bench(dut)
    delay = 3_300_000
    step = 2_000_000
    await bench.start([None, 10_000_000])
    await bench.beats(1)
    base = bench.ref_start + ((now_fs() - bench.ref_start) // REF_PERIOD_FS + 2) * REF_PERIOD_FS
    cycles = 16 * (N + 1)
    t_end = base + cycles * REF_PERIOD_FS
    before = beat_edges(bench, IdealClock(base + delay), base + 2 * BEAT_FS, t_end)
    after = beat_edges(bench, IdealClock(base + delay + step), base + 2 * BEAT_FS, t_end)

    def cycle_after(k, offset):
        return (bench.helper_start + k * HELPER_FS - base - offset) // REF_PERIOD_FS + 1

    # first step in the middle of the high half, second just after a beat edge
    quiet_step = cycle_after(before[3] + N // 4, delay)
    edge_step = cycle_after(after[9] + 3, delay + step)
    edges = []
    for k in range(cycles):
        offset = delay + (step if k >= quiet_step else 0) + (step if k >= edge_step else 0)
        rise = base + offset + k * REF_PERIOD_FS + 137
        edges += [(rise, 1), (rise + REF_PERIOD_FS // 2, 0)]

    t_from = now_fs()
    await bench.drive_edges(0, edges)
    t_to = now_fs()
    bench.check_segment(t_from, t_to, THR_DEFAULT, skip_fs=BEAT_FS)

    t_quiet = base + quiet_step * REF_PERIOD_FS
    t_edge = base + edge_step * REF_PERIOD_FS
    flagged = [t for t, _, g in bench.tags[1] if g and t_from < t < t_to]
    assert len(flagged) == 1, f"flagged tags at {flagged}"
    assert 0 < flagged[0] - t_edge < BEAT_FS + LATENCY_MAX_FS
    for t_lo, t_hi, d in [(t_from + 2 * BEAT_FS, t_quiet, delay),
                          (t_quiet + BEAT_FS + LATENCY_MAX_FS, t_edge, delay + step),
                          (t_edge + BEAT_FS + LATENCY_MAX_FS, t_to, delay + 2 * step)]:
        bench.check_phases(t_lo, t_hi, [d + 137, None])
        measured = [t for t, _ in bench.phases[0] if t_lo < t < t_hi]
        assert len(measured) >= 2, f"only {len(measured)} phases for delay {d} fs"


@cocotb.test()
async def lost_channel(dut):
    """A stopped recovered clock shows as lost after two beat periods, once."""
    bench = Bench(dut)
    delays = [7_000_000, 1_000_000]
    await bench.start(delays)
    await bench.beats(3)
    assert int(dut.lost.value) == 0
    bench.stop_rx(1)
    await bench.beats(3)
    last_tag = bench.tags[2][-1][0]
    assert len(bench.lost_events[2]) == 1, bench.lost_events
    lost_at = bench.lost_events[2][0]
    silence = (lost_at - last_tag) // REF_PERIOD_FS
    assert 2 * (N + 1) - 2 <= silence <= 2 * (N + 1) + 2, f"lost after {silence} cycles"
    assert int(dut.lost.value) == 0b100
    assert int(dut.phase_ok.value) == 0b01
    assert not bench.lost_events[0] and not bench.lost_events[1]
    t_restart = now_fs()
    await bench.restart_rx(1, delays[1])
    await bench.beats(3)
    assert int(dut.lost.value) == 0 and int(dut.phase_ok.value) == 3
    assert len(bench.lost_events[2]) == 1
    assert bench.check_phases(t_restart + BEAT_FS, now_fs(), delays) >= 4


@cocotb.test()
async def dmtd_reset_alone(dut):
    """A reset of the dmtd domain alone shows as lost at once on every channel,
    and the phases come back unchanged afterwards."""
    bench = Bench(dut)
    delays = [4_444_000, 13_000_000]
    await bench.start(delays)
    await bench.beats(3)
    before = [bench.phases[p][-1][1] for p in range(2)]
    await RisingEdge(dut.clk_dmtd)
    dut.rst_dmtd.value = 1
    t_rst = now_fs()
    await ClockCycles(dut.clk_dmtd, 40)
    dut.rst_dmtd.value = 0
    t_rel = now_fs()
    for ch in range(3):
        assert len(bench.lost_events[ch]) == 1, f"ch {ch}: {bench.lost_events[ch]}"
        assert bench.lost_events[ch][0] - t_rst <= 5 * REF_PERIOD_FS
    assert not [o for ch in range(3) for o in bench.tags[ch] if t_rst + 8 * REF_PERIOD_FS < o[0] < t_rel]
    await bench.beats(3)
    assert int(dut.lost.value) == 0 and int(dut.phase_ok.value) == 3
    after = [[ph for t, ph in bench.phases[p] if t > t_rel] for p in range(2)]
    for p in range(2):
        assert after[p] and all(ph == before[p] for ph in after[p]), (p, before[p], after[p])
    bench.check_segment(t_rel, now_fs(), THR_DEFAULT, skip_fs=0)


@cocotb.test()
async def ref_reset_alone(dut):
    """A reset of the ref domain alone, with a new threshold written in the
    first cycle after it, gives model-exact tags with that threshold."""
    bench = Bench(dut)
    delays = [9_876_000, 321_000]
    await bench.start(delays)
    await bench.beats(3)
    await RisingEdge(dut.clk_ref)
    dut.rst_ref.value = 1
    await ClockCycles(dut.clk_ref, 10)
    assert int(dut.lost.value) == 0b111 and int(dut.tag_valid.value) == 0
    dut.rst_ref.value = 0
    await RisingEdge(dut.clk_ref)
    bench.set_thr(60)
    t_rel = now_fs()
    await bench.beats(4)
    assert int(dut.lost.value) == 0 and int(dut.phase_ok.value) == 3
    assert not any(bench.lost_events)
    bench.check_segment(t_rel, now_fs(), 60, skip_fs=BEAT_FS)
    assert bench.check_phases(t_rel + BEAT_FS, now_fs(), delays) >= 4


async def first_capture_low(dut, flop, cycles, forced):
    """Metastability model of a synchronizer's first flop.

    Simulation has none, so at the first clk_ref edge that samples a bit high
    we put that bit back to 0, as a flop resolving to its old value would.
    Later edges capture the level normally. Each forced bit is recorded with
    the time of its edge."""
    width = len(flop)
    caught = 0
    for _ in range(cycles):
        old = int(flop.value)
        await RisingEdge(dut.clk_ref)
        t_edge = now_fs()
        await Timer(1, "ns")
        new = int(flop.value)
        rose = new & ~old & ~caught & ((1 << width) - 1)
        if rose:
            flop.value = new & ~rose
            caught |= rose
            forced.append((t_edge, rose))


@cocotb.test()
async def dmtd_reset_one_cycle(dut):
    """A dmtd reset of one helper cycle is seen by the ref side even when the
    first synchronizer flop resolves to 0 at the one clk_ref edge inside it."""
    bench = Bench(dut)
    delays = [4_444_000, 13_000_000]
    await bench.start(delays)
    await bench.beats(3)
    before = [bench.phases[p][-1][1] for p in range(2)]
    assert not any(bench.lost_events)

    # a helper edge with the next clk_ref edge well inside the pulse
    while True:
        await RisingEdge(dut.clk_dmtd)
        to_ref_edge = (bench.ref_start - now_fs()) % REF_PERIOD_FS
        if 2_000_000 < to_ref_edge < REF_PERIOD_FS - 2_000_000:
            break

    forced = []
    cocotb.start_soon(first_capture_low(dut, dut.dut.dmtd_rst_sync.meta_reg, 40, forced))
    dut.rst_dmtd.value = 1
    t_rst = now_fs()
    await RisingEdge(dut.clk_dmtd)
    dut.rst_dmtd.value = 0
    t_rel = now_fs()
    edges_in_pulse = [t for t in range(t_rst + to_ref_edge, t_rel, REF_PERIOD_FS)]
    assert len(edges_in_pulse) == 1, edges_in_pulse

    await bench.beats(3)

    # the raw reset bit must have been forced at the edge inside the pulse
    assert any(t == edges_in_pulse[0] and rose & 1 for t, rose in forced), forced
    for ch in range(3):
        assert len(bench.lost_events[ch]) == 1, f"ch {ch}: lost events {bench.lost_events[ch]}"
        latency_fs = bench.lost_events[ch][0] - t_rst
        dut._log.info("ch %d lost %.2f cycles after the reset", ch, latency_fs / REF_PERIOD_FS)
        # five cycles from the first sampling edge, which is within a cycle of the reset
        assert latency_fs <= 6 * REF_PERIOD_FS, f"ch {ch}: lost {latency_fs} fs after the reset"
    assert int(dut.lost.value) == 0 and int(dut.phase_ok.value) == 3
    for p in range(2):
        after = [ph for t, ph in bench.phases[p] if t > t_rst]
        assert after and all(ph == before[p] for ph in after), (p, before[p], after)
    bench.check_segment(t_rel, now_fs(), THR_DEFAULT, skip_fs=0)

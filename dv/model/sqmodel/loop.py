#!/usr/bin/env python3
"""Closed-loop simulation of the servo on the oscillator plant, for the gain reset values."""

import argparse
import heapq
import math
import random
import statistics
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sqmodel.dmtd import Deglitcher  # noqa: E402
from sqmodel.servo import DAC_CENTRE, STAGE_LOCKED, ServoModel, signed  # noqa: E402

REF_PERIOD = 16e-9
UNIT = 1e-9 / 65536
PPM_PER_CODE = 20.0 / 65536
NOISE_CLIP = 4e-9

# ref cycles from an input of the servo to the code at the DAC: hand-over, the
# ramp divider on the main loop, 21 in the PI engine and the 98-cycle frame
HELPER_LATENCY = 128
MAIN_LATENCY = 162
# ref cycles from the last sample of a beat edge to its tag on clk_ref
TAG_LATENCY = 12
# ref cycles from the Sync arrival to its offset at the servo
OFFSET_LATENCY = 600

STAGE_FREE_RUN, STAGE_HELPER, STAGE_MAIN, STAGE_TIME, STAGE_HOLDOVER = 0, 1, 2, 3, 5
STAGE_NAMES = {0: "FREE_RUN", 1: "HELPER_ACQUIRE", 2: "MAIN_ACQUIRE", 3: "TIME_ACQUIRE",
               4: "LOCKED", 5: "HOLDOVER"}

# register reset values of the fault manager and the test bench's DAC range
HELPER_LOCK = (0x40000, 16)
MAIN_LOCK = (0x4000, 16)
TIME_LOCK = (0x10000, 4)
PHASE_JUMP_THR = 0x40000
DAC_RANGE = (0x2000, 0xE000)
STEP_THRESHOLD_NS = 64

BUILDS = {
    "test": dict(log2n=8, sync_cycles=4096, freq_mem_log2=6, deglitch=16, sampled=True,
                 gains=dict(main_kp=0x00A00000, main_ki=0x00020000,
                            helper_kp=0x00A00000, helper_ki=0x00020000,
                            time_kp=0x004CCCCD, time_ki=0),
                 slew_limit=13_107),
    "product": dict(log2n=14, sync_cycles=62_500_000, freq_mem_log2=12, deglitch=512,
                    sampled=False,
                    gains=dict(main_kp=0x00100000, main_ki=0x00010625,
                               helper_kp=0x00100000, helper_ki=0x00010625,
                               time_kp=0x004CCCCD, time_ki=0),
                    slew_limit=524_287),
}


class Oscillator:
    """Clock whose cycle count is piecewise linear in time, rising edges at
    whole counts. A DAC code changes the slope from the moment it lands."""

    def __init__(self, period, offset_ppm, start_cycles=0.0):
        self.period = period
        self.offset_ppm = offset_ppm
        self.t0 = 0.0
        self.n0 = start_cycles
        self.code = DAC_CENTRE
        self.rate = self._rate()

    def _rate(self):
        ppm = self.offset_ppm + (self.code - DAC_CENTRE) * PPM_PER_CODE
        return (1.0 + ppm * 1e-6) / self.period

    def cycles(self, t):
        return self.n0 + (t - self.t0) * self.rate

    def time_of(self, n):
        return self.t0 + (n - self.n0) / self.rate

    def set_code(self, t, code):
        self.n0 = self.cycles(t)
        self.t0 = t
        self.code = code
        self.rate = self._rate()


class Channel:
    """One DDMTD channel: helper samples of a clock near its beat edge, fed to
    the deglitcher's tag rule. The recovered clock gets one noise sample per
    edge, as in the testbench plant."""

    def __init__(self, plant, clock_cycles, noisy):
        self.plant = plant
        self.clock_cycles = clock_cycles
        self.noisy = noisy
        self.next_k = 1

    def _u(self, k):
        return self.clock_cycles(self.plant.helper.time_of(k)) - k

    def crossing(self):
        """First helper sample at or after next_k past the beat edge."""
        k = self.next_k
        u0 = self._u(k)
        target = math.floor(u0) + 1
        for _ in range(3):
            slope = self._u(k + 1) - self._u(k)
            k = k + (target - self._u(k)) / slope
        return max(math.ceil(k), self.next_k)

    def sample(self, k):
        u = self._u(k)
        distance = (u - round(u)) * REF_PERIOD
        if self.noisy and self.plant.sigma > 0:
            noise = min(NOISE_CLIP, max(-NOISE_CLIP, self.plant.rng.gauss(0, self.plant.sigma)))
            return distance >= noise
        return distance >= 0

    def tag(self):
        """Returns (tag, helper sample at which it is emitted)."""
        limit = self.plant.limit
        k_star = self.crossing()
        if not self.plant.sampled:
            # product size: the deglitcher window is far too long to sample,
            # so the tag is the crossing with Gaussian edge noise
            noise = self.plant.rng.gauss(0, self.plant.sigma / self.plant.lsb) if self.noisy else 0
            self.next_k = k_star + self.plant.n // 2
            return (k_star + math.floor(noise + 0.5)), k_star + limit
        k = k_star - 12
        while self.sample(k):
            k -= 4

        # the detector's tag rule from a low sample on
        deglitcher = Deglitcher(limit, state="low")
        while True:
            tag = deglitcher.push(k, self.sample(k))
            if tag is not None:
                break
            k += 1
        self.next_k = k + self.plant.n // 2
        return tag[0], k


class Plant:
    def __init__(self, build, vcxo_ppm, helper_ppm, sigma_ps, seed):
        self.rng = random.Random(seed)
        self.log2n = build["log2n"]
        self.n = 1 << self.log2n
        self.lsb = REF_PERIOD / self.n
        self.sigma = sigma_ps * 1e-12
        self.limit = build["deglitch"]
        self.sampled = build["sampled"]
        self.main = Oscillator(REF_PERIOD, vcxo_ppm, self.rng.random())
        self.helper = Oscillator(REF_PERIOD * (self.n + 1) / self.n, helper_ppm)
        # recovered clock: the master grid shifted by the link phase
        self.rx_delay = self.rng.uniform(0, REF_PERIOD)
        self.channels = [Channel(self, self.main.cycles, False),
                         Channel(self, lambda t: (t - self.rx_delay) / REF_PERIOD, True)]


class Sequencer:
    def __init__(self):
        self.stage = STAGE_FREE_RUN
        self.since = 0.0
        self.holdover = False
        self.main_engaged = False
        self.count = 0

    def detector(self, value, lock):
        self.count = self.count + 1 if abs(value) < lock[0] else 0
        return self.count >= lock[1]


def simulate(build_name, vcxo_ppm, helper_ppm, sigma_ps, seed, initial_offset_ns,
             gains=None, slew_limit=None, holdover_syncs=8, slide_bits=5, total_syncs=400,
             log=False):
    build = BUILDS[build_name]
    plant = Plant(build, vcxo_ppm, helper_ppm, sigma_ps, seed)
    rng = plant.rng
    cfg = dict(build["gains"])
    cfg.update(gains or {})
    cfg = {key: signed(value, 32) for key, value in cfg.items()}
    cfg.update(helper_dac_min=DAC_RANGE[0], helper_dac_max=DAC_RANGE[1],
               main_dac_min=DAC_RANGE[0], main_dac_max=DAC_RANGE[1],
               slew_limit=slew_limit or build["slew_limit"], step_threshold=STEP_THRESHOLD_NS)
    model = ServoModel(plant.log2n, cfg, freq_mem_log2=build["freq_mem_log2"])
    beat = (plant.n + 1) * REF_PERIOD
    sync = build["sync_cycles"] * REF_PERIOD
    # the time timeout resets to 16 intervals plus a 9 ns slew at the reset slew limit
    slew_reset = min(max(build["slew_limit"], 1), (1 << 19) - 1)
    time_syncs = 16 - (-(9 << 16) // slew_reset)
    timeouts = {STAGE_HELPER: 64 * beat, STAGE_MAIN: 128 * beat, STAGE_TIME: time_syncs * sync}
    offset_sigma = math.sqrt(2.0) * math.hypot(plant.sigma, plant.lsb / math.sqrt(12))
    # the time of day starts this far from the master, as after a coarse set
    tod_base = initial_offset_ns * 1e-9 - plant.main.cycles(0.0) * REF_PERIOD

    def time_error(t):
        return plant.main.cycles(t) * REF_PERIOD + tod_base - t

    seq = Sequencer()
    events = []
    order = 0

    def push(t, kind, *data):
        nonlocal order
        order += 1
        heapq.heappush(events, (t, order, kind, data))

    for index, channel in enumerate(plant.channels):
        push(plant.helper.time_of(channel.crossing() - 16), "tag", index)
    push(sync, "sync")
    link_up_at = 64 * beat
    push(link_up_at, "link")

    link_up = False
    offsets_from = None
    ref_tag = 0
    stats = dict(lock=None, relink=None, relock=None, losses=[], timeouts=[], steps=0,
                 progress=0)
    window = dict(errors=[], main=[], helper=[], clamped=0)
    relock_errors = []
    sync_index = 0
    t = 0.0

    def enter(stage, when):
        seq.stage = stage
        seq.since = when
        seq.count = 0
        if log:
            print(f"{when / sync:8.2f} stage {STAGE_NAMES[stage]}")

    def fall_back(when, cause):
        if seq.stage == STAGE_LOCKED:
            stats["losses"].append((round(when / sync, 2), cause))
        if cause == "timeout":
            stats["timeouts"].append(STAGE_NAMES[seq.stage])
        seq.main_engaged = False
        if model.fm_valid:
            seq.holdover = True
            enter(STAGE_HOLDOVER, when)
            code = model.holdover_entry()
            if code is not None:
                push(when + 2 * REF_PERIOD, "dac", "main", code)
        else:
            seq.holdover = False
            enter(STAGE_FREE_RUN, when)
        if link_up:
            start_acquire(when)

    def start_acquire(when):
        enter(STAGE_HELPER, when)

    def helper_channel():
        tracking = seq.stage in (STAGE_HELPER, STAGE_MAIN, STAGE_TIME, STAGE_LOCKED)
        return 0 if (seq.holdover or not tracking) else 1

    current_helper_channel = helper_channel()

    while events and sync_index < total_syncs:
        t, _, kind, data = heapq.heappop(events)

        # timeouts of the acquiring stages
        if seq.stage in timeouts and t - seq.since > timeouts[seq.stage]:
            fall_back(seq.since + timeouts[seq.stage], "timeout")

        channel_now = helper_channel()
        if channel_now != current_helper_channel:
            model.helper_reference_changed()
            current_helper_channel = channel_now

        if kind == "dac":
            which, code = data
            (plant.main if which == "main" else plant.helper).set_code(t, code)

        elif kind == "tag":
            index = data[0]
            value, k_emit = plant.channels[index].tag()
            ready = plant.helper.time_of(k_emit) + TAG_LATENCY * REF_PERIOD
            push(ready, "tag_ready", index, value % plant.n)
            push(plant.helper.time_of(plant.channels[index].crossing() - 16), "tag", index)

        elif kind == "tag_ready":
            index, value = data
            if index == 0:
                ref_tag = value
            if index == current_helper_channel:
                err, code, _, _ = model.helper_update(value)
                push(t + HELPER_LATENCY * REF_PERIOD, "dac", "helper", code)
                if seq.stage == STAGE_HELPER and seq.detector(err, HELPER_LOCK):
                    enter(STAGE_MAIN, t)
                    seq.main_engaged = True
                    seq.holdover = False
                    model.engage(True)
                if seq.stage == STAGE_LOCKED:
                    window["helper"].append((sync_index, code))
                    if model.helper_sat:
                        fall_back(t, "helper saturation")
            if index == 1 and seq.main_engaged:
                phase = (value - ref_tag) % plant.n
                stage = seq.stage
                err, code, clamped, _ = model.main_update(phase, stage)
                push(t + MAIN_LATENCY * REF_PERIOD, "dac", "main", code)
                if seq.stage == STAGE_MAIN and seq.detector(err, MAIN_LOCK):
                    enter(STAGE_TIME, t)
                    model.engage(False)
                    seq.count = 0
                elif seq.stage == STAGE_LOCKED:
                    window["main"].append((sync_index, code))
                    window["clamped"] += clamped
                    if model.main_sat:
                        fall_back(t, "main saturation")
                    elif abs(err) > PHASE_JUMP_THR:
                        fall_back(t, "phase jump")

        elif kind == "sync":
            sync_index += 1
            push(t + sync, "sync")
            error = time_error(t)
            if seq.stage == STAGE_LOCKED or stats["lock"] is not None:
                window["errors"].append((sync_index, error, seq.stage))
            if stats["relink"] is not None:
                relock_errors.append((sync_index, error))
            if log:
                print(f"{sync_index:4d} {STAGE_NAMES[seq.stage]:15s} error {error * 1e12:9.1f} ps "
                      f"main {plant.main.code:5d} helper {plant.helper.code:5d}")
            if link_up and offsets_from is not None and sync_index >= offsets_from:
                measured = int(round((error + rng.gauss(0, offset_sigma)) / UNIT))
                push(t + OFFSET_LATENCY * REF_PERIOD, "offset", measured)
            # link drop 64 intervals after the first lock, re-link with a new bit-slide
            if stats["lock"] is not None and stats["relink"] is None and \
                    sync_index == stats["lock"] + 64:
                link_up = False
                stats["drop"] = sync_index
                fall_back(t, "link down")
            if stats.get("drop") and stats["relink"] is None and \
                    sync_index == stats["drop"] + holdover_syncs:
                plant.rx_delay = (plant.rx_delay + slide_bits * 800e-12) % REF_PERIOD
                link_up = True
                stats["relink"] = sync_index
                offsets_from = sync_index + 2
                start_acquire(t)
                if log:
                    print(f"{sync_index:4d} re-link, recovered clock moved "
                          f"{slide_bits * 0.8:.1f} ns")

        elif kind == "link":
            link_up = True
            offsets_from = sync_index + 2
            start_acquire(t)

        elif kind == "offset":
            measured = data[0]
            if seq.stage in (STAGE_TIME, STAGE_LOCKED) and not seq.holdover:
                if seq.stage == STAGE_TIME and seq.detector(measured, TIME_LOCK):
                    enter(STAGE_LOCKED, t)
                    if stats["lock"] is None:
                        stats["lock"] = sync_index
                    elif stats["relink"] is not None and stats["relock"] is None:
                        stats["relock"] = sync_index - stats["relink"]
                step, _ = model.offset_update(measured, step_allow=True, time_valid=True,
                                              acquiring=seq.stage == STAGE_TIME)
                # slew progress restarts the time acquisition timeout
                if model.progress and seq.stage == STAGE_TIME:
                    seq.since = t
                    stats["progress"] += 1
                if step is not None:
                    tod_base += step * 1e-9
                    stats["steps"] += 1
                    # the offset window clears on the step and refills from the next Sync
                    offsets_from = sync_index + 2

    result = dict(build=build_name, vcxo_ppm=vcxo_ppm, helper_ppm=helper_ppm, sigma_ps=sigma_ps,
                  seed=seed, initial_ns=initial_offset_ns, **stats)
    lock = stats["lock"]
    if lock is None:
        return result
    measured = [e for i, e, _ in window["errors"] if lock < i <= lock + 64]
    result["mean_ps"] = statistics.fmean(measured) * 1e12
    result["rms_ps"] = math.sqrt(statistics.fmean(e * e for e in measured)) * 1e12
    drop = stats.get("drop", 1 << 30)
    result["locked_polls"] = sum(1 for i, _, s in window["errors"]
                                 if lock < i <= min(lock + 64, drop) and s == STAGE_LOCKED)
    for key in ("main", "helper"):
        codes = [c for i, c in window[key] if lock < i <= lock + 64]
        result[f"{key}_codes"] = (min(codes), max(codes)) if codes else None
        settled = [c for i, c in window[key] if lock + 16 < i <= lock + 64]
        result[f"{key}_settled"] = (min(settled), max(settled)) if settled else None
    result["clamped"] = window["clamped"]
    if stats["relink"] is not None:
        back = None
        for k, (i, _) in enumerate(relock_errors):
            if all(abs(e) < 150e-12 for _, e in relock_errors[k:k + 8]) and \
                    len(relock_errors[k:k + 8]) == 8:
                back = i - stats["relink"]
                break
        result["relock_bound"] = back
    return result


def passed(r):
    if r["lock"] is None:
        return False
    margin = 0x1000
    inside = all(r[key] is not None and r[key][0] >= DAC_RANGE[0] + margin and
                 r[key][1] <= DAC_RANGE[1] - margin for key in ("main_codes", "helper_codes"))
    relock = r.get("relock_bound")
    losses = [cause for _, cause in r["losses"] if cause != "link down"]
    return (abs(r["mean_ps"]) < 150 and r["rms_ps"] < 100 and not losses and
            not r["timeouts"] and r["clamped"] == 0 and inside and relock is not None and
            relock <= 32)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--product", action="store_true", help="product build (slow)")
    parser.add_argument("--sigma", type=float, nargs="*", default=[20.0, 35.0, 50.0],
                        help="white phase noise of the recovered clock, ps RMS")
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--syncs", type=int, help="Sync intervals per run")
    parser.add_argument("--log", action="store_true")
    args = parser.parse_args()
    build = "product" if args.product else "test"
    gains = {k: hex(v) for k, v in BUILDS[build]["gains"].items()}
    print(f"build {build}, gains {gains}, slew {BUILDS[build]['slew_limit']}")
    print("vcxo helper sigma seed start_ns | lock mean_ps rms_ps locked main_codes helper_codes "
          "clamped losses timeouts | relock relock_bound")
    ok = True
    for vcxo, helper in ((2.0, -1.5), (-2.0, 1.5)):
        for sigma in args.sigma:
            for seed in range(args.seeds):
                start = (-545.7, 6.3, -7.1)[seed % 3]
                r = simulate(build, vcxo, helper, sigma, seed, start, log=args.log,
                             total_syncs=args.syncs or (130 if args.product else 400))
                good = passed(r)
                ok &= good
                if r["lock"] is None:
                    print(f"{vcxo:+.1f} {helper:+.1f} {sigma:4.0f} {seed} {start:7.1f} | no lock, "
                          f"timeouts {r['timeouts']}")
                    continue
                print(f"{vcxo:+.1f} {helper:+.1f} {sigma:4.0f} {seed} {start:7.1f} | "
                      f"{r['lock']:3d} {r['mean_ps']:6.1f} {r['rms_ps']:5.1f} "
                      f"{r['locked_polls']:2d} "
                      f"{r['main_codes']} {r['helper_codes']} {r['clamped']} {len(r['losses'])} "
                      f"{len(r['timeouts'])} | {r['relock']} {r.get('relock_bound')}"
                      f"{'' if good else '  FAIL'}")
    print(f"targets {'met' if ok else 'NOT met'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

"""Servo tests against the loop model of sqmodel and an SPI DAC model."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.servo import CYCLE, DAC_CENTRE, MAIN, STAGE_LOCKED, ServoModel, signed  # noqa: E402

LOG2N = 8
N = 1 << LOG2N
SCALE = 20 - LOG2N
BEAT = N + 1
FREQ_MEM_LOG2 = 6
SAT_COUNT = int(os.environ.get("SQ_SAT_COUNT", "16"))
SAT_HELPER, SAT_MAIN = 1, 2
STAGE_FREE_RUN, STAGE_MAIN_ACQUIRE, STAGE_TIME_ACQUIRE, STAGE_HOLDOVER = 0, 2, 3, 5
# one loop update is 21 cycles in the PI engine and a frame about 100, so
# updates this far apart never meet
GAP = 130


def q824(value):
    """Gain in Q8.24 as the register holds it."""
    return int(round(value * (1 << 24))) & 0xFFFFFFFF


def gain_value(reg):
    return signed(reg, 32)


BASE_CFG = dict(
    helper_kp=q824(0.02), helper_ki=q824(0.0005),
    main_kp=q824(0.5), main_ki=q824(0.01),
    time_kp=q824(0.25), time_ki=q824(0.0),
    helper_dac_min=0, helper_dac_max=65535,
    main_dac_min=0, main_dac_max=65535,
    slew_limit=8192, step_threshold=100,
)


class DacMonitor:
    """Decodes SPI frames cycle by cycle and checks the frame timing."""

    def __init__(self, dut, prefix, bench):
        self.sclk = getattr(dut, f"{prefix}_dac_sclk")
        self.mosi = getattr(dut, f"{prefix}_dac_mosi")
        self.cs_n = getattr(dut, f"{prefix}_dac_cs_n")
        self.bench = bench
        self.prefix = prefix
        self.frames = []
        self.aborted = []
        self.errors = []

    async def run(self):
        prev = (0, 0, 1)
        frame = None
        while True:
            await RisingEdge(self.bench.dut.clk)
            await ReadOnly()
            cyc = self.bench.cycle
            sclk, mosi, cs_n = int(self.sclk.value), int(self.mosi.value), int(self.cs_n.value)
            p_sclk, p_mosi, p_cs = prev
            if cs_n and sclk:
                self.errors.append(f"{cyc}: sclk high while cs_n high")
            if not cs_n and p_cs:
                cfg = self.bench.cfg
                frame = dict(start=cyc, bits=[], rises=[], falls=[],
                             low=cfg[f"{self.prefix}_dac_min"], high=cfg[f"{self.prefix}_dac_max"])
            if frame is not None and not cs_n:
                if sclk and not p_sclk:
                    if mosi != p_mosi:
                        self.errors.append(f"{cyc}: mosi changes with the rising sclk edge")
                    frame["bits"].append(mosi)
                    frame["rises"].append(cyc)
                if p_sclk and not sclk:
                    frame["falls"].append(cyc)
                if mosi != p_mosi and (sclk or p_sclk or (frame["falls"] and frame["falls"][-1] == cyc)):
                    self.errors.append(f"{cyc}: mosi changes while sclk high or at its falling edge")
            if cs_n and not p_cs and frame is not None:
                self._close(frame, cyc)
                frame = None
            prev = (sclk, mosi, cs_n)

    def _close(self, frame, end):
        bits, rises = frame["bits"], frame["rises"]
        if len(bits) != 24:
            self.aborted.append((frame["start"], end, len(bits)))
            return
        if any(bits[:8]):
            self.errors.append(f"frame at {frame['start']}: leading bits {bits[:8]}")
        if rises[0] - frame["start"] < 1:
            self.errors.append(f"frame at {frame['start']}: no setup before the first sclk")
        if end - frame["falls"][-1] < 1:
            self.errors.append(f"frame at {frame['start']}: cs_n rises with the last falling edge")
        if end - frame["start"] > 104:
            self.errors.append(f"frame at {frame['start']}: {end - frame['start']} cycles")
        if any(b - a != 4 for a, b in zip(rises, rises[1:])):
            self.errors.append(f"frame at {frame['start']}: sclk is not clk/4")
        code = int("".join(map(str, bits[8:])), 2)
        if not frame["low"] <= code <= frame["high"]:
            self.errors.append(f"frame at {frame['start']}: code {code} out of range")
        self.frames.append((frame["start"], end, code))


class Bench:
    def __init__(self, dut, cfg=None, seed=1):
        self.dut = dut
        self.cfg = dict(BASE_CFG if cfg is None else cfg)
        self.model = ServoModel(LOG2N, {k: (gain_value(v) if k.endswith(("_kp", "_ki")) else v)
                                        for k, v in self.cfg.items()}, FREQ_MEM_LOG2,
                                SAT_COUNT)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.tags = [0, 0, 0]
        self.phases = [0, 0]
        self.helper_errs = []
        self.main_errs = []
        self.steps = []
        self.backward_events = []
        self.progress = []
        self.sat_events = []
        self.last_clamped = False
        self.main_dac = DacMonitor(dut, "main", self)
        self.helper_dac = DacMonitor(dut, "helper", self)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
        dut.rst.value = 1
        dut.por.value = 1
        for name in ["tag_valid", "tag", "phase_valid", "phase", "stage", "helper_ref_rx",
                     "ref_port", "helper_run", "main_run", "time_run", "main_engage",
                     "time_engage", "holdover", "step_allow", "off_valid", "off_port",
                     "off_value", "off_outlier", "off_epoch", "tod_epoch", "time_valid",
                     "servo_step_refused", "servo_step_dropped"]:
            getattr(dut, name).value = 0
        self.apply_cfg()
        await ClockCycles(dut.clk, 3)
        dut.por.value = 0
        dut.rst.value = 0
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.main_dac.run())
        cocotb.start_soon(self.helper_dac.run())
        await ClockCycles(dut.clk, 2)

    def apply_cfg(self):
        for key, value in self.cfg.items():
            getattr(self.dut, f"cfg_{key}").value = value

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.helper_err_valid.value):
                self.helper_errs.append((self.cycle, signed(int(dut.helper_err.value), 32)))
            if int(dut.main_err_valid.value):
                self.main_errs.append((self.cycle, signed(int(dut.main_err.value), 32)))
            if int(dut.servo_step_valid.value):
                self.steps.append((self.cycle, signed(int(dut.servo_step_ns.value), 64)))
            if int(dut.evt_backward_slew.value):
                self.backward_events.append(self.cycle)
            if int(dut.slew_progress.value):
                self.progress.append(self.cycle)
            if int(dut.evt_saturation.value):
                self.sat_events.append((self.cycle, int(dut.evt_saturation_data.value)))

    async def idle(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def pulse(self, name):
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def tag(self, channel, value):
        self.tags[channel] = value
        await RisingEdge(self.dut.clk)
        self.dut.tag.value = sum(t << (i * LOG2N) for i, t in enumerate(self.tags))
        self.dut.tag_valid.value = 1 << channel
        await RisingEdge(self.dut.clk)
        self.dut.tag_valid.value = 0

    async def phase(self, port, value):
        self.phases[port] = value
        await RisingEdge(self.dut.clk)
        self.dut.phase.value = sum(p << (i * LOG2N) for i, p in enumerate(self.phases))
        self.dut.phase_valid.value = 1 << port
        await RisingEdge(self.dut.clk)
        self.dut.phase_valid.value = 0

    async def offset(self, value, port=0, epoch=None, outlier=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.off_value.value = value & ((1 << 64) - 1)
        dut.off_port.value = port
        dut.off_outlier.value = outlier
        dut.off_epoch.value = int(dut.tod_epoch.value) if epoch is None else epoch
        dut.off_valid.value = 1
        await RisingEdge(dut.clk)
        dut.off_valid.value = 0

    def dac_codes(self):
        return int(self.dut.sts_helper_dac.value), int(self.dut.sts_main_dac.value)

    def check_frames(self, aborted=0):
        for mon in (self.main_dac, self.helper_dac):
            assert not mon.errors, mon.errors[:5]
            assert len(mon.aborted) <= aborted, f"{mon.prefix} frames cut short: {mon.aborted}"
            assert mon.frames, f"no {mon.prefix} frame"

    # model-checked loop steps

    def check_saturation(self, events_before, entered, bit):
        new = self.sat_events[events_before:]
        expected = [bit] if entered else []
        assert [d for _, d in new] == expected, f"saturation events {new}, model {expected}"
        assert int(self.dut.helper_sat.value) == self.model.helper_sat, \
            f"helper_sat {int(self.dut.helper_sat.value)}, model {self.model.helper_sat}"
        assert int(self.dut.main_sat.value) == self.model.main_sat, \
            f"main_sat {int(self.dut.main_sat.value)}, model {self.model.main_sat}"

    async def helper_step(self, channel, value):
        count, events = len(self.helper_errs), len(self.sat_events)
        await self.tag(channel, value)
        await self.idle(GAP)
        assert len(self.helper_errs) == count + 1, "helper update missing"
        err, code, clamped, entered = self.model.helper_update(value)
        got = self.helper_errs[-1][1]
        assert got == err, f"helper_err {got}, model {err}"
        assert self.dac_codes()[0] == code, f"helper DAC {self.dac_codes()[0]}, model {code}"
        self.check_saturation(events, entered, SAT_HELPER)
        self.last_clamped = clamped
        return err, code

    async def main_step(self, value, port=0, stage=STAGE_MAIN_ACQUIRE):
        count, events = len(self.main_errs), len(self.sat_events)
        await self.phase(port, value)
        await self.idle(GAP)
        assert len(self.main_errs) == count + 1, "main update missing"
        err, code, clamped, entered = self.model.main_update(value, stage)
        got = self.main_errs[-1][1]
        assert got == err, f"main_err {got}, model {err}"
        assert self.dac_codes()[1] == code, f"main DAC {self.dac_codes()[1]}, model {code}"
        self.check_saturation(events, entered, SAT_MAIN)
        self.last_clamped = clamped
        assert int(self.dut.sts_setpoint.value) == self.model.setpoint(), \
            f"setpoint {int(self.dut.sts_setpoint.value)}, model {self.model.setpoint()}"
        return err, code

    async def offset_step(self, value, step_allow=1, time_valid=1):
        steps, events, progress = len(self.steps), len(self.backward_events), len(self.progress)
        await self.offset(value)
        await self.idle(GAP)
        acquiring = int(self.dut.stage.value) == STAGE_TIME_ACQUIRE
        step, event = self.model.offset_update(value, step_allow, time_valid, acquiring)
        assert len(self.progress) - progress == int(self.model.progress), \
            f"slew progress {len(self.progress) - progress}, model {int(self.model.progress)}"
        new_steps = self.steps[steps:]
        if step is None:
            assert not new_steps, f"unexpected step {new_steps}"
        else:
            assert [s for _, s in new_steps] == [step], f"steps {new_steps}, model {step}"
        assert len(self.backward_events) - events == int(event)
        assert int(self.dut.sts_setpoint.value) == self.model.setpoint() % (1 << 32), \
            f"setpoint {int(self.dut.sts_setpoint.value)}, model {self.model.setpoint()}"
        return step

    async def engage(self, main=True, time=True):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.main_engage.value = int(main)
        dut.time_engage.value = int(time)
        await RisingEdge(dut.clk)
        dut.main_engage.value = 0
        dut.time_engage.value = 0
        self.model.engage(main)


async def run_engaged(bench, phase=1000):
    dut = bench.dut
    dut.main_run.value = 1
    dut.time_run.value = 1
    dut.time_valid.value = 1
    dut.step_allow.value = 1
    dut.stage.value = STAGE_MAIN_ACQUIRE
    await bench.engage()
    err, _ = await bench.main_step(phase)
    assert err == 0, "first error after engagement must be zero"


@cocotb.test()
async def reset_codes(dut):
    """Both DACs get the centre code, clamped to their range, right after reset."""
    cfg = dict(BASE_CFG, main_dac_min=40000, main_dac_max=50000)
    bench = Bench(dut, cfg)
    await bench.start()
    await bench.idle(150)
    assert [c for _, _, c in bench.helper_dac.frames] == [DAC_CENTRE]
    assert [c for _, _, c in bench.main_dac.frames] == [40000]
    assert bench.helper_dac.frames[0][0] <= 4 and bench.main_dac.frames[0][0] <= 4
    bench.check_frames()


@cocotb.test()
async def helper_clamps_and_windup(dut):
    """Random tags through the helper loop with a narrow DAC range: codes,
    errors, clamps and the conditional integration follow the model."""
    cfg = dict(BASE_CFG, helper_kp=q824(3.0), helper_ki=q824(0.4),
               helper_dac_min=30000, helper_dac_max=36000)
    bench = Bench(dut, cfg, seed=5)
    await bench.start()
    dut.helper_run.value = 1
    tag = 100
    clamped_seen = 0
    for k in range(120):
        # a ramp that saturates the loop, then random noise around a point
        if k < 50:
            tag = (tag + 3) % N
        else:
            tag = (100 + bench.rng.randint(-20, 20)) % N
        await bench.helper_step(0, tag)
        clamped_seen += int(bench.last_clamped)
    assert clamped_seen > 10, "the test must drive the loop into its clamp"
    assert any(d == 1 for _, d in bench.sat_events)
    bench.check_frames()


@cocotb.test()
async def saturation_sustained(dut):
    """A loop is saturated only after SAT_COUNT clamped updates in a row. A
    shorter run raises nothing, a full run raises the level and exactly one
    event, the level drops at the first unclamped update, and holdover entry
    clears the main loop's run. The helper and main runs are kept apart."""
    # one tag LSB is 4,096 codes with KP = 1, so a tag one LSB off clamps on
    # either side of the range and the setpoint tag does not
    cfg = dict(BASE_CFG, helper_kp=q824(1.0), helper_ki=0, main_kp=q824(1.0), main_ki=0,
               helper_dac_min=30000, helper_dac_max=36000,
               main_dac_min=30000, main_dac_max=36000)
    bench = Bench(dut, cfg, seed=21)
    await bench.start()
    dut.helper_run.value = 1
    await bench.helper_step(0, 100)
    await run_engaged(bench, phase=50)

    async def helper_run(count, tags=(101, 99)):
        for k in range(count):
            await bench.helper_step(0, tags[k % len(tags)])
            assert bench.last_clamped

    async def main_run(count, phases=(51, 49)):
        for k in range(count):
            await bench.main_step(phases[k % len(phases)])
            assert bench.last_clamped

    # short runs broken by one good update raise nothing
    for _ in range(2):
        await helper_run(SAT_COUNT - 1)
        await main_run(SAT_COUNT - 1)
        assert not bench.sat_events and not int(dut.helper_sat.value)
        await bench.helper_step(0, 100)
        await bench.main_step(50)
        assert not bench.last_clamped
    assert not bench.sat_events

    # a full helper run with good main updates in between
    for k in range(SAT_COUNT):
        assert not int(dut.helper_sat.value)
        await helper_run(1, (101 + k % 2,))
        await bench.main_step(50)
    assert int(dut.helper_sat.value) and not int(dut.main_sat.value)
    assert [d for _, d in bench.sat_events] == [SAT_HELPER]

    # staying clamped keeps the level and raises no second event
    await helper_run(5)
    assert int(dut.helper_sat.value) and len(bench.sat_events) == 1

    # the main loop saturates on its own run
    await main_run(SAT_COUNT)
    assert int(dut.main_sat.value)
    await main_run(5)
    assert [d for _, d in bench.sat_events] == [SAT_HELPER, SAT_MAIN]

    # the first good update drops the level, and a new run raises it again
    await bench.helper_step(0, 100)
    assert not int(dut.helper_sat.value) and int(dut.main_sat.value)
    await helper_run(SAT_COUNT)
    assert [d for _, d in bench.sat_events] == [SAT_HELPER, SAT_MAIN, SAT_HELPER]

    # holdover entry clears the main level and its run
    dut.holdover.value = 1
    bench.model.holdover_entry()
    await bench.idle(GAP)
    assert not int(dut.main_sat.value) and int(dut.helper_sat.value)
    dut.holdover.value = 0
    await bench.engage()
    await bench.main_step(50)
    await main_run(SAT_COUNT - 1)
    assert not int(dut.main_sat.value) and len(bench.sat_events) == 3
    await main_run(1)
    assert int(dut.main_sat.value) and len(bench.sat_events) == 4
    bench.check_frames()


@cocotb.test()
async def pi_random(dut):
    """Random gains, ranges and errors on the helper and main loops."""
    rng = random.Random(77)
    bench = Bench(dut, seed=77)
    await bench.start()
    dut.helper_run.value = 1
    await run_engaged(bench, phase=rng.randrange(N))
    for k in range(60):
        if k % 10 == 0:
            low = rng.randrange(0, 40000)
            high = rng.randrange(low, 65536)
            for loop in ("helper", "main"):
                bench.cfg[f"{loop}_kp"] = q824(rng.choice([-1, 1]) * rng.uniform(0, 8))
                bench.cfg[f"{loop}_ki"] = q824(rng.choice([-1, 1]) * rng.uniform(0, 2))
                bench.cfg[f"{loop}_dac_min"], bench.cfg[f"{loop}_dac_max"] = low, high
                bench.model.cfg[f"{loop}_kp"] = gain_value(bench.cfg[f"{loop}_kp"])
                bench.model.cfg[f"{loop}_ki"] = gain_value(bench.cfg[f"{loop}_ki"])
                bench.model.cfg[f"{loop}_dac_min"] = low
                bench.model.cfg[f"{loop}_dac_max"] = high
            bench.apply_cfg()
        await bench.helper_step(0, rng.randrange(N))
        await bench.main_step(rng.randrange(N))
    # extreme gains saturate the products
    for loop in ("helper", "main"):
        bench.cfg[f"{loop}_kp"] = 0x7FFFFFFF
        bench.cfg[f"{loop}_ki"] = 0x80000000
        bench.model.cfg[f"{loop}_kp"] = gain_value(0x7FFFFFFF)
        bench.model.cfg[f"{loop}_ki"] = gain_value(0x80000000)
    bench.apply_cfg()
    for _ in range(6):
        await bench.helper_step(0, rng.randrange(N))
        await bench.main_step(rng.randrange(N))
    bench.check_frames()


@cocotb.test()
async def bumpless_engage(dut):
    """The first error after every engagement is zero and the integrator keeps
    its value, so the DAC code does not jump."""
    bench = Bench(dut)
    await bench.start()
    await run_engaged(bench, phase=40)
    for p in [42, 45, 47, 44, 41, 40, 38]:
        await bench.main_step(p)
    code_before = bench.dac_codes()[1]
    acc_before = bench.model.acc[MAIN]
    assert acc_before != 0
    # re-engage on a phase 100 LSB away
    await bench.engage(main=True, time=False)
    err, code = await bench.main_step(140)
    assert err == 0
    assert code == DAC_CENTRE + (acc_before >> 16)
    assert code != code_before
    # the other port, as after a failover
    dut.ref_port.value = 1
    await bench.engage()
    err, _ = await bench.main_step(200, port=1)
    assert err == 0
    await bench.main_step(203, port=1)
    # port 0 updates no longer reach the loop
    count = len(bench.main_errs)
    await bench.phase(0, 10)
    await bench.idle(GAP)
    assert len(bench.main_errs) == count
    bench.check_frames()


@cocotb.test()
async def relink_no_drag_back(dut):
    """DR-1: after a re-link whose bit-slide moved the recovered clock by 4 ns,
    the setpoint stays on the new phase and the time loop does not pull it back."""
    bench = Bench(dut)
    await bench.start()
    await run_engaged(bench, phase=100)
    for k in range(10):
        await bench.offset_step(300_000)
        await bench.main_step(100)
    old_setpoint = bench.model.setpoint()
    assert old_setpoint != 100 << SCALE
    # re-link: the recovered clock now sits 4 ns (64 LSB) later
    new_phase = 100 + 64
    await bench.engage()
    err, _ = await bench.main_step(new_phase)
    assert err == 0
    for k in range(12):
        await bench.offset_step(bench.rng.randint(-500, 500))
        await bench.main_step(new_phase)
    setpoint = int(dut.sts_setpoint.value)
    assert abs(signed(setpoint - (new_phase << SCALE), 32)) < 8192, \
        f"setpoint {setpoint} dragged away from {new_phase << SCALE}"
    assert abs(signed(setpoint - old_setpoint, 32)) > 300_000
    bench.check_frames()


@cocotb.test()
async def backward_offset_slewed(dut):
    """DR-2: a clock 20 ns ahead while time is valid is slewed out through more
    than one cycle, with no backward step and one backward-slew event."""
    bench = Bench(dut, dict(BASE_CFG, time_kp=q824(0.5), slew_limit=200_000, step_threshold=10))
    await bench.start()
    await run_engaged(bench, phase=10)
    initial = 20 * (1 << 16)
    for k in range(40):
        residual = initial + signed(bench.model.correction, 32)
        await bench.offset_step(residual)
    assert not bench.steps, f"time stepped: {bench.steps}"
    assert len(bench.backward_events) == 1
    total = signed(bench.model.correction, 32)
    assert total < -CYCLE, "the setpoint must slew through more than a cycle"
    assert abs(initial + total) < 1 << 16
    await bench.main_step(10)
    bench.check_frames()


@cocotb.test()
async def steps_and_epochs(dut):
    """A large offset becomes a whole-cycle step, and its remainder is left for
    the slew path. Offsets of the old epoch, the other port or outliers are
    ignored."""
    bench = Bench(dut)
    await bench.start()
    await run_engaged(bench, phase=77)
    # slave behind by 1,000.3 ns: forward step of 1,008 ns, setpoint untouched
    setpoint = int(dut.sts_setpoint.value)
    step = await bench.offset_step(-(1000 * (1 << 16) + 20_000))
    assert step == 1008
    assert int(dut.sts_setpoint.value) == setpoint, "the remainder must not reach the setpoint"
    # until the epoch moves, nothing is accepted
    before = bench.model.setpoint()
    await bench.offset(-(5000 << 16))
    await bench.idle(GAP)
    assert len(bench.steps) == 1 and int(dut.sts_setpoint.value) == before
    dut.tod_epoch.value = 1
    await bench.offset(-(5000 << 16), epoch=0)
    await bench.offset(-(5000 << 16), port=1)
    await bench.offset(-(5000 << 16), outlier=1)
    await bench.idle(GAP)
    assert len(bench.steps) == 1 and int(dut.sts_setpoint.value) == before
    await bench.offset_step(4000)
    # time not valid: a backward step is allowed
    dut.time_valid.value = 0
    step = await bench.offset_step(300 * (1 << 16) + 7, time_valid=0)
    assert step is not None and step < 0
    # a refused step releases the wait as well
    await bench.pulse("servo_step_refused")
    await bench.offset_step(-1234)
    # an offset above a small threshold that rounds to no cycle is slewed
    bench.cfg["step_threshold"] = bench.model.cfg["step_threshold"] = 2
    bench.apply_cfg()
    setpoint = int(dut.sts_setpoint.value)
    assert await bench.offset_step(-(5 << 16)) is None
    assert len(bench.steps) == 2 and int(dut.sts_setpoint.value) != setpoint
    bench.check_frames()


@cocotb.test()
async def failover_no_step(dut):
    """With step_allow low, big offsets of both signs are slewed only."""
    bench = Bench(dut, dict(BASE_CFG, slew_limit=50_000))
    await bench.start()
    await run_engaged(bench, phase=5)
    dut.step_allow.value = 0
    for value in [500 << 16, -(700 << 16), 600 << 16, -(300 << 16)]:
        await bench.offset_step(value, step_allow=0)
    assert not bench.steps
    assert len(bench.backward_events) == 2
    # a slew limit of half a cycle or more is cut to just below half a cycle
    bench.cfg["slew_limit"] = bench.model.cfg["slew_limit"] = 0xFFFFFFFF
    bench.apply_cfg()
    before = bench.model.correction
    await bench.offset_step(-(3000 << 16), step_allow=0)
    assert (bench.model.correction - before) % (1 << 32) == (CYCLE >> 1) - 1
    assert not bench.steps
    bench.check_frames()


@cocotb.test()
async def holdover_entry_exit(dut):
    """Frequency memory while locked, holdover on it, helper on clk_ref, time
    loop frozen, and a bumpless exit that keeps the integrator."""
    bench = Bench(dut, dict(BASE_CFG, main_kp=q824(2.0), main_ki=q824(0.2)))
    await bench.start()
    dut.helper_run.value = 1
    dut.helper_ref_rx.value = 1
    bench.model.helper_reference_changed()
    await run_engaged(bench, phase=128)
    await bench.helper_step(1, 50)
    dut.stage.value = STAGE_LOCKED
    rng = bench.rng
    for k in range((1 << FREQ_MEM_LOG2) + 4):
        await bench.main_step(128 + rng.randint(-3, 3), stage=STAGE_LOCKED)
        assert int(dut.freq_mem_valid.value) == bench.model.fm_valid
    assert bench.model.fm_valid
    assert int(dut.sts_freq_mem.value) == bench.model.freq_mem_code()
    # holdover
    dut.stage.value = STAGE_HOLDOVER
    dut.holdover.value = 1
    expected = bench.model.holdover_entry()
    await bench.idle(150)
    assert bench.dac_codes()[1] == expected
    assert bench.main_dac.frames[-1][2] == expected
    assert int(dut.main_engaged.value) == 0
    bench.model.helper_reference_changed()
    err, _ = await bench.helper_step(0, 200)
    assert err == 0, "helper must reload its setpoint on clk_ref"
    await bench.helper_step(0, 203)
    count, setpoint = len(bench.main_errs), int(dut.sts_setpoint.value)
    await bench.phase(0, 20)
    await bench.offset(5 << 16)
    await bench.idle(GAP)
    assert len(bench.main_errs) == count and int(dut.sts_setpoint.value) == setpoint
    assert bench.dac_codes()[1] == expected
    # exit
    acc = bench.model.acc[MAIN]
    dut.holdover.value = 0
    dut.stage.value = STAGE_MAIN_ACQUIRE
    bench.model.helper_reference_changed()
    await bench.engage()
    err, code = await bench.main_step(90)
    assert err == 0 and code == DAC_CENTRE + (acc >> 16)
    err, _ = await bench.helper_step(1, 7)
    assert err == 0
    bench.check_frames()


@cocotb.test()
async def spi_against_beat(dut):
    """Helper and main updates every beat of 257 cycles: every update sends one
    frame per DAC with the model's code, finished before the next beat."""
    bench = Bench(dut, dict(BASE_CFG, main_kp=q824(6.0), main_ki=q824(0.5)))
    await bench.start()
    dut.helper_run.value = 1
    await run_engaged(bench, phase=0)
    await bench.idle(200)
    first = len(bench.main_dac.frames), len(bench.helper_dac.frames)
    starts = []
    rng = bench.rng
    expected_main, expected_helper = [], []
    for k in range(20):
        start = bench.cycle
        starts.append(start)
        tag, phase = rng.randrange(N), rng.randrange(-6, 7) % N
        cocotb.start_soon(bench.tag(0, tag))
        await bench.phase(0, phase)
        expected_helper.append(bench.model.helper_update(tag)[1])
        expected_main.append(bench.model.main_update(phase, STAGE_MAIN_ACQUIRE)[1])
        await ClockCycles(dut.clk, BEAT - (bench.cycle - start))
    await bench.idle(BEAT)
    for mon, expected in ((bench.main_dac, expected_main), (bench.helper_dac, expected_helper)):
        frames = mon.frames[first[0] if mon is bench.main_dac else first[1]:]
        assert [c for _, _, c in frames] == expected
        for (s, e, _), beat in zip(frames, starts):
            assert beat < s and e < beat + BEAT, f"frame {s}-{e} outside beat {beat}"
    bench.check_frames()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset during updates, and a tag in the first cycle after it: the
    helper reloads its setpoint from that tag and the DACs restart at centre."""
    bench = Bench(dut)
    await bench.start()
    dut.helper_run.value = 1
    await run_engaged(bench, phase=9)
    for k in range(5):
        await bench.helper_step(0, 10 + 2 * k)
        await bench.main_step(9 + k)
    await bench.tag(0, 33)
    await bench.idle(5)
    dut.rst.value = 1
    await bench.idle(3)
    dut.rst.value = 0
    bench.model = ServoModel(LOG2N, bench.model.cfg, FREQ_MEM_LOG2)
    dut.tag.value = 44
    dut.tag_valid.value = 1
    await RisingEdge(dut.clk)
    dut.tag_valid.value = 0
    bench.tags[0] = 44
    await bench.idle(GAP)
    err, code, _, _ = bench.model.helper_update(44)
    assert bench.helper_errs[-1][1] == err == 0
    assert bench.dac_codes() == (code, DAC_CENTRE)
    assert int(dut.main_engaged.value) == 0 and int(dut.freq_mem_valid.value) == 0
    await bench.helper_step(0, 46)
    bench.check_frames(aborted=1)


@cocotb.test()
async def reset_mid_frame(dut):
    """A domain reset of one or two cycles at every cycle of a frame: a frame
    already started goes out whole on both DACs, with cs_n rising a cycle after
    the last sclk fall, and the code set by the reset follows it. A code still
    waiting when a reset comes is dropped. A power-on reset ends the frame at
    once."""
    bench = Bench(dut)
    await bench.start()
    await bench.idle(150)
    codes = iter(range(40000, 65000, 7))

    # inputs change at the falling edge, half a cycle before the DUT samples them
    def set_min(code):
        # with the minimum above the centre, the reset code is the minimum
        for loop in ("helper", "main"):
            bench.cfg[f"{loop}_dac_min"] = code
        bench.apply_cfg()

    def in_frame():
        return int(dut.helper_dac_cs_n.value) == 0 or int(dut.main_dac_cs_n.value) == 0

    async def falling_edges(cycles):
        seen = False
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            seen = seen or in_frame()
        return seen

    async def domain_reset(cycles, code):
        await FallingEdge(dut.clk)
        busy = in_frame()
        set_min(code)
        dut.rst.value = 1
        await falling_edges(cycles)
        dut.rst.value = 0
        return busy

    def frames_since(mark):
        return {mon.prefix: [c for start, _, c in mon.frames if start > mark]
                for mon in (bench.main_dac, bench.helper_dac)}

    cut = 0
    for delay in range(110):
        for length in (1, 2):
            first = next(codes)
            await domain_reset(1, first)
            mark = bench.cycle
            started = await falling_edges(delay)
            last = next(codes)
            busy = await domain_reset(length, last)
            started = started or busy
            if busy and delay < 60:
                # a second reset while the code of the first still waits
                await falling_edges(4)
                last = next(codes)
                await domain_reset(length, last)
            await bench.idle(260)

            case = f"reset {delay} cycles after the last one, {length} long"
            for mon in (bench.main_dac, bench.helper_dac):
                assert not mon.aborted, \
                    f"{case}: {mon.prefix} frames cut short (start, end, bits) {mon.aborted}"
                assert not mon.errors, f"{case}: {mon.errors[:5]}"
            expected = ([first] if started else []) + [last]
            got = frames_since(mark)
            for prefix in ("main", "helper"):
                assert got[prefix] == expected, \
                    f"{case}: {prefix} frames {got[prefix]}, expected {expected}"
            cut += busy
    # the first delays meet the DACs idle and the last ones after the frame
    assert cut >= 2 * 90, f"only {cut} resets met a frame"

    # power-on reset in the middle of a frame
    await domain_reset(1, next(codes))
    await falling_edges(30)
    assert int(dut.helper_dac_cs_n.value) == 0 and int(dut.main_dac_cs_n.value) == 0
    dut.por.value = 1
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.helper_dac_cs_n.value) == 1 and int(dut.main_dac_cs_n.value) == 1
    assert int(dut.helper_dac_sclk.value) == 0 and int(dut.main_dac_sclk.value) == 0
    await falling_edges(8)
    dut.por.value = 0
    await falling_edges(4)
    mark = bench.cycle
    last = next(codes)
    set_min(last)
    dut.rst.value = 0
    await bench.idle(150)
    got = frames_since(mark)
    assert got == {"main": [last], "helper": [last]}, f"frames after power-on reset {got}"
    bench.check_frames(aborted=1)


@cocotb.test()
async def setpoint_ramp(dut):
    """A time-loop output reaches the main setpoint spread over the beats
    counted since the previous output, not as one kick. An output during a
    ramp restarts it with what is left, engagement clears it, and an output
    with no beat since the last one lands at once."""
    bench = Bench(dut, dict(BASE_CFG, time_kp=q824(1.0), time_ki=0, slew_limit=19_661))
    await bench.start()
    await run_engaged(bench, phase=60)
    for _ in range(15):
        await bench.main_step(60)
    assert bench.model.beat_count == 16

    # 0.5 ns ahead, clamped to 0.3 ns: every beat takes one sixteenth
    await bench.offset_step(1 << 15)
    errors = []
    for _ in range(16):
        err, _ = await bench.main_step(60)
        errors.append(err)
    steps = [b - a for a, b in zip([0] + errors, errors)]
    assert all(abs(s - 19_661 / 16) <= 1 for s in steps), f"ramp steps {steps}"
    assert errors[-1] == 19_661

    # a second output halfway through a ramp takes over what is left
    await bench.offset_step(-(1 << 14))
    for _ in range(8):
        await bench.main_step(60)
    await bench.offset_step(-(1 << 14))
    assert bench.model.ramp_left == 8
    for _ in range(8):
        await bench.main_step(60)
    assert bench.model.applied == bench.model.correction

    # two outputs with no beat between them land on the next beat
    await bench.offset_step(3000)
    await bench.offset_step(3000)
    before = bench.main_errs[-1][1]
    err, _ = await bench.main_step(60)
    assert err - before == 6000

    # engagement in mid-ramp restarts from zero on the new phase
    await bench.offset_step(-(1 << 15))
    await bench.main_step(60)
    await bench.engage()
    err, _ = await bench.main_step(70)
    assert err == 0 and bench.model.applied == 0
    await bench.main_step(70)
    bench.check_frames()


@cocotb.test()
async def acquire_step_limit(dut):
    """In TIME_ACQUIRE an offset beyond 9 ns is stepped in an allowed direction
    although it is below the step threshold. Slightly less is slewed, LOCKED
    uses the threshold alone, and a backward offset with time valid is slewed
    without the backward-slew event, which belongs to the threshold."""
    bench = Bench(dut, dict(BASE_CFG, step_threshold=64))
    await bench.start()
    await run_engaged(bench, phase=33)
    ns = 1 << 16
    dut.stage.value = STAGE_TIME_ACQUIRE
    # 12 ns behind: forward step of 16 ns
    assert await bench.offset_step(-12 * ns) == 16
    dut.tod_epoch.value = 1
    # 9 ns is not beyond the limit, 9 ns and one unit is
    assert await bench.offset_step(-9 * ns) is None
    assert await bench.offset_step(-9 * ns - 1) == 16
    dut.tod_epoch.value = 2
    # ahead with time valid: slewed, no event below the threshold
    assert await bench.offset_step(12 * ns) is None
    assert not bench.backward_events
    # ahead with time not valid: backward step
    dut.time_valid.value = 0
    assert await bench.offset_step(12 * ns, time_valid=0) == -16
    dut.tod_epoch.value = 3
    dut.time_valid.value = 1
    # step_allow low: slewed at every size
    dut.step_allow.value = 0
    assert await bench.offset_step(-40 * ns, step_allow=0) is None
    dut.step_allow.value = 1
    # LOCKED: only the threshold counts
    dut.stage.value = STAGE_LOCKED
    assert await bench.offset_step(-12 * ns) is None
    assert await bench.offset_step(-65 * ns) == 64
    assert len(bench.steps) == 4
    bench.check_frames()


@cocotb.test()
async def slew_progress_pulses(dut):
    """slew_progress pulses for clamped updates that lower the mark by more
    than half the slew limit, the first clamped update after an engagement
    always pulses, and steps and unclamped updates never do."""
    cfg = dict(BASE_CFG, time_kp=q824(0.25), slew_limit=8192, step_threshold=64)
    bench = Bench(dut, cfg)
    await bench.start()
    await run_engaged(bench, phase=5)
    dut.stage.value = STAGE_TIME_ACQUIRE
    half = 8192 // 2
    start = 5 * (1 << 16)
    # the first clamped update pulses, then the same size, exactly half the
    # limit lower and one unit more than half the limit lower
    for value, pulse in ((start, True), (start, False), (start - half, False),
                         (start - half - 1, True), (start - half - 1 - 2 * half, True)):
        before = len(bench.progress)
        await bench.offset_step(value)
        assert (len(bench.progress) - before == 1) == pulse, f"offset {value}"
    # a larger offset of the other sign does not lower the mark
    await bench.offset_step(-start)
    # unclamped: 0.25 x 0.1 ns is below the limit
    await bench.offset_step(6554)
    # a step does not pulse and leaves the mark alone
    before = len(bench.progress)
    assert await bench.offset_step(-12 * (1 << 16)) == 16
    dut.tod_epoch.value = 1
    await bench.offset_step(start - 5 * half)
    await bench.offset_step(start - 2 * half - 10)
    # an engagement sets the mark back to the top
    await bench.engage(main=False, time=True)
    await bench.main_step(5)
    await bench.offset_step(start)
    assert len(bench.progress) - before == 2
    assert len(bench.progress) == 5
    bench.check_frames()


def shipped_parameters():
    """Reset values of the test build, as its file list sets them."""
    root = Path(__file__).resolve().parents[3]
    params = {}
    for line in (root / "rtl" / "sq_ptp_test.f").read_text().splitlines():
        if line.startswith("-G"):
            key, value = line[2:].split("=", 1)
            params[key] = int(value, 0)
    return params


@cocotb.test()
async def locked_on_plant(dut):
    """The test-build reset gains on a VCXO 2 ppm off, with 50 ps RMS phase
    noise and the DAC range 0x2000 to 0xE000: the main loop pulls in, the time
    loop engages, and afterwards no update clamps, every code stays well inside
    the range and the time error stays within the accuracy target."""
    shipped = shipped_parameters()
    cfg = dict(BASE_CFG,
               helper_kp=shipped["HELPER_KP_RESET"], helper_ki=shipped["HELPER_KI_RESET"],
               main_kp=shipped["MAIN_KP_RESET"], main_ki=shipped["MAIN_KI_RESET"],
               time_kp=shipped["TIME_KP_RESET"], time_ki=shipped["TIME_KI_RESET"],
               slew_limit=shipped["SLEW_LIMIT_RESET"], step_threshold=64,
               helper_dac_min=0x2000, helper_dac_max=0xE000,
               main_dac_min=0x2000, main_dac_max=0xE000)
    bench = Bench(dut, cfg, seed=11)
    await bench.start()
    rng = bench.rng
    beat = BEAT * 16e-9
    lsb = 16e-9 / N
    sigma = 50e-12
    offset_sigma = 2 ** 0.5 * (sigma ** 2 + lsb ** 2 / 12) ** 0.5
    vcxo_ppm = 2.0
    link = rng.uniform(0, 16e-9)
    # clk_ref time error against the master, starting 0.4 ns ahead
    error = 0.4e-9

    def measured_phase():
        delay = (link + error + rng.gauss(0, sigma)) % 16e-9
        return int(delay / lsb) % N

    dut.main_run.value = 1
    dut.time_run.value = 1
    dut.time_valid.value = 1
    dut.step_allow.value = 1
    dut.stage.value = STAGE_MAIN_ACQUIRE
    await bench.engage(main=True, time=False)
    code = DAC_CENTRE
    locked_codes, locked_errors, clamped = [], [], 0
    for k in range(32 * 16):
        stage = STAGE_LOCKED if k >= 16 * 16 else STAGE_MAIN_ACQUIRE
        dut.stage.value = stage
        _, code = await bench.main_step(measured_phase(), stage=stage)
        error += (vcxo_ppm + (code - DAC_CENTRE) * 20.0 / 65536) * 1e-6 * beat
        if stage == STAGE_LOCKED:
            locked_codes.append(code)
            clamped += int(bench.last_clamped)
        if k == 8 * 16:
            await bench.engage(main=False, time=True)
        if k > 8 * 16 and k % 16 == 15:
            measured = error + rng.gauss(0, offset_sigma)
            await bench.offset_step(int(round(measured * 2 ** 16 * 1e9)))
            if stage == STAGE_LOCKED:
                locked_errors.append(error)
    mean = sum(locked_errors) / len(locked_errors)
    rms = (sum(e * e for e in locked_errors) / len(locked_errors)) ** 0.5
    dut._log.info(f"codes {min(locked_codes)} to {max(locked_codes)}, time error mean "
                  f"{mean * 1e12:.1f} ps, RMS {rms * 1e12:.1f} ps")
    assert clamped == 0
    assert 0x3000 <= min(locked_codes) and max(locked_codes) <= 0xD000, \
        f"codes {min(locked_codes):#x} to {max(locked_codes):#x}"
    assert abs(mean) < 150e-12 and rms < 100e-12
    assert not bench.steps
    bench.check_frames()

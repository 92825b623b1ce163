"""Fault manager: sequencer stages, timeouts and loss causes, lock detectors, event codes, interrupts."""

import csv
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

FREE_RUN, HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE, LOCKED, HOLDOVER = range(6)
STAGES = ["FREE_RUN", "HELPER_ACQUIRE", "MAIN_ACQUIRE", "TIME_ACQUIRE", "LOCKED", "HOLDOVER"]

HELPER_TIMEOUT, MAIN_TIMEOUT, TIME_TIMEOUT = 300, 400, 500
BOUND = HELPER_TIMEOUT + MAIN_TIMEOUT + TIME_TIMEOUT + 3
HELPER_THR, MAIN_THR, TIME_THR, JUMP_THR = 0x40000, 0x4000, 0x10000, 0x80000
LOCK_COUNT = 4
QL_SEC = 0xB
UPDATE_PERIOD = 8

# cause bits of the sequencer events
CAUSE_LINK, CAUSE_MASTER_LOSS, CAUSE_CHANGE, CAUSE_JUMP, CAUSE_SAT, CAUSE_REF_CH, CAUSE_CLK_CH, CAUSE_TIMEOUT = \
    [1 << b for b in range(8)]

# event code table of the fault manager documentation
CODES = {
    "link_down": 0x01, "loss_of_sync": 0x02, "remote_fault": 0x03, "crc_error": 0x10, "ts_mismatch": 0x11,
    "followup_lost": 0x20, "seq_gap": 0x21, "dresp_queue_full": 0x22, "delay_resp_lost": 0x23,
    "order_error": 0x30, "rt_outlier": 0x31, "offset_outlier": 0x32, "range_fault": 0x33,
    "step_refused": 0x40, "step_dropped": 0x41, "ext_overflow": 0x42, "dmtd_glitch": 0x50, "dmtd_lost": 0x51,
    "saturation": 0x60, "master_loss": 0x70, "stage_timeout": 0x78, "lock_lost": 0x79,
    "link_up": 0x80, "slide_change": 0x81, "forward_set": 0x90, "backward_slew": 0xA0,
    "master_change": 0xB0, "utc_offset_change": 0xB1, "holdover_entry": 0xC0, "locked": 0xC1,
}
PORT_EVENTS = ["link_down", "loss_of_sync", "remote_fault", "crc_error", "ts_mismatch", "followup_lost", "seq_gap",
               "dresp_queue_full", "delay_resp_lost", "order_error", "rt_outlier", "offset_outlier", "range_fault",
               "master_loss", "link_up", "slide_change", "forward_set", "master_change"]
PORT_EVENTS_WITH_DATA = {"remote_fault", "followup_lost", "seq_gap", "order_error", "rt_outlier", "offset_outlier",
                         "range_fault", "master_loss", "slide_change", "forward_set", "master_change"}
GLOBAL_EVENTS = ["step_refused", "step_dropped", "ext_overflow", "saturation", "backward_slew", "utc_offset_change"]
GLOBAL_EVENTS_WITH_DATA = {"saturation", "utc_offset_change"}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.ports = int(dut.NUM_PORTS.value)
        self.cycle = 0
        self.log = []
        self.stages = []
        self.helper_good = True
        self.main_good = True
        self.main_bad_err = 0x100000
        self.time_good = True
        self.grid_delay = 6
        self.auto_pop = True
        self.drive_errors = True
        self.bound_errors = []
        self.acquire_start = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
        dut.cfg_helper_timeout.value = HELPER_TIMEOUT
        dut.cfg_main_timeout.value = MAIN_TIMEOUT
        dut.cfg_time_timeout.value = TIME_TIMEOUT
        dut.cfg_phase_jump_thr.value = JUMP_THR
        dut.cfg_helper_lock_thr.value = HELPER_THR
        dut.cfg_main_lock_thr.value = MAIN_THR
        dut.cfg_time_lock_thr.value = TIME_THR
        dut.cfg_helper_lock_count.value = LOCK_COUNT
        dut.cfg_main_lock_count.value = LOCK_COUNT
        dut.cfg_time_lock_count.value = LOCK_COUNT
        dut.cfg_irq_mask.value = 0
        for name in PORT_EVENTS + GLOBAL_EVENTS + ["dmtd_glitch", "dmtd_lost", "ext_event", "time_refused",
                                                 "tc_drop"]:
            getattr(dut, f"evt_{name}").value = 0
            if name in PORT_EVENTS_WITH_DATA or name in GLOBAL_EVENTS_WITH_DATA:
                getattr(dut, f"evt_{name}_data").value = 0
        for name in ("recovery_valid", "recovery_port", "dmtd_lost", "helper_err_valid", "helper_err",
                     "main_err_valid", "main_err", "helper_sat", "main_sat", "freq_mem_valid", "off_valid",
                     "off_port", "off_value", "off_outlier", "time_valid", "on_grid", "pps_tick",
                     "cnt_clear", "sts_w1c_value", "sts_w1c_strobe", "evt_pop", "tod",
                     "slew_progress", "esmc_rx_ql", "esmc_rx_valid", "cfg_esmc_rx_enable", "cfg_esmc_qualify",
                     "esmc_ql_change", "evt_esmc_timeout", "evt_esmc_ql_fall", "evt_esmc_ineligible", "evt_esmc_data"):
            getattr(dut, name).value = 0
        for name in ("cfg_locked_ql", "cfg_holdover_ql", "cfg_free_run_ql"):
            getattr(dut, name).value = QL_SEC
        dut.link_up.value = (1 << self.ports) - 1
        # qualification off: every port eligible
        dut.esmc_eligible.value = (1 << self.ports) - 1
        dut.rst.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.tick())

    async def tick(self):
        dut = self.dut
        align_cycles = 0
        last_stage = FREE_RUN
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            stage = int(dut.stage.value)
            if stage != last_stage:
                self.stages.append((self.cycle, stage))
                if last_stage in (FREE_RUN, HOLDOVER) and stage == HELPER_ACQUIRE:
                    self.acquire_start = self.cycle
                if stage in (LOCKED, HOLDOVER, FREE_RUN) and self.acquire_start is not None:
                    if self.cycle - self.acquire_start > BOUND:
                        self.bound_errors.append((self.acquire_start, self.cycle))
                    self.acquire_start = None
                last_stage = stage
            # time of day and the time-of-day grid
            dut.tod.value = ((1000 + self.cycle // 62_500_000) << 46) | (((self.cycle * 16) % 1_000_000_000) << 16)
            align_cycles = align_cycles + 1 if int(dut.align_req.value) else 0
            if self.grid_delay is not None:
                dut.on_grid.value = int(align_cycles >= self.grid_delay or int(dut.main_run.value))
            # loop errors
            update = self.cycle % UPDATE_PERIOD == 0 and self.drive_errors
            if self.drive_errors:
                dut.helper_err_valid.value = int(update)
                dut.helper_err.value = (0x100 if self.helper_good else 0x7000_0000) & 0xFFFF_FFFF
            dut.main_err_valid.value = int(update)
            dut.main_err.value = (-0x100 if self.main_good else self.main_bad_err) & 0xFFFF_FFFF
            dut.off_valid.value = int(update and int(dut.time_run.value))
            dut.off_port.value = int(dut.ref_port.value)
            dut.off_value.value = (0x200 if self.time_good else -0x1000000) & ((1 << 64) - 1)
            # drain the log
            if self.auto_pop:
                if not int(dut.evt_empty.value) and not int(dut.evt_pop.value):
                    self.log.append((self.cycle, decode(int(dut.evt_head.value))))
                    dut.evt_pop.value = 1
                else:
                    dut.evt_pop.value = 0

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def wait_stage(self, stage, limit):
        for _ in range(limit):
            if int(self.dut.stage.value) == stage:
                return self.cycle
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{STAGES[stage]} not reached in {limit} cycles "
                             f"(at {STAGES[int(self.dut.stage.value)]}), history {self.history()}")

    def history(self):
        return [(c, STAGES[s]) for c, s in self.stages[-8:]]

    def events(self, name, since=0):
        return [e for c, e in self.log if e["code"] == CODES[name] and c >= since]

    def stage(self):
        return int(self.dut.stage.value)


def decode(record):
    return {
        "code": record >> 120,
        "port": (record >> 116) & 0xF,
        "sec": (record >> 64) & ((1 << 48) - 1),
        "ns": (record >> 34) & ((1 << 30) - 1),
        "data": record & 0xFFFF_FFFF,
    }


async def lock_up(bench, port=0):
    dut = bench.dut
    dut.recovery_valid.value = 1
    dut.recovery_port.value = port
    start = bench.cycle
    await bench.wait_stage(LOCKED, BOUND + 64)
    return bench.cycle - start


@cocotb.test()
async def acquire_stages(dut):
    """Cold start through every acquiring stage, with the controls each stage drives."""
    bench = Bench(dut)
    await bench.start()
    await bench.wait(20)
    assert bench.stage() == FREE_RUN and int(dut.helper_ref_rx.value) == 0 and int(dut.main_run.value) == 0
    dut.recovery_valid.value = 1
    await bench.wait_stage(HELPER_ACQUIRE, 4)
    assert int(dut.helper_ref_rx.value) == 1 and int(dut.helper_run.value) == 1
    assert int(dut.main_run.value) == 0 and int(dut.time_run.value) == 0 and int(dut.align_req.value) == 0
    await bench.wait_stage(MAIN_ACQUIRE, HELPER_TIMEOUT)
    # the main loop engages only after the time of day reports the grid
    assert int(dut.align_req.value) == 1 and int(dut.main_run.value) == 0
    engaged = None
    for _ in range(32):
        await bench.wait(1)
        if int(dut.main_engage.value):
            engaged = bench.cycle
            break
    assert engaged is not None and int(dut.on_grid.value) == 1
    await bench.wait(1)
    assert int(dut.main_run.value) == 1 and int(dut.align_req.value) == 0
    await bench.wait_stage(TIME_ACQUIRE, MAIN_TIMEOUT)
    assert int(dut.time_run.value) == 1
    await bench.wait_stage(LOCKED, TIME_TIMEOUT)
    assert int(dut.locked.value) == 1 and int(dut.holdover.value) == 0
    assert int(dut.sts_helper_lock.value) and int(dut.sts_main_lock.value) and int(dut.sts_time_lock.value)
    await bench.wait(8)
    assert [e["port"] for e in bench.events("locked")] == [0]
    assert all(e["code"] >= 0x80 for _, e in bench.log), f"fault logged in a clean acquisition: {bench.log}"
    assert not bench.bound_errors


@cocotb.test()
async def stage_timeouts(dut):
    """Each acquiring stage times out after its register, to FREE_RUN or HOLDOVER."""
    bench = Bench(dut)
    await bench.start()
    for freq_mem in (0, 1):
        dut.freq_mem_valid.value = freq_mem
        fallback = HOLDOVER if freq_mem else FREE_RUN
        for stuck, timeout in ((HELPER_ACQUIRE, HELPER_TIMEOUT), (MAIN_ACQUIRE, MAIN_TIMEOUT),
                               (TIME_ACQUIRE, TIME_TIMEOUT)):
            dut.recovery_valid.value = 0
            bench.helper_good = stuck != HELPER_ACQUIRE
            bench.main_good = stuck != MAIN_ACQUIRE
            bench.time_good = stuck != TIME_ACQUIRE
            await bench.wait(8)
            since = bench.cycle
            dut.recovery_valid.value = 1
            entered = await bench.wait_stage(stuck, BOUND)
            left = None
            while left is None:
                assert bench.cycle - entered <= timeout + 2, f"{STAGES[stuck]} never timed out"
                await bench.wait(1)
                if bench.stage() != stuck:
                    left = bench.cycle
            assert bench.stage() == fallback, f"{STAGES[stuck]} timed out into {STAGES[bench.stage()]}"
            assert timeout <= left - entered <= timeout + 2, f"{STAGES[stuck]} lasted {left - entered}"
            await bench.wait(6)
            timeouts = bench.events("stage_timeout", since)
            assert timeouts and timeouts[0]["data"] == stuck, timeouts
            if freq_mem:
                entries = bench.events("holdover_entry", since)
                assert entries and entries[0]["data"] & 0xFF == CAUSE_TIMEOUT
            else:
                assert not bench.events("holdover_entry", since)
            # the reference is still there, so acquisition starts again
            assert bench.stage() == HELPER_ACQUIRE
    dut.recovery_valid.value = 0
    bench.helper_good = bench.main_good = bench.time_good = True
    await bench.wait(8)
    await lock_up(bench)
    assert not bench.bound_errors, bench.bound_errors


async def apply_cause(bench, cause, active):
    dut = bench.dut
    port = int(dut.ref_port.value)
    if cause == "link":
        dut.link_up.value = ((1 << bench.ports) - 1) & ~(int(active) << port)
    elif cause == "recovery":
        dut.recovery_valid.value = int(not active)
    elif cause == "master_loss":
        dut.evt_master_loss.value = int(active) << port
        dut.evt_master_loss_data.value = 1 << (32 * port)
    elif cause == "master_change":
        dut.evt_master_change.value = int(active) << port
    elif cause == "jump":
        bench.main_good = not active
    elif cause == "helper_sat":
        dut.helper_sat.value = int(active)
    elif cause == "main_sat":
        dut.main_sat.value = int(active)
    elif cause == "ref_channel":
        dut.dmtd_lost.value = int(active) << (1 + port)
    elif cause == "clk_channel":
        dut.dmtd_lost.value = int(active)


CAUSES = [("link", CAUSE_LINK, False), ("recovery", CAUSE_MASTER_LOSS, False),
          ("master_loss", CAUSE_MASTER_LOSS, True), ("master_change", CAUSE_CHANGE, True),
          ("jump", CAUSE_JUMP, False), ("helper_sat", CAUSE_SAT, False), ("main_sat", CAUSE_SAT, False),
          ("ref_channel", CAUSE_REF_CH, False), ("clk_channel", CAUSE_CLK_CH, False)]


@cocotb.test()
async def loss_causes(dut):
    """Every loss cause from LOCKED goes to HOLDOVER or FREE_RUN, is logged, and re-locks within the bound."""
    bench = Bench(dut)
    await bench.start()
    await lock_up(bench)
    for freq_mem in (1, 0):
        dut.freq_mem_valid.value = freq_mem
        for name, bit, pulse in CAUSES:
            await bench.wait(16)
            assert bench.stage() == LOCKED
            since = bench.cycle
            await apply_cause(bench, name, True)
            await bench.wait(1)
            if pulse:
                await apply_cause(bench, name, False)
            for _ in range(8):
                if bench.stage() != LOCKED:
                    break
                await bench.wait(1)
            left = bench.stage()
            want = HOLDOVER if freq_mem else FREE_RUN
            assert left == want, f"{name}: went to {STAGES[left]}"
            assert int(dut.locked.value) == 0
            assert int(dut.holdover.value) == freq_mem
            # the reference returns
            if not pulse:
                await bench.wait(50)
                await apply_cause(bench, name, False)
            back = bench.cycle
            await bench.wait_stage(LOCKED, BOUND + 64)
            dut._log.info(f"{name}, holdover {freq_mem}: re-locked {bench.cycle - back} cycles after the reference returned")
            await bench.wait(6)
            lost = bench.events("lock_lost", since)
            assert lost and lost[0]["data"] & bit, f"{name}: lock lost events {lost}"
            assert (lost[0]["data"] >> 8) & 7 == LOCKED
            entries = bench.events("holdover_entry", since)
            assert bool(entries) == bool(freq_mem), f"{name}: holdover entries {entries}"
    assert not bench.bound_errors, bench.bound_errors


def register_reset(name):
    root = Path(__file__).resolve().parents[3]
    with open(root / "doc" / "registers.csv", newline="") as handle:
        row = next(r for r in csv.DictReader(handle) if r["register"] == name)
    return int(row["reset"], 0)


def wrap_cycle(units):
    """An error in 2^-16 ns as the main loop sees it, signed 20 bits."""
    return ((units + (1 << 19)) % (1 << 20)) - (1 << 19)


@cocotb.test()
async def phase_jump_reset_threshold(dut):
    """With PHASE_JUMP_THR at its reset value, a jump of the recovered clock in
    LOCKED, which the main loop sees modulo 16 ns, leaves LOCKED with cause bit
    3 exactly when the error it sees is above the threshold. Jumps of a whole
    number of cycles and jumps near one go unseen."""
    threshold = register_reset("PHASE_JUMP_THR")
    bench = Bench(dut)
    await bench.start()
    dut.cfg_phase_jump_thr.value = threshold
    dut.freq_mem_valid.value = 1
    await lock_up(bench)
    caught = []
    for jump_ns in (1, 3, 4, 4 + 1 / 65536, 5, 6, 8, 10, 12 - 1 / 65536, 12, 13, 16, 21, -5, -10, -12):
        seen = wrap_cycle(round(jump_ns * 65536))
        expected = abs(seen) > threshold
        await bench.wait(16)
        assert bench.stage() == LOCKED
        since = bench.cycle
        bench.main_bad_err = seen
        bench.main_good = False
        for _ in range(4 * UPDATE_PERIOD):
            await bench.wait(1)
            if bench.stage() != LOCKED:
                break
        left = bench.stage() != LOCKED
        bench.main_good = True
        assert left == expected, \
            f"jump {jump_ns} ns seen as {seen / 65536:.3f} ns, threshold {threshold / 65536:.3f} ns: " \
            f"{'left' if left else 'stayed in'} LOCKED"
        if left:
            caught.append(jump_ns)
            await bench.wait_stage(LOCKED, BOUND + 64)
            await bench.wait(6)
            lost = bench.events("lock_lost", since)
            assert lost and lost[0]["data"] & CAUSE_JUMP, f"jump {jump_ns} ns: lock lost events {lost}"
        else:
            await bench.wait(6)
            assert not bench.events("lock_lost", since)
    dut._log.info(f"jumps caught at threshold 0x{threshold:X}: {caught}")
    assert caught, f"no jump can be caught at PHASE_JUMP_THR 0x{threshold:X}"
    assert not bench.bound_errors, bench.bound_errors


@cocotb.test()
async def recovery_port_change(dut):
    """A change of recovery port blocks time steps until LOCKED on the new port."""
    bench = Bench(dut)
    await bench.start()
    if bench.ports < 2:
        dut.time_valid.value = 1
        await lock_up(bench, 0)
        assert int(dut.step_allow.value) == 1
        return
    dut.freq_mem_valid.value = 1
    dut.time_valid.value = 1
    await lock_up(bench, 0)
    assert int(dut.step_allow.value) == 1 and int(dut.ref_port.value) == 0
    since = bench.cycle
    dut.recovery_port.value = 1
    await bench.wait_stage(HELPER_ACQUIRE, 16)
    assert int(dut.ref_port.value) == 1 and int(dut.step_allow.value) == 0
    saw_allow = False
    changed = bench.cycle
    while bench.stage() != LOCKED:
        assert bench.cycle - changed <= BOUND + 64, f"not LOCKED on the new port, history {bench.history()}"
        await bench.wait(1)
        if bench.stage() != LOCKED and int(dut.step_allow.value):
            saw_allow = True
    assert not saw_allow and int(dut.step_allow.value) == 1
    lost = bench.events("lock_lost", since)
    assert lost and lost[0]["data"] & CAUSE_CHANGE
    # a loss and return on the same port does not block steps
    dut.link_up.value = 1
    await bench.wait_stage(HOLDOVER, 8)
    dut.link_up.value = 3
    await bench.wait_stage(HELPER_ACQUIRE, 8)
    assert int(dut.step_allow.value) == 1


@cocotb.test()
async def lock_detectors(dut):
    """Strict threshold, exact count, and a single outlier resets the count."""
    bench = Bench(dut)
    await bench.start()
    # no reference, so the helper detector is never restarted
    bench.drive_errors = False
    dut.helper_err_valid.value = 0
    dut.cfg_helper_lock_count.value = 5
    count = 0
    rng = random.Random(5)
    expected = False
    for step in range(300):
        inside = rng.random() < 0.8
        if inside:
            value = rng.choice([HELPER_THR - 1, -(HELPER_THR - 1), 0, rng.randrange(-HELPER_THR + 1, HELPER_THR)])
        else:
            value = rng.choice([HELPER_THR, -HELPER_THR, 0x7FFF_FFFF, -0x8000_0000])
        count = count + 1 if inside else 0
        expected = count >= 5
        await FallingEdge(dut.clk)
        dut.helper_err_valid.value = 1
        dut.helper_err.value = value & 0xFFFF_FFFF
        await FallingEdge(dut.clk)
        dut.helper_err_valid.value = 0
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.sts_helper_lock.value) == int(expected), f"step {step}: value {value}, count {count}"


@cocotb.test()
async def event_codes_and_irq(dut):
    """Every source logs its code, port and data word, and the interrupt status is W1C."""
    bench = Bench(dut)
    await bench.start()
    ports = bench.ports
    rng = random.Random(3)
    await bench.wait(8)
    bench.log.clear()
    expected = []
    for p in range(ports):
        for name in PORT_EVENTS:
            data = rng.getrandbits(32) if name in PORT_EVENTS_WITH_DATA else 0
            getattr(dut, f"evt_{name}").value = 1 << p
            if name in PORT_EVENTS_WITH_DATA:
                getattr(dut, f"evt_{name}_data").value = data << (32 * p)
            await bench.wait(1)
            getattr(dut, f"evt_{name}").value = 0
            expected.append((CODES[name], p, data))
            await bench.wait(3)
    for channel in range(ports + 1):
        for name in ("dmtd_glitch", "dmtd_lost"):
            getattr(dut, f"evt_{name}").value = 1 << channel
            await bench.wait(1)
            getattr(dut, f"evt_{name}").value = 0
            expected.append((CODES[name], channel, 0))
            await bench.wait(3)
    for name in GLOBAL_EVENTS:
        data = rng.getrandbits(32) if name in GLOBAL_EVENTS_WITH_DATA else 0
        getattr(dut, f"evt_{name}").value = 1
        if name in GLOBAL_EVENTS_WITH_DATA:
            getattr(dut, f"evt_{name}_data").value = data
        await bench.wait(1)
        getattr(dut, f"evt_{name}").value = 0
        expected.append((CODES[name], 0, data))
        await bench.wait(3)
    await bench.wait(8)
    got = [(e["code"], e["port"], e["data"]) for _, e in bench.log]
    assert got == expected, f"got {got}\nwant {expected}"
    # the record time is the time of day at the write
    for cycle, e in bench.log:
        assert e["sec"] == 1000 and abs(e["ns"] - 16 * cycle) <= 16 * 4, (cycle, e)
    assert int(dut.sts_irq_status.value) & 0b011 == 0b011

    # W1C and the mask
    dut.cfg_irq_mask.value = 0b000010
    await bench.wait(1)
    assert int(dut.irq.value) == 1
    dut.sts_w1c_value.value = 0b111111
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) & 0b000011 == 0 and int(dut.irq.value) == 0
    # a fault recorded right after the clear of its bit
    dut.evt_crc_error.value = 1
    await bench.wait(1)
    dut.evt_crc_error.value = 0
    dut.sts_w1c_value.value = 0b000011
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) & 0b11 == 0b11, "a clear just before a new record lost it"
    assert int(dut.irq.value) == 1
    # PPS and external event bits, an informational record sets EVENT only
    dut.sts_w1c_value.value = 0b111111
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    dut.pps_tick.value = 1
    dut.evt_ext_event.value = 1
    dut.evt_link_up.value = 1
    await bench.wait(1)
    dut.pps_tick.value = 0
    dut.evt_ext_event.value = 0
    dut.evt_link_up.value = 0
    await bench.wait(4)
    assert int(dut.sts_irq_status.value) == 0b110001, bin(int(dut.sts_irq_status.value))
    dut.cfg_irq_mask.value = 0b000010
    await bench.wait(1)
    assert int(dut.irq.value) == 0
    dut.cfg_irq_mask.value = 0b100000
    await bench.wait(1)
    assert int(dut.irq.value) == 1


@cocotb.test()
async def time_timeout_slew_progress(dut):
    """A slew_progress pulse restarts the TIME_ACQUIRE timeout, so the stage
    lasts as long as the pulses keep coming and times out TIME_TIMEOUT cycles
    after the last one. Pulses in the other acquiring stages change nothing,
    and the acquisition ends within the timeouts plus the credited cycles."""
    bench = Bench(dut)
    await bench.start()
    dut.freq_mem_valid.value = 1

    async def pulse():
        dut.slew_progress.value = 1
        await bench.wait(1)
        dut.slew_progress.value = 0

    # pulses in HELPER_ACQUIRE and MAIN_ACQUIRE do not extend them
    for stuck, timeout in ((HELPER_ACQUIRE, HELPER_TIMEOUT), (MAIN_ACQUIRE, MAIN_TIMEOUT)):
        bench.helper_good = stuck != HELPER_ACQUIRE
        bench.main_good = stuck != MAIN_ACQUIRE
        dut.recovery_valid.value = 0
        await bench.wait(8)
        dut.recovery_valid.value = 1
        entered = await bench.wait_stage(stuck, BOUND)
        while bench.stage() == stuck:
            assert bench.cycle - entered <= timeout + 2, f"{STAGES[stuck]} never timed out with pulses"
            if (bench.cycle - entered) % 50 == 0:
                await pulse()
            else:
                await bench.wait(1)
        assert timeout <= bench.cycle - entered <= timeout + 2, \
            f"{STAGES[stuck]} lasted {bench.cycle - entered} with pulses"

    # in TIME_ACQUIRE every pulse restarts the count
    bench.helper_good = bench.main_good = True
    bench.time_good = False
    dut.recovery_valid.value = 0
    await bench.wait(8)
    since = bench.cycle
    dut.recovery_valid.value = 1
    start = await bench.wait_stage(HELPER_ACQUIRE, 8)
    entered = await bench.wait_stage(TIME_ACQUIRE, BOUND)
    gap = TIME_TIMEOUT - 20
    last = entered
    for _ in range(6):
        await bench.wait(gap)
        assert bench.stage() == TIME_ACQUIRE, f"timed out {bench.cycle - last} cycles after a pulse"
        await pulse()
        last = bench.cycle - 1
    while bench.stage() == TIME_ACQUIRE:
        assert bench.cycle - last <= TIME_TIMEOUT + 2, "TIME_ACQUIRE never timed out after the last pulse"
        await bench.wait(1)
    left = bench.cycle
    assert bench.stage() == HOLDOVER
    assert TIME_TIMEOUT <= left - last <= TIME_TIMEOUT + 2, f"{left - last} cycles after the last pulse"
    assert left - entered > 5 * TIME_TIMEOUT
    credit = last - entered + 1
    assert left - start <= BOUND + credit, f"{left - start} cycles, bound {BOUND} + {credit}"
    await bench.wait(6)
    timeouts = bench.events("stage_timeout", since)
    assert [e["data"] for e in timeouts] == [TIME_ACQUIRE], timeouts

    # once the offset is good, it locks in the same pass
    bench.time_good = True
    await lock_up(bench)


@cocotb.test()
async def first_parent_not_a_loss(dut):
    """Port selection reports the new parent of a port one cycle after the
    port becomes a recovery port. That master change belongs to the start of
    the acquisition and is not a loss, one a cycle later still is."""
    bench = Bench(dut)
    await bench.start()
    dut.freq_mem_valid.value = 1
    port = bench.ports - 1
    for delay, lost in ((1, False), (2, True)):
        dut.recovery_valid.value = 0
        await bench.wait(8)
        since = bench.cycle
        dut.recovery_port.value = port
        dut.recovery_valid.value = 1
        await bench.wait(delay)
        dut.evt_master_change.value = 1 << port
        dut.evt_master_change_data.value = 0x1234 << (32 * port)
        await bench.wait(1)
        dut.evt_master_change.value = 0
        await bench.wait_stage(LOCKED, BOUND + 64)
        await bench.wait(8)
        losses = bench.events("lock_lost", since)
        if lost:
            assert [e["data"] & 0xFF for e in losses] == [CAUSE_CHANGE], losses
        else:
            assert not losses, f"the first parent was taken for a loss: {losses}"
            assert not bench.events("holdover_entry", since)
            starts = [c for c, s in bench.stages if c >= since and s == HELPER_ACQUIRE]
            assert len(starts) == 1, bench.history()


@cocotb.test()
async def time_refused_irq(dut):
    """A refused host set or step sets IRQ_STATUS.TIME_REFUSED (bit 6), W1C, with no log record."""
    bench = Bench(dut)
    await bench.start()
    await bench.wait(8)
    bench.log.clear()
    dut.sts_w1c_value.value = 0b1111111
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) >> 6 & 1 == 0
    dut.evt_time_refused.value = 1
    await bench.wait(1)
    dut.evt_time_refused.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) >> 6 & 1 == 1, bin(int(dut.sts_irq_status.value))
    assert int(dut.irq.value) == 0, "masked bit raised irq"
    # the mask bit 6 alone raises the line
    dut.cfg_irq_mask.value = 1 << 6
    await bench.wait(1)
    assert int(dut.irq.value) == 1
    # clearing another bit leaves it
    dut.sts_w1c_value.value = 0b0111111
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) >> 6 & 1 == 1
    # a refusal in the cycle of its clear keeps the bit
    dut.sts_w1c_value.value = 1 << 6
    dut.sts_w1c_strobe.value = 1
    dut.evt_time_refused.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    dut.evt_time_refused.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) >> 6 & 1 == 1, "a clear in the cycle of a refusal lost it"
    assert int(dut.irq.value) == 1
    # a plain clear drops it and the line
    dut.sts_w1c_value.value = 1 << 6
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) >> 6 & 1 == 0
    assert int(dut.irq.value) == 0
    await bench.wait(8)
    assert bench.log == [], f"a refusal must not write a record: {bench.log}"


async def clear_irq_status(bench):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.sts_w1c_value.value = 0b1111111
    dut.sts_w1c_strobe.value = 1
    await FallingEdge(dut.clk)
    dut.sts_w1c_strobe.value = 0
    dut.sts_w1c_value.value = 0
    await bench.wait(2)


async def w1c_trial(bench, bit, trigger, condition, offset, span=12):
    """Fire a condition in cycle 0 and clear its IRQ_STATUS bit in cycle offset.

    Returns the cycle in which the condition set the bit, and the bit after
    both. Inputs are driven and outputs read at the same falling edge, so
    both carry the same cycle number.
    """
    dut = bench.dut
    assert int(dut.sts_irq_status.value) >> bit & 1 == 0, f"bit {bit} set before the trial"
    met = None
    for cycle in range(span):
        await FallingEdge(dut.clk)
        trigger(cycle)
        dut.sts_w1c_strobe.value = int(cycle == offset)
        dut.sts_w1c_value.value = (1 << bit) if cycle == offset else 0
        if met is None and condition():
            met = cycle
    dut.sts_w1c_strobe.value = 0
    dut.sts_w1c_value.value = 0
    await bench.wait(2)
    assert met is not None, f"bit {bit}: the condition never came"
    return met, int(dut.sts_irq_status.value) >> bit & 1


def pulse(signal, start=0):
    def drive(cycle):
        signal.value = int(cycle == start)
    return drive


def check_w1c_sweep(name, trials):
    """Every clear up to the condition's own cycle leaves the bit set, every later one clears it."""
    met_cycles = {met for met, _, _ in trials}
    offsets = {offset - met for met, offset, _ in trials}
    assert {-1, 0, 1} <= offsets, f"{name}: the clears missed the condition, offsets {sorted(offsets)}"
    for met, offset, bit in trials:
        want = int(offset <= met)
        assert bit == want, \
            f"{name}: clear in cycle {offset}, condition in cycle {met}: bit {bit}, expected {want}"
    return met_cycles


@cocotb.test()
async def irq_w1c_meets_condition(dut):
    """A W1C of an IRQ_STATUS bit in the cycle its condition sets the bit keeps it set."""
    bench = Bench(dut)
    await bench.start()
    log = dut.u_event_log
    await bench.wait(8)

    # EVENT by an informational record, FAULT by a fault record
    for name, bit, source, wanted in (("EVENT", 0, dut.evt_link_up, lambda: int(log.written.value)),
                                      ("FAULT", 1, dut.evt_crc_error,
                                       lambda: int(log.written.value) and int(log.written_code.value) < 0x80)):
        trials = []
        for offset in range(8):
            await clear_irq_status(bench)
            met, value = await w1c_trial(bench, bit, pulse(source), wanted, offset)
            trials.append((met, offset, value))
            await bench.wait(4)
        check_w1c_sweep(name, trials)

    # EXT_EVENT and PPS, whose conditions are the inputs themselves
    for name, bit, source in (("EXT_EVENT", 4, dut.evt_ext_event), ("PPS", 5, dut.pps_tick)):
        trials = []
        for offset in range(-2, 3):
            await clear_irq_status(bench)
            _, value = await w1c_trial(bench, bit, pulse(source, start=2), lambda: True, offset + 2)
            trials.append((2, offset + 2, value))
        check_w1c_sweep(name, trials)

    # LOG_OVERFLOW by a record dropped on the full log
    bench.auto_pop = False
    dut.evt_pop.value = 0
    for _ in range(40):
        if int(dut.evt_level.value) == 32:
            break
        dut.evt_crc_error.value = 1
        await bench.wait(1)
        dut.evt_crc_error.value = 0
        await bench.wait(3)
    assert int(dut.evt_level.value) == 32, "the log did not fill"
    trials = []
    for offset in range(8):
        await clear_irq_status(bench)
        met, value = await w1c_trial(bench, 2, pulse(dut.evt_crc_error), lambda: int(log.dropped.value),
                                     offset)
        trials.append((met, offset, value))
        await bench.wait(4)
    check_w1c_sweep("LOG_OVERFLOW", trials)
    bench.auto_pop = True
    await bench.wait(80)
    assert int(dut.evt_empty.value) == 1

    # STAGE_CHANGE by the step from FREE_RUN to HELPER_ACQUIRE
    trials = []
    for offset in range(8):
        dut.recovery_valid.value = 0
        await bench.wait_stage(FREE_RUN, 16)
        await bench.wait(4)
        await clear_irq_status(bench)
        stages = []

        def raise_recovery(cycle):
            if cycle == 0:
                dut.recovery_valid.value = 1

        def stage_changed():
            stages.append(bench.stage())
            return len(stages) > 1 and stages[-1] != stages[-2]

        met, value = await w1c_trial(bench, 3, raise_recovery, stage_changed, offset)
        assert stages[-1] == HELPER_ACQUIRE, STAGES[stages[-1]]
        trials.append((met, offset, value))
    check_w1c_sweep("STAGE_CHANGE", trials)


@cocotb.test()
async def tc_drop_irq(dut):
    """A transparent clock drop sets IRQ_STATUS.TC_DROP (bit 8), which has its own mask bit and clears by
    W1C. It writes no log record and sets no other bit."""
    bench = Bench(dut)
    await bench.start()
    await bench.wait(8)
    bit = 8
    every = (1 << 9) - 1

    async def w1c(value):
        dut.sts_w1c_value.value = value
        dut.sts_w1c_strobe.value = 1
        await bench.wait(1)
        dut.sts_w1c_strobe.value = 0
        dut.sts_w1c_value.value = 0
        await bench.wait(1)

    await w1c(every)
    bench.log.clear()
    status = int(dut.sts_irq_status.value)
    assert status >> bit & 1 == 0, bin(status)
    dut.evt_tc_drop.value = 1
    await bench.wait(1)
    dut.evt_tc_drop.value = 0
    await bench.wait(1)
    after = int(dut.sts_irq_status.value)
    assert after == status | 1 << bit, f"IRQ_STATUS {after:#011b} after a drop, before {status:#011b}"
    assert int(dut.irq.value) == 0, "TC_DROP raised irq with the mask clear"

    # the eight lower mask bits leave the line low, bit 8 alone raises it
    await w1c(every & ~(1 << bit))
    assert int(dut.sts_irq_status.value) == 1 << bit, bin(int(dut.sts_irq_status.value))
    dut.cfg_irq_mask.value = every & ~(1 << bit)
    await bench.wait(1)
    assert int(dut.irq.value) == 0, "a lower mask bit raised irq for TC_DROP"
    dut.cfg_irq_mask.value = 1 << bit
    await bench.wait(1)
    assert int(dut.irq.value) == 1, "mask bit 8 did not raise irq"

    # a plain clear drops the bit and the line
    await w1c(1 << bit)
    assert int(dut.sts_irq_status.value) >> bit & 1 == 0
    assert int(dut.irq.value) == 0
    dut.cfg_irq_mask.value = 0
    await bench.wait(8)
    assert bench.log == [], f"a drop must not write a record: {bench.log}"

    # a clear up to the cycle of a drop keeps the bit, a later one clears it
    trials = []
    for offset in range(-2, 3):
        await w1c(every)
        _, value = await w1c_trial(bench, bit, pulse(dut.evt_tc_drop, start=2), lambda: True, offset + 2)
        trials.append((2, offset + 2, value))
    check_w1c_sweep("TC_DROP", trials)

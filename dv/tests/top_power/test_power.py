"""Power-up and power-on reset of the ordinary clock against the model master and peer."""

import itertools
import random
import struct
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, PS_MASTER, STAGES, STAGE_LOCKED, now_fs  # noqa: E402
from hoststreams import ETHERTYPE_TEST, HostStreams, test_frame  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.link import CYCLE_FS  # noqa: E402
from wordpump import BATCH  # noqa: E402
from sqmodel.pcs import PcsRx  # noqa: E402
from test_top import (SYNC_CYCLES, check_master_messages, clear_peer, cold_lock,  # noqa: E402
                      drain_events, lock_link, near_second, program_port, run_until,
                      write_results)

# power-up rule of the interface specification (Resets), in cycles of the slowest clock
HOLD_CYCLES = 8
GAP_CYCLES = 4

DOMAINS = ("ref", "rx", "dmtd")
PCS_TX_LATENCY = 4
DAC_RESET_CODE = 0x8000
LINK_UP, SLIDE_CHANGE, MASTER_CHANGE, LOCKED_REACHED = 0x80, 0x81, 0xB0, 0xC1
DMTD_GLITCH = 0x50

# Fields that move on their own after reset are left out of the reset value sweep, and
# so are the time of day snapshot and the event log, which fills with link events.
LIVE = {("STATUS", "ON_GRID"), ("STATUS", "HELPER_LOCK"), ("SERVO_DAC", "MAIN"),
        ("SERVO_DAC", "HELPER"), ("HELPER_ERR", "ERR"), ("MAIN_ERR", "ERR"),
        ("IRQ_STATUS", "PPS"), ("PORT_STATUS", "STATE")}
# The stage timeouts reset to values derived inside the block. The fault manager
# description gives the time timeout of the test build and the sum of all three.
TIMEOUT_RESETS = {"TIME_TIMEOUT": 253_952}
HELPER_AND_MAIN_TIMEOUT = 303_296 - 253_952

# the line stays live through a reset, so the receiver can align and negotiate meanwhile
# (the events it logs are checked with the rest of the acquisition)
LINKED = {("PORT_STATUS", "SYNC"), ("PORT_STATUS", "BITSLIDE"), ("PORT_STATUS", "LINK_UP"),
          ("PORT_STATUS", "AN_COMPLETE"), ("AN_PARTNER", "ABILITY"), ("IRQ_STATUS", "EVENT"),
          ("EVT_STATUS", "LEVEL"), ("EVT_STATUS", "EMPTY")}
SKIPPED = {"TOD_NS", "EVT_DATA", "EVT_NS", "EVT_SEC_LO", "EVT_CODE"}


def signal(env, domain):
    dut = env.dut
    return dict(ref=dut.rst_ref, rx=dut.rst_rx, dmtd=dut.rst_dmtd)[domain]


def clock(env, domain):
    dut = env.dut
    return dict(ref=dut.clk_ref, rx=dut.g_port[0].clk, dmtd=dut.clk_dmtd)[domain]


class Watch:
    """Host RX frames, irq rises, PPS falls and DAC frames, each with its time."""

    def __init__(self, env):
        self.dut = env.dut
        self.since_fs = 0
        self.partial = bytearray()
        self.log = dict(host_rx=[], irq=[], pps_fall=[], main=[], helper=[])
        plant = self.dut.u_loop.u_plant
        cocotb.start_soon(self._host())
        cocotb.start_soon(self._edges("irq", self.dut.irq))
        cocotb.start_soon(self._edges("pps_fall", self.dut.pps_out, falling=True))
        for name in ("main", "helper"):
            cocotb.start_soon(self._dac(name, getattr(plant, f"{name}_dac_frames"),
                                        getattr(plant, f"{name}_dac_code")))

    def restart(self, since_fs):
        self.since_fs = since_fs
        self.partial = bytearray()

    def __getitem__(self, name):
        return [entry for entry in self.log[name] if entry[0] >= self.since_fs]

    async def _host(self):
        dut = self.dut
        while True:
            await ReadOnly()
            valid = dut.m_axis_tvalid.value == 1
            if valid and dut.m_axis_tready.value == 1:
                keep = int(dut.m_axis_tkeep.value)
                data = int(dut.m_axis_tdata.value).to_bytes(4, "little")
                self.partial += data[:bin(keep).count("1")]
                if dut.m_axis_tlast.value == 1:
                    self.log["host_rx"].append((now_fs(), bytes(self.partial)))
                    self.partial = bytearray()
            if valid:
                await RisingEdge(dut.clk_ref)
            else:
                await RisingEdge(dut.m_axis_tvalid)

    async def _edges(self, name, sig, falling=False):
        while True:
            await (FallingEdge(sig) if falling else RisingEdge(sig))
            self.log[name].append((now_fs(),))

    async def _dac(self, name, frames, code):
        while True:
            await ValueChange(frames)
            self.log[name].append((now_fs(), int(code.value)))


class TxIdle:
    """Decodes the block's TX words over a window and counts what is not idle or /C/."""

    def __init__(self, env):
        self.rx = PcsRx()
        self.rx.decoder.rd = None
        self.since_fs = None
        self.until_fs = None
        self.counts = dict(idle=0, config=0, frame=0, error=0)
        self.first_bad = None
        far = env.far[0]
        forward = far.tx_word

        def tx_word(word, edge_fs):
            self.step(word, edge_fs)
            forward(word, edge_fs)
        far.tx_word = tx_word

    def step(self, word, edge_fs):
        if self.since_fs is None or edge_fs < self.since_fs or \
                (self.until_fs is not None and edge_fs >= self.until_fs):
            return
        bad = self.rx.code_errors + self.rx.disparity_errors
        for event in self.rx.step(word, edge_fs):
            self.counts[event[0]] = self.counts.get(event[0], 0) + 1
            if event[0] in ("frame", "error") and self.first_bad is None:
                self.first_bad = (edge_fs, event[0])
        if self.rx.code_errors + self.rx.disparity_errors != bad:
            self.counts["error"] += 1
            if self.first_bad is None:
                self.first_bad = (edge_fs, f"invalid code group in {word:#07x}")


class SentFrames:
    """SFD times of every frame the far end puts on the line."""

    def __init__(self, far):
        self.times = []
        forward = far.on_sfd

        def on_sfd(m, lane, tag):
            self.times.append(now_fs())
            forward(m, lane, tag)
        far.on_sfd = on_sfd


# Power-up

async def slowest_period_fs(env):
    """Longest period of the three clocks, from two rising edges of each."""
    longest = 0
    for domain in DOMAINS:
        edge = clock(env, domain)
        await RisingEdge(edge)
        first = now_fs()
        await RisingEdge(edge)
        longest = max(longest, now_fs() - first)
    return longest


async def release(env, domain, not_before_fs):
    """Release a domain reset at the first falling edge of its clock at or after a time."""
    if now_fs() < not_before_fs:
        await Timer(not_before_fs - now_fs(), "fs")
    await FallingEdge(clock(env, domain))
    signal(env, domain).value = 0
    return now_fs()


async def hold_checks(env, trace):
    """Handshake levels in every cycle of rst_ref after the first reset edge."""
    dut = env.dut
    await RisingEdge(dut.clk_ref)
    while True:
        await RisingEdge(dut.clk_ref)
        await ReadOnly()
        if dut.rst_ref.value != 1:
            return
        trace.append((int(dut.s_axis_tready.value), int(dut.m_axis_tvalid.value),
                      int(dut.s_apb_pready.value)))


async def offer_host_frame(env, frame, accepted):
    """From the next clk_ref edge on, offer frame on s_axis with no gaps."""
    dut = env.dut
    await RisingEdge(dut.clk_ref)
    beats = [frame[i:i + 4] for i in range(0, len(frame), 4)]
    for n, beat in enumerate(beats):
        dut.s_axis_tdata.value = int.from_bytes(beat.ljust(4, b"\0"), "little")
        dut.s_axis_tkeep.value = (1 << len(beat)) - 1
        dut.s_axis_tlast.value = int(n == len(beats) - 1)
        dut.s_axis_tdest.value = 0
        dut.s_axis_tvalid.value = 1
        while True:
            await ReadOnly()
            ready = dut.s_axis_tready.value == 1
            cycle = env.cycles() - 1
            await RisingEdge(dut.clk_ref)
            if ready:
                accepted.append(cycle)
                break
    dut.s_axis_tvalid.value = 0


def idle_levels(env):
    dut = env.dut
    levels = dict(main_dac_cs_n=dut.u_loop.main_dac_cs_n, main_dac_sclk=dut.u_loop.main_dac_sclk,
                  helper_dac_cs_n=dut.u_loop.helper_dac_cs_n,
                  helper_dac_sclk=dut.u_loop.helper_dac_sclk, pps_out=dut.pps_out, irq=dut.irq)
    return {name: int(sig.value) for name, sig in levels.items()}


IDLE_LEVELS = dict(main_dac_cs_n=1, main_dac_sclk=0, helper_dac_cs_n=1, helper_dac_sclk=0,
                   pps_out=0, irq=0)


async def power_up(env, order, rng, minimum=False, host_frame=None, on_assert=None):
    """Apply the power-up rule: every reset together, rst_por out first, then `order`.

    With `minimum` the first domain of the order leaves reset at the first edge of its
    clock that is GAP_CYCLES of the slowest clock after rst_por. `ref_cycle` in the
    result is the last cycle that rst_ref held in reset, whose time of day is zero.
    """
    dut = env.dut
    period = await slowest_period_fs(env)
    await FallingEdge(dut.clk_ref)
    dut.rst_por.value = 1
    for domain in DOMAINS:
        signal(env, domain).value = 1
    asserted = now_fs()
    if on_assert is not None:
        on_assert()
    timing = dict(period_fs=period, asserted_fs=asserted, order=list(order), minimum=minimum,
                  released={}, hold_trace=[], accepted=[])
    checks = cocotb.start_soon(hold_checks(env, timing["hold_trace"]))

    # rst_por is asynchronous, so it may leave at any point of a cycle
    extra = 0 if minimum else rng.randrange(4 * period)
    await Timer(HOLD_CYCLES * period + extra + rng.randrange(1, period), "fs")
    timing["levels_in_reset"] = idle_levels(env)
    dut.rst_por.value = 0
    timing["por_fs"] = por_fs = now_fs()
    earliest = por_fs + GAP_CYCLES * period
    if not minimum:
        earliest += rng.randrange(3 * period)

    for n, domain in enumerate(order):
        if n:
            earliest = now_fs() + rng.randrange(6 * period)
        timing["released"][domain] = await release(env, domain, earliest)
        if domain == "ref":
            timing["ref_cycle"] = env.cycles() - 1
            # a reset can cut a DAC frame short, so violations count from here on
            timing["spi_at_ref"] = int(dut.u_loop.u_plant.spi_violations.value)
            if host_frame is not None:
                timing["sender"] = cocotb.start_soon(
                    offer_host_frame(env, host_frame, timing["accepted"]))
    await checks
    timing["released_cycles"] = {d: round((t - por_fs) / period, 3)
                                 for d, t in timing["released"].items()}
    return timing


async def after_power_up(env, watch, timing, results, name):
    """Checks of the reset itself, and the monitors restarted from the end of rst_ref."""
    watch.restart(timing["released"]["ref"])
    env.clock.anchor_tod(timing["ref_cycle"], 0)
    await env.settle()
    env.spi_base = timing["spi_at_ref"]
    env.spi_reported = 0
    results[name] = dict(order=timing["order"], released_cycles=timing["released_cycles"],
                         period_fs=timing["period_fs"])
    trace = timing["hold_trace"]
    if not trace or any(any(levels) for levels in trace):
        env.fail(f"{name}: s_axis_tready, m_axis_tvalid and s_apb_pready during rst_ref "
                 f"{trace}, expected low")
    if timing["levels_in_reset"] != IDLE_LEVELS:
        env.fail(f"{name}: outputs at the end of the reset hold {timing['levels_in_reset']}, "
                 f"expected {IDLE_LEVELS}")


async def fresh_start_checks(env, watch, timing, results):
    """Time of day from zero at the reset, first PPS one period later, DACs at reset code."""
    ref_cycle = timing["ref_cycle"]
    period_cycles = env.parameters["PPS_PERIOD_NS"] // 16
    width = env.regs.map.reset_value("PPS_WIDTH", "WIDTH")
    cycle, tod, epoch = await env.read_tod()
    status = await env.status()
    expected = 16 * (cycle - ref_cycle)
    results["tod_after_reset"] = dict(cycles=cycle - ref_cycle, sec=tod.sec, ns=tod.ns,
                                      frac=tod.frac, epoch=epoch)
    if (tod.sec, tod.ns, tod.frac, epoch) != (0, expected, 0, 0):
        env.fail(f"time of day {tod} epoch {epoch} at {cycle - ref_cycle} cycles after reset, "
                 f"expected {expected} ns from zero")
    if status["TIME_VALID"] or status["STAGE"] != 0:
        env.fail(f"TIME_VALID {status['TIME_VALID']} and stage {STAGES.get(status['STAGE'])} "
                 f"after reset")

    # first PPS pulse
    first = ref_cycle + period_cycles
    if env.cycles() < first + width + 16:
        await env.wait_cycles(first + width + 16 - env.cycles())
    await env.edge_time(first + width + 8)
    rises = [env.clock.cycle_of(t) - ref_cycle for t in env.pps_times
             if t >= timing["released"]["ref"]]
    falls = [env.clock.cycle_of(t) - ref_cycle for t, in watch["pps_fall"]]
    results["pps_after_reset"] = dict(rises=rises[:2], falls=falls[:2])
    if rises[:1] != [period_cycles] or falls[:1] != [period_cycles + width]:
        env.fail(f"PPS rose at {rises[:2]} and fell at {falls[:2]} cycles after reset, "
                 f"expected {period_cycles} and {period_cycles + width}")

    # the reset code goes out before any loop update
    for name in ("main", "helper"):
        frames = watch[name]
        results[f"{name}_dac_first_frames"] = [hex(code) for _, code in frames[:3]]
        if not frames:
            env.fail(f"no {name} DAC frame after reset")
        elif frames[0][1] != DAC_RESET_CODE:
            env.fail(f"first {name} DAC frame after reset carries {frames[0][1]:#06x}, "
                     f"expected {DAC_RESET_CODE:#06x}")
    violations = int(env.dut.u_loop.u_plant.spi_violations.value) - env.spi_base
    if violations:
        env.fail(f"{violations} SPI framing or timing violations after reset")


async def register_sweep(env, results, name, live=()):
    """Every readable register at its reset value, the port registers first."""
    regs = env.regs
    wrong = []
    live = LIVE | set(live)
    timeouts = {}
    tables = [(p, regs.map.port) for p in range(env.num_ports)] + [(None, regs.map.glob)]
    for port, table in tables:
        for register, fields in table.items():
            if register in SKIPPED or all(f.access == "WO" for f in fields.values()):
                continue
            value = await regs.read(register, port)
            for field_name, field in fields.items():
                if field.access == "WO" or (register, field_name) in live:
                    continue
                got = regs.map.extract(register, field_name, value, port)
                if register in ("HELPER_TIMEOUT", "MAIN_TIMEOUT"):
                    timeouts[register] = got
                try:
                    want = regs.map.reset_value(register, field_name, port)
                except ValueError:
                    want = TIMEOUT_RESETS.get(register, got)
                want &= field.mask >> field.lsb
                if got != want:
                    where = "" if port is None else f"[{port}]"
                    wrong.append(f"{register}{where}.{field_name} {got:#x} (reset {want:#x})")
    if timeouts["HELPER_TIMEOUT"] + timeouts["MAIN_TIMEOUT"] != HELPER_AND_MAIN_TIMEOUT:
        wrong.append(f"HELPER_TIMEOUT + MAIN_TIMEOUT {timeouts['HELPER_TIMEOUT']} + "
                     f"{timeouts['MAIN_TIMEOUT']}, reset {HELPER_AND_MAIN_TIMEOUT}")
    results[name] = wrong
    if wrong:
        env.fail(f"{name}: registers off their reset values: {wrong[:8]}")


def check_quiet(env, watch, what, host_frames=()):
    got = [frame for _, frame in watch["host_rx"]]
    if got != list(host_frames):
        env.fail(f"{what}: host RX frames {[f[:16].hex() for f in got]}, expected "
                 f"{[f[:16].hex() for f in host_frames]}")
    if watch["irq"]:
        env.fail(f"{what}: irq rose {len(watch['irq'])} times with IRQ_MASK at its reset value")


def unexpected_events(records, expected):
    """Records beyond `expected` (code to data, None for any), each allowed once.

    One DDMTD glitch is allowed too, because the recovered clock jumps onto the line
    at link-up.
    """
    allowed = dict(expected)
    allowed.setdefault(DMTD_GLITCH, None)
    seen = {}
    extra = []
    for record in records:
        code = record["code"]
        seen[code] = seen.get(code, 0) + 1
        if code not in allowed or seen[code] > 1 or \
                (allowed[code] is not None and record["data"] != allowed[code]):
            extra.append((hex(code), hex(record["data"])))
    return extra


def cold_start_events(divider, master_id):
    expected = {LINK_UP: None, LOCKED_REACHED: 0, MASTER_CHANGE: master_id & 0xFFFFFFFF}
    if divider:
        expected[SLIDE_CHANGE] = divider
    return expected


async def pps_inside_lock(env, intervals, results, key):
    """LOCKED at every Sync interval, and every PPS edge within TIME_LOCK_THR of the master."""
    threshold_ps = await env.regs.read("TIME_LOCK_THR") * 1000 / (1 << 16)
    start_fs = now_fs()
    stages = []
    for _ in range(intervals):
        await env.wait_cycles(SYNC_CYCLES)
        stages.append((await env.status())["STAGE"])
    errors = env.pps_errors_ps(since_fs=start_fs)
    results[key] = dict(pps_edges=len(errors), worst_ps=max(map(abs, errors), default=None),
                        mean_ps=sum(errors) / len(errors) if errors else None,
                        unlocked_polls=sum(s != STAGE_LOCKED for s in stages))
    if len(errors) < intervals - 1:
        env.fail(f"{key}: {len(errors)} PPS edges in {intervals} Sync intervals")
    if any(s != STAGE_LOCKED for s in stages):
        env.fail(f"{key}: stage left LOCKED: {[STAGES.get(s, s) for s in stages]}")
    if errors and results[key]["worst_ps"] > threshold_ps:
        env.fail(f"{key}: PPS edge {results[key]['worst_ps']:.1f} ps from the master, the "
                 f"lock threshold is {threshold_ps:.0f} ps")


async def configure_slave(env):
    """Link delays and DAC ranges of the lock tests, committed at the next PPS tick."""
    await program_port(env)
    await env.regs.update("MAIN_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.regs.update("HELPER_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.commit()
    env.dac_range = dict(main=(0x2000, 0xE000), helper=(0x2000, 0xE000))
    return sum([await env.regs.read(name) for name in
                ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])


def outside(errors, windows):
    return [(t, text) for t, text in errors
            if not any(first <= t <= last for first, last in windows)]


def errors_in_reset(errors, window, timing):
    """Count and span of the far end's errors in the window, in cycles from the end of rst_ref."""
    times = [t for t, _ in errors if window[0] <= t <= window[1]]
    if not times:
        return dict(count=0)
    end = timing["released"]["ref"]
    return dict(count=len(times), first=round((min(times) - end) / CYCLE_FS, 1),
                last=round((max(times) - end) / CYCLE_FS, 1),
                texts=sorted({text for t, text in errors if window[0] <= t <= window[1]}))


def reset_window(timing):
    """From the assertion until the last word the PCS TX pipeline carried out of reset.

    A far end connected at the assertion decodes the whole batch of words holding
    it, so the window opens two batches early.
    """
    return (timing["asserted_fs"] - 2 * BATCH * CYCLE_FS,
            timing["released"]["ref"] + (PCS_TX_LATENCY + 2) * CYCLE_FS)


# Power-up from random contents

def run_seed():
    """The seed of the run, which also seeds Verilator's random contents."""
    if "sq_seed" not in cocotb.plusargs:
        raise AssertionError("the run lacks +sq_seed")
    return int(cocotb.plusargs["sq_seed"])


def outputs_at_start(dut):
    """Outputs of the block before the first clock edge, X and Z read as 1."""
    values = []
    for sig in (dut.u_loop.serdes_tx_data, dut.s_apb_prdata, dut.m_axis_tdata,
                dut.u_loop.main_dac_mosi, dut.u_loop.helper_dac_mosi):
        try:
            values.append(int(sig.value))
        except ValueError:
            values.append(1)
    return values


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_power_up_random(dut):
    """Random contents, the power-up rule in a random order, then a cold lock."""
    seed = run_seed()
    rng = random.Random(seed)
    if "verilator+rand+reset+2" not in cocotb.plusargs:
        raise AssertionError("the run lacks +verilator+rand+reset+2, so the flops start at zero")
    env = Env(dut, role="slave", seed=seed, link=lock_link(), epoch_fs=near_second(9))
    start = outputs_at_start(dut)
    results = dict(seed=seed, outputs_at_start=[hex(v) for v in start])
    if not any(start):
        env.fail("every sampled output reads zero before the first edge")
    env.attach()
    watch = Watch(env)
    idle = TxIdle(env)
    timing = await power_up(env, rng.sample(DOMAINS, 3), rng)
    idle.since_fs = timing["released"]["ref"] + (1 + PCS_TX_LATENCY) * CYCLE_FS
    await after_power_up(env, watch, timing, results, "power_up")

    # before configuration and link-up
    await register_sweep(env, results, "registers_after_power_up")
    bound = await configure_slave(env)
    await fresh_start_checks(env, watch, timing, results)
    records = await drain_events(env)
    results["events_before_link"] = [hex(r["code"]) for r in records]
    if records:
        env.fail(f"event log not empty before link-up: {results['events_before_link']}")
    idle.until_fs = now_fs()
    # a frame that starts but does not end in the window counts too
    idle.counts["frame"] += idle.rx.frame is not None
    results["tx_before_link"] = dict(idle.counts)
    if idle.counts["frame"] or idle.counts["error"] or \
            not idle.counts["idle"] + idle.counts["config"]:
        env.fail(f"TX words before link-up: {idle.counts}, first bad {idle.first_bad}")
    check_quiet(env, watch, "before link-up")

    # cold lock against the model master
    master = env.far[0]
    divider = env.connect(0, rng.randrange(20))
    lock = await cold_lock(env, bound, divider, name=f"power_up_{seed}")
    results.update(lock_cycles=lock["lock_cycle"] - timing["ref_cycle"], bound=bound,
                   divider=divider, stages=[STAGES.get(s, s) for s in lock["stages"]])
    records = await drain_events(env)
    results["acquisition_events"] = [(hex(r["code"]), hex(r["data"])) for r in records]
    extra = unexpected_events(records, cold_start_events(divider, master.clock_identity))
    if extra:
        env.fail(f"events a clean power-up and cold start must not log: {extra}")
    await pps_inside_lock(env, 8, results, "locked")
    records = await drain_events(env)
    if records:
        env.fail(f"events while locked: {[(hex(r['code']), hex(r['data'])) for r in records]}")
    check_quiet(env, watch, "through the lock")
    for error in master.errors[:5]:
        env.fail(f"link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results(f"power_up_{seed}", results)
    assert not env.failures, "; ".join(env.failures[:10])


# Power-on reset of a locked slave

def delay_req_seqs(frames):
    seqs, others = [], []
    for sfd_fs, frame in frames:
        _, message = eth.ptp_payload(frame)
        msg = ptp.parse(message) if message is not None else None
        if msg is not None and msg.msg_type == ptp.DELAY_REQ:
            seqs.append(msg.sequence_id)
        else:
            others.append((sfd_fs, frame[:16].hex()))
    return seqs, others


def consecutive(seqs):
    return all(b == (a + 1) & 0xFFFF for a, b in zip(seqs, seqs[1:]))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_por_while_locked(dut):
    """A locked slave through rst_por, recovering like a cold start."""
    seed = run_seed() + 1
    rng = random.Random(seed)
    env = Env(dut, role="slave", seed=seed, link=lock_link(), epoch_fs=near_second(9))
    results = dict(seed=seed)
    env.attach()
    watch = Watch(env)
    master = env.far[0]
    timing = await power_up(env, rng.sample(DOMAINS, 3), rng)
    await after_power_up(env, watch, timing, results, "power_up")
    bound = await configure_slave(env)
    divider = env.connect(0, rng.randrange(20))
    first = await cold_lock(env, bound, divider, name="por_while_locked")
    results["first_lock_cycles"] = first["lock_cycle"] - timing["ref_cycle"]
    await env.wait_cycles(2 * SYNC_CYCLES)
    await drain_events(env)
    check_quiet(env, watch, "first lock")

    # rst_por between two Delay_Reqs of the block, so no frame of ours is cut
    count = len(master.delay_reqs)
    while len(master.delay_reqs) == count:
        await env.wait_cycles(64)
    await env.wait_cycles(200)
    frames_before = len(master.frames_in)
    env.dac_range = dict(main=(0, 0xFFFF), helper=(0, 0xFFFF))
    timing = await power_up(env, rng.sample(DOMAINS, 3), rng)
    await after_power_up(env, watch, timing, results, "por")
    window = reset_window(timing)

    # straight after: reset values, empty log, time from zero
    await register_sweep(env, results, "registers_after_por", live=LINKED)
    bound = await configure_slave(env)
    await fresh_start_checks(env, watch, timing, results)

    relock = await cold_lock(env, bound, divider, name="por_while_locked")
    results.update(relock_cycles=relock["lock_cycle"] - timing["ref_cycle"], bound=bound,
                   divider=divider, stages=[STAGES.get(s, s) for s in relock["stages"]])
    records = await drain_events(env)
    results["relock_events"] = [(hex(r["code"]), hex(r["data"])) for r in records]
    extra = unexpected_events(records, cold_start_events(divider, master.clock_identity))
    if extra:
        env.fail(f"events after rst_por that a cold start must not log: {extra}")
    await pps_inside_lock(env, 8, results, "relocked")
    records = await drain_events(env)
    if records:
        env.fail(f"events while locked: {[(hex(r['code']), hex(r['data'])) for r in records]}")
    check_quiet(env, watch, "after rst_por")

    # the block's frames: Delay_Reqs only, numbered from 0 again after the reset
    before, others = delay_req_seqs(master.frames_in[:frames_before])
    after, others_after = delay_req_seqs(master.frames_in[frames_before:])
    results.update(delay_reqs_before=len(before), delay_reqs_after=len(after),
                   first_seq_after=after[:1])
    if others or others_after:
        env.fail(f"frames from the block other than Delay_Req: {(others + others_after)[:4]}")
    if not consecutive(before) or not consecutive(after) or after[:1] != [0]:
        env.fail(f"Delay_Req sequenceIds {before[-3:]} before rst_por and {after[:3]} after, "
                 f"expected consecutive and from 0 after the reset")
    results["link_errors_in_reset"] = errors_in_reset(master.errors, window, timing)
    for error in outside(master.errors, [window])[:5]:
        env.fail(f"link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("por_while_locked", results)
    assert not env.failures, "; ".join(env.failures[:10])


# Release orders at the minimum gap

def host_bound_ptp(peer, seq):
    """A Sync of domain 1, which the block does not handle and passes to the host."""
    msg = ptp.Message(ptp.SYNC, seq, peer.clock_identity, port_number=1, domain=1,
                      log_interval=-14, flags=ptp.FLAG_TWO_STEP)
    return eth.ptp_frame(peer.mac, msg.pack(), True, "l2")


async def wait_link(env, limit):
    start = env.cycles()
    while env.cycles() - start < limit:
        if await env.regs.field("PORT_STATUS", "LINK_UP", 0):
            return env.cycles()
    return None


async def quiet_line(env, peer, sent, cycles=400):
    """Wait until the far end has sent nothing for `cycles` and has nothing queued."""
    for _ in range(200):
        idle_since = sent.times[-1] if sent.times else 0
        if now_fs() - idle_since > cycles * 16_000_000 and not peer.tx.busy() \
                and peer.want_request is None:
            return True
        await env.wait_cycles(128)
    return False


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_por_release_orders(dut):
    """Every release order, the first domain out at the minimum gap after rst_por.

    A host frame waits on s_axis for the first cycle after rst_ref, and the peer sends
    a PTP frame for the host and a Delay_Req as soon as the link is up.
    """
    seed = run_seed() + 2
    rng = random.Random(seed)
    env = Env(dut, role="master", seed=seed, link=lock_link())
    results = dict(seed=seed, orders=[])
    env.attach()
    watch = Watch(env)
    peer = env.far[0]
    sent = SentFrames(peer)

    for number, order in enumerate(itertools.permutations(DOMAINS)):
        name = "-".join(order)
        if peer.connected:
            env.disconnect(0)
        clear_peer(peer)
        peer.want_request = None
        divider = rng.randrange(20)
        first_frame = test_frame(rng, 60, 0, 7000 + number)
        timing = await power_up(env, order, rng, minimum=True, host_frame=first_frame,
                                on_assert=lambda: env.connect(0, divider))
        entry = dict(order=name, divider=divider)
        await after_power_up(env, watch, timing, entry, "power_up")
        window = reset_window(timing)
        ref_cycle = timing["ref_cycle"]
        sent_before = len(sent.times)
        requests_before = len(peer.requests)
        line_before = len(peer.frames_in)

        # the PTP frames as soon as the link carries data
        link_cycle = await wait_link(env, 40_000)
        if link_cycle is None:
            env.fail(f"{name}: link not up 40,000 cycles after the resets")
            results["orders"].append(entry)
            break
        host_ptp = host_bound_ptp(peer, 100 + number)
        peer.send_raw(host_ptp)
        request_seq = peer.req_seq
        peer.req_seq = (peer.req_seq + 1) & 0xFFFF
        peer.send(ptp.Message(ptp.DELAY_REQ, request_seq, peer.clock_identity, port_number=1,
                              log_interval=0x7F, correction=peer.req_correction),
                  tag=("dreq", request_seq))
        second_frame = test_frame(rng, 100, 0, 8000 + number)
        await HostStreams(env, rng).send(second_frame)
        entry["link_up_cycles"] = link_cycle - ref_cycle

        # the port becomes MASTER and serves the peer
        served = await run_until(env, peer, 2, 4, 120_000)
        state = await env.port_state(0)
        if not served or state != PS_MASTER:
            env.fail(f"{name}: port state {state}, {len(peer.responses)} Delay_Resp and "
                     f"{len(peer.follow_ups)} Follow_Up 120,000 cycles after link-up")
        syncs = [m.sequence_id for _, m in peer.messages if m.msg_type == ptp.SYNC]
        entry["first_sync_seq"] = syncs[:1]
        if syncs[:1] != [0]:
            env.fail(f"{name}: first Sync after the reset has sequenceId {syncs[:1]}, expected 0")
        entry["link_errors_in_reset"] = errors_in_reset(peer.errors, window, timing)
        peer.errors[:] = outside(peer.errors, [window])
        entry["t4_worst_ps"] = check_master_messages(env, peer, "l2")
        answered = [r["msg"].sequence_id for r in peer.responses]
        if request_seq in answered or len(set(answered)) != len(answered):
            env.fail(f"{name}: Delay_Resp for {answered}, the early Delay_Req {request_seq} "
                     f"came in LISTENING and each request is answered once at most")

        # exactly once on every path
        if not await quiet_line(env, peer, sent):
            env.fail(f"{name}: the far end never went quiet")
        counters = {reg: await env.regs.read(reg, 0) for reg in
                    ("CNT_HOST_TX_FRAMES", "CNT_TX_DROP_LINK", "CNT_TS_MISMATCH",
                     "CNT_HOST_RX_FRAMES", "CNT_RX_FRAMES")}
        expected = dict(CNT_HOST_TX_FRAMES=2, CNT_TX_DROP_LINK=1, CNT_TS_MISMATCH=0,
                        CNT_HOST_RX_FRAMES=1, CNT_RX_FRAMES=len(sent.times) - sent_before)
        entry.update(counters=counters, delay_reqs_sent=len(peer.requests) - requests_before)
        if counters != expected:
            env.fail(f"{name}: counters {counters}, expected {expected}")
        beats = -(-len(first_frame) // 4)
        entry["first_frame_accepted"] = [c - ref_cycle for c in timing["accepted"][:2]]
        if timing["accepted"][:1] != [ref_cycle + 1] or len(timing["accepted"]) != beats:
            env.fail(f"{name}: host frame beats taken at {entry['first_frame_accepted']} cycles "
                     f"after the reset cycle, {len(timing['accepted'])} of {beats}, expected "
                     f"the first in the first cycle out of reset")
        on_line = [f for _, f in peer.frames_in[line_before:]
                   if f[12:14] == struct.pack(">H", ETHERTYPE_TEST)]
        padded = second_frame + bytes(max(0, 60 - len(second_frame)))
        if on_line != [padded]:
            env.fail(f"{name}: {len(on_line)} host frames on the line, expected only the one "
                     f"sent after link-up, once")
        check_quiet(env, watch, name, host_frames=[host_ptp + bytes(max(0, 60 - len(host_ptp)))])
        records = await drain_events(env)
        entry["events"] = [(hex(r["code"]), hex(r["data"])) for r in records]
        expected_events = {LINK_UP: None}
        if divider:
            expected_events[SLIDE_CHANGE] = divider
        extra = unexpected_events(records, expected_events)
        if extra:
            env.fail(f"{name}: unexpected events {extra}")
        for error in outside(peer.errors, [window])[:3]:
            env.fail(f"{name}: link from the block: {error}")
        results["orders"].append(entry)
        dut._log.info(f"{name}: {entry}")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("por_release_orders", results)
    assert not env.failures, "; ".join(env.failures[:10])

"""The ordinary clock as master or alone: external events, interrupts, host jumps, correctionField."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, Timestamp  # noqa: E402
from test_top import (anchor_clock, check_master_messages, drain_events, lock_link,  # noqa: E402
                      program_port, write_results)
from cycles import apb_write_at, ext_pulse, sample_irq, sampling_cycle  # noqa: E402

IRQ_BITS = ("EVENT", "FAULT", "LOG_OVERFLOW", "STAGE_CHANGE", "EXT_EVENT", "PPS", "TIME_REFUSED")
EXT_OVERFLOW_CODE = 0x42


async def quiet_master(dut, seed):
    """The block alone, free running from reset, no link and no trim."""
    env = Env(dut, role="master", seed=seed, link=lock_link())
    await env.start()
    await anchor_clock(env)
    return env


def irq_word(env, **bits):
    return env.regs.map.compose("IRQ_STATUS", **bits)


async def irq_status(env):
    word = await env.regs.read("IRQ_STATUS")
    return {name: env.regs.map.extract("IRQ_STATUS", name, word) for name in IRQ_BITS}


async def set_time(env, sec, ns):
    """Host set, then anchor the cycle count on a snapshot once it has landed."""
    regs = env.regs
    await regs.write("TOD_SET_NS", ns)
    await regs.write("TOD_SET_SEC_LO", sec & 0xFFFFFFFF)
    await regs.write("TOD_SET_SEC_HI", sec >> 32)
    await regs.write("TOD_CMD", regs.map.compose("TOD_CMD", SET=1))
    await env.wait_cycles(200)
    cycle, ts, epoch = await env.read_tod()
    if ts.frac:
        env.fail(f"snapshot {ts} after a set carries a fraction")
    env.clock.anchor_tod(cycle, ts.sec * NS_PER_SEC + ts.ns)
    return cycle, ts, epoch


def split(total_ns):
    return divmod(total_ns, NS_PER_SEC)


async def read_ext(env):
    regs = env.regs
    status = await regs.read("EXT_STATUS")
    ns = await regs.read("EXT_TS_NS")
    sec = await regs.read("EXT_TS_SEC_LO") | ((await regs.read("EXT_TS_SEC_HI") & 0xFFFF) << 32)
    frac = await regs.read("EXT_TS_FRAC") & 0xFFFF
    valid = regs.map.extract("EXT_STATUS", "VALID", status)
    overflow = regs.map.extract("EXT_STATUS", "OVERFLOW", status)
    return valid, overflow, sec, ns, frac


async def check_stamps(env, expected, what):
    """Pop and compare every held stamp with the expected times of day (ns)."""
    regs = env.regs
    got = []
    for want in expected:
        valid, _, sec, ns, frac = await read_ext(env)
        if ns >= NS_PER_SEC:
            env.fail(f"{what}: EXT_TS_NS reads {ns}, not below 10^9")
        got.append((sec, ns, frac))
        if not valid:
            env.fail(f"{what}: no stamp held, expected {split(want)}")
            break
        if (sec, ns, frac) != (*split(want), 0):
            env.fail(f"{what}: stamp {sec}.{ns:09d}+{frac}, the sampling edge was at "
                     f"{want // NS_PER_SEC}.{want % NS_PER_SEC:09d}")
        await regs.update("CTRL", EXT_POP=1)
    valid, _, _, _, _ = await read_ext(env)
    if valid:
        env.fail(f"{what}: a stamp is still held after popping {len(expected)}")
    return got


async def events_at(env, plan):
    """Raise ext_event_in at (cycle, delay in ps) pairs, return the expected stamps."""
    rises = []
    for cycle, delay_ps in plan:
        rises.append(await ext_pulse(env, cycle, delay_ps))
    await env.wait_cycles(64)
    stamps = []
    for (cycle, delay_ps), rise in zip(plan, rises):
        edge = sampling_cycle(env, rise)
        if edge != cycle + 1:
            raise AssertionError(f"event {delay_ps} ps into cycle {cycle} was sampled by edge "
                                 f"{edge}, the pulse timing is off")
        stamps.append(env.clock.tod_at_cycle(edge))
    return stamps


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_ext_events(dut):
    env = await quiet_master(dut, 51)
    regs = env.regs
    results = {}
    await regs.write("IRQ_STATUS", irq_word(env, EXT_EVENT=1))
    if (await irq_status(env))["EXT_EVENT"]:
        env.fail("IRQ_STATUS.EXT_EVENT set before any external event")

    # one at a time, across the cycle, with the input changed 1 ps after an edge and
    # 1 ps before the next
    delays = [1, 3_700, 8_000, 12_345, 15_999]
    single = []
    for delay in delays:
        start = env.cycles() + 100
        stamps = await events_at(env, [(start, delay)])
        status = await irq_status(env)
        if not status["EXT_EVENT"]:
            env.fail(f"IRQ_STATUS.EXT_EVENT not set after an event {delay} ps into a cycle")
        await regs.write("IRQ_STATUS", irq_word(env, EXT_EVENT=1))
        single += await check_stamps(env, stamps, f"event {delay} ps after an edge")
    results["single"] = [f"{s}.{n:09d}" for s, n, _ in single]

    # four held across a second rollover, a fifth lost
    sec = 1_700_000_123
    await drain_events(env)
    await set_time(env, sec, 999_980_000)
    rollover = env.clock.anchor[0] + (NS_PER_SEC * (sec + 1) - env.clock.anchor[1]) // 16
    if env.clock.tod_at_cycle(rollover) != NS_PER_SEC * (sec + 1):
        raise AssertionError("the rollover cycle is not on the anchored grid")
    plan = [(rollover + k - 1, 5_000) for k in (-3, -1, 1, 3, 5)]
    expected = await events_at(env, plan)
    results["lost_event_ns"] = expected.pop()
    valid, overflow, _, _, _ = await read_ext(env)
    if not (valid and overflow):
        env.fail(f"EXT_STATUS VALID {valid} OVERFLOW {overflow} after five events, expected 1 1")
    got = await check_stamps(env, expected, "stamps across the rollover")
    results["rollover"] = [f"{s}.{n:09d}" for s, n, _ in got]
    _, overflow, _, _, _ = await read_ext(env)
    if not overflow:
        env.fail("EXT_STATUS.OVERFLOW cleared by popping the stamps")
    records = await drain_events(env)
    results["overflow_events"] = [hex(r["code"]) for r in records]
    if EXT_OVERFLOW_CODE not in [r["code"] for r in records]:
        env.fail(f"no external event overflow record (0x42): {results['overflow_events']}")

    # a stamp taken while the overflow flag is still set is kept, the flag stays
    late = await events_at(env, [(env.cycles() + 100, 2_000)])
    _, overflow, _, _, _ = await read_ext(env)
    if not overflow:
        env.fail("EXT_STATUS.OVERFLOW cleared by a new event")
    await check_stamps(env, late, "stamp after an overflow")
    await regs.update("CTRL", EXT_OVF_CLEAR=1)
    _, overflow, _, _, _ = await read_ext(env)
    if overflow:
        env.fail("EXT_STATUS.OVERFLOW still set after CTRL.EXT_OVF_CLEAR")

    # the edge that reads exactly the second
    await set_time(env, sec + 5, 999_980_000)
    rollover = env.clock.anchor[0] + (NS_PER_SEC * (sec + 6) - env.clock.anchor[1]) // 16
    expected = await events_at(env, [(rollover + k - 1, 11_000) for k in (-2, 0, 2)])
    got = await check_stamps(env, expected, "stamps at the second")
    results["at_second"] = [f"{s}.{n:09d}" for s, n, _ in got]
    if got and got[1][:2] != (sec + 6, 0):
        env.fail(f"the event sampled at the second reads {got[1]}")
    _, overflow, _, _, _ = await read_ext(env)
    if overflow:
        env.fail("EXT_STATUS.OVERFLOW set by three events")

    # with a rate trim every edge carries a fraction, and the stamp must keep it
    trim = 4_660
    await regs.write("TRIM", trim)
    await env.commit()
    cycle, ts, _ = await env.read_tod()
    base = ts.to_subns()
    plan = [(cycle + 200 + 40 * k, delay) for k, delay in enumerate((1, 6_500, 15_999))]
    rises = [await ext_pulse(env, c, d) for c, d in plan]
    await env.wait_cycles(64)
    trimmed = []
    for rise in rises:
        edge = sampling_cycle(env, rise)
        want = Timestamp.from_subns(base + (edge - cycle) * ((16 << 16) + trim))
        valid, _, sec, ns, frac = await read_ext(env)
        trimmed.append(f"{sec}.{ns:09d}+{frac}")
        if not valid or (sec, ns, frac) != (want.sec, want.ns, want.frac):
            env.fail(f"with TRIM {trim}: stamp {sec}.{ns:09d}+{frac}/65536, the sampling edge "
                     f"was at {want}")
        await regs.update("CTRL", EXT_POP=1)
    results["trimmed"] = trimmed
    write_results("oc_ext_events", results)
    assert not env.failures, "; ".join(env.failures[:10])


async def check_line(env, mask, what, tries=4):
    """irq against IRQ_STATUS and IRQ_MASK at a quiet moment."""
    await env.regs.write("IRQ_MASK", mask)
    for _ in range(tries):
        status = await env.regs.read("IRQ_STATUS")
        await env.wait_cycles(8)
        line = int(env.dut.irq.value)
        again = await env.regs.read("IRQ_STATUS")
        if status != again:
            continue
        want = int(bool(status & mask))
        if line != want:
            env.fail(f"{what}: irq {line} with IRQ_STATUS {status:#04x} and IRQ_MASK {mask:#04x}")
        return line
    env.fail(f"{what}: IRQ_STATUS changed in each of {tries} reads, so irq was never checked")
    return None


async def away_from_pps(env, margin=400):
    """Wait until the next PPS tick is at least `margin` cycles away and the last as far back."""
    period = env.parameters["PPS_PERIOD_NS"] // 16
    while True:
        phase = env.clock.tod_at_cycle(env.cycles()) // 16 % period
        if margin < phase < period - margin - 200:
            return
        await env.wait_cycles(margin)


async def class_check(env, name, results):
    """The bit is set, drives irq alone through its mask only, and clears by W1C."""
    regs = env.regs
    bit = irq_word(env, **{name: 1})
    everything = (1 << len(IRQ_BITS)) - 1
    status = await irq_status(env)
    results[name] = dict(set=status[name])
    if not status[name]:
        env.fail(f"IRQ_STATUS.{name} not set by its condition")
        return
    await away_from_pps(env)
    # other bits are cleared first so the line shows this one alone
    await regs.write("IRQ_STATUS", everything & ~bit)
    results[name]["line_masked_in"] = await check_line(env, bit, f"{name} masked in")
    results[name]["line_masked_out"] = await check_line(env, everything & ~bit, f"{name} masked out")
    await regs.write("IRQ_MASK", bit)
    await regs.write("IRQ_STATUS", bit)
    await env.wait_cycles(8)
    after = await irq_status(env)
    if after[name] or (name != "PPS" and int(env.dut.irq.value)):
        env.fail(f"IRQ_STATUS.{name} {after[name]}, irq {int(env.dut.irq.value)} after its W1C")
    await regs.write("IRQ_MASK", 0)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_oc_irq_classes(dut):
    env = await quiet_master(dut, 52)
    regs = env.regs
    results = {}
    await env.wait_cycles(64)
    reset_mask = await regs.read("IRQ_MASK")
    if reset_mask != 0 or int(dut.irq.value):
        env.fail(f"IRQ_MASK {reset_mask:#x}, irq {int(dut.irq.value)} after reset")
    await drain_events(env)
    await regs.write("IRQ_STATUS", (1 << len(IRQ_BITS)) - 1)

    # PPS
    await env.wait_cycles(env.parameters["PPS_PERIOD_NS"] // 16 + 16)
    await class_check(env, "PPS", results)

    # external event
    await events_at(env, [(env.cycles() + 64, 4_000)])
    await class_check(env, "EXT_EVENT", results)
    await regs.update("CTRL", EXT_POP=1)

    # an informational record alone: link-up of the port
    await drain_events(env)
    await regs.write("IRQ_STATUS", irq_word(env, EVENT=1, FAULT=1))
    env.connect(0)
    for _ in range(200):
        await env.wait_cycles(512)
        if await regs.field("PORT_STATUS", "LINK_UP", 0):
            break
    await env.wait_cycles(256)
    records = await drain_events(env)
    results["link_events"] = [hex(r["code"]) for r in records]
    status = await irq_status(env)
    faults = [r for r in records if r["code"] < 0x80]
    if not records:
        env.fail("no event record at link-up")
    if status["FAULT"] != int(bool(faults)):
        env.fail(f"IRQ_STATUS.FAULT {status['FAULT']} with records {results['link_events']}")
    await class_check(env, "EVENT", results)

    # a fault record: an external event lost on a full stamp FIFO
    await regs.write("IRQ_STATUS", irq_word(env, EVENT=1, FAULT=1))
    base = env.cycles() + 64
    await events_at(env, [(base + 2 * k, 6_000) for k in range(4)])
    await ext_pulse(env, env.cycles() + 8, 6_000)
    await env.wait_cycles(128)
    records = await drain_events(env)
    if EXT_OVERFLOW_CODE not in [r["code"] for r in records]:
        env.fail(f"no 0x42 record for a lost external event: {[hex(r['code']) for r in records]}")
    await class_check(env, "FAULT", results)

    # a full log: every lost event after an overflow clear is a new fault record
    await regs.update("CTRL", CNT_CLEAR=1)
    for _ in range(40):
        await ext_pulse(env, env.cycles() + 4, 6_000)
        await env.wait_cycles(80)
        await regs.update("CTRL", EXT_OVF_CLEAR=1)
    await env.wait_cycles(64)
    level = await regs.field("EVT_STATUS", "LEVEL")
    log_overflow = await regs.field("EVT_STATUS", "OVERFLOW")
    dropped = await regs.read("CNT_EVT_DROP")
    results["full_log"] = dict(level=level, overflow=log_overflow, dropped=dropped)
    if level != 32 or not log_overflow or not dropped:
        env.fail(f"after 40 fault records: EVT_STATUS LEVEL {level}, OVERFLOW {log_overflow}, "
                 f"CNT_EVT_DROP {dropped}")
    await class_check(env, "LOG_OVERFLOW", results)
    await drain_events(env)
    for n in range(4):
        await regs.update("CTRL", EXT_POP=1)
    await regs.update("CTRL", CNT_CLEAR=1, EXT_OVF_CLEAR=1)
    if await regs.field("EVT_STATUS", "OVERFLOW"):
        env.fail("EVT_STATUS.OVERFLOW still set after CTRL.CNT_CLEAR")
    write_results("oc_irq_classes", results)
    assert not env.failures, "; ".join(env.failures[:10])


async def w1c_sweep(env, name, offsets, make_event, same_cycle=None):
    """W1C of one bit with its access cycle swept around the cycle of a new event.

    The latency from the write to the clear and from the event to the bit is not
    specified, so both are measured on irq in the trials far from the event. With
    them known, the trial whose clear lands in the event's own cycle must leave the
    bit set, as must every later event.
    """
    regs = env.regs
    bit = irq_word(env, **{name: 1})
    trials = []
    for offset in offsets:
        await away_from_pps(env, 600)
        await regs.write("IRQ_MASK", bit)
        event_cycle, arm = await make_event(env)
        access = event_cycle + offset
        trace = {}
        sampler = cocotb.start_soon(sample_irq(env, min(access, event_cycle) - 6,
                                               max(access, event_cycle) + 16, trace))
        arm_task = cocotb.start_soon(arm())
        await apb_write_at(env, "IRQ_STATUS", bit, access)
        await sampler
        await arm_task
        await env.wait_cycles(16)
        kept = (await irq_status(env))[name]
        trials.append(dict(offset=offset, event=event_cycle, access=access, kept=kept,
                           trace=[trace[c] for c in sorted(trace)], first=min(trace)))
        await regs.write("IRQ_STATUS", bit)
    # the clear seen alone (event well after) and the event seen alone (clear well before)
    early = [t for t in trials if t["offset"] <= -8]
    late = [t for t in trials if t["offset"] >= 8]
    clear_lat, set_lat = set(), set()
    for t in late + early:
        trace, first = t["trace"], t["first"]
        falls = [first + i for i in range(1, len(trace)) if trace[i - 1] and not trace[i]]
        falls = [c for c in falls if c > t["access"]]
        if falls:
            clear_lat.add(falls[0] - t["access"])
    for t in early:
        trace, first = t["trace"], t["first"]
        rises = [first + i for i in range(1, len(trace)) if trace[i] and not trace[i - 1]]
        rises = [c for c in rises if c >= t["event"]]
        if rises:
            set_lat.add(rises[0] - t["event"])
    result = dict(clear_latency=sorted(clear_lat), set_latency=sorted(set_lat),
                  trials=[(t["offset"], t["kept"]) for t in trials])
    if len(clear_lat) != 1 or len(set_lat) != 1:
        env.fail(f"{name}: irq shows no single latency, clear {sorted(clear_lat)}, "
                 f"set {sorted(set_lat)}")
        return result
    same = set_lat.pop() - clear_lat.pop()
    result["same_cycle_offset"] = same
    if same_cycle is not None and same != same_cycle:
        env.fail(f"{name}: the clear meets the event {same} cycles after its access, "
                 f"expected {same_cycle}")
    if same not in [t["offset"] for t in trials]:
        env.fail(f"{name}: the sweep never put the clear in the event's cycle (offset {same})")
    for t in trials:
        want = int(t["offset"] <= same)
        if t["kept"] != want:
            env.fail(f"{name}: W1C {t['offset']} cycles from the event "
                     f"({'the same cycle' if t['offset'] == same else 'not the same cycle'}) "
                     f"left the bit at {t['kept']}, expected {want}")
    return result


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_oc_irq_w1c_same_cycle(dut):
    env = await quiet_master(dut, 53)
    period = env.parameters["PPS_PERIOD_NS"] // 16
    offsets = [-10, -8] + list(range(-5, 6)) + [8, 10]

    async def next_pps(env):
        now = env.cycles() + 300
        tick = now + (-env.clock.tod_at_cycle(now) // 16) % period

        async def nothing():
            pass
        return tick, nothing

    async def ext_event(env):
        # one stamp held at a time, so the FIFO never fills
        await env.regs.update("CTRL", EXT_POP=1)
        sampled = env.cycles() + 300

        async def arm():
            await ext_pulse(env, sampled - 1, 9_000)
        return sampled, arm

    # the strobe acts in the access phase and the tick sets the bit in its own cycle,
    # so for PPS the two meet when the access is the tick's cycle
    results = dict(pps=await w1c_sweep(env, "PPS", offsets, next_pps, same_cycle=0))
    seen = [env.clock.cycle_of(t) for t in env.pps_times if t >= env.clock.edges[0]]
    results["ext_event"] = await w1c_sweep(env, "EXT_EVENT", offsets, ext_event)
    results["pps_edges_checked"] = len(seen)
    for cycle in seen:
        if env.clock.tod_at_cycle(cycle) % env.parameters["PPS_PERIOD_NS"]:
            env.fail(f"pps_out rose at cycle {cycle}, off the period grid, so the PPS trials "
                     f"were timed wrongly")
            break
    write_results("oc_irq_w1c_same_cycle", results)
    assert not env.failures, "; ".join(env.failures[:10])


class Jumps:
    """Host sets and steps against the anchored count of clk_ref cycles."""

    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.latencies = set()
        self.log = []
        self.epoch = None

    async def operands(self, set_ns=None, step_ns=None):
        regs = self.regs
        if set_ns is not None:
            sec, ns = split(set_ns)
            await regs.write("TOD_SET_NS", ns)
            await regs.write("TOD_SET_SEC_LO", sec & 0xFFFFFFFF)
            await regs.write("TOD_SET_SEC_HI", sec >> 32)
        if step_ns is not None:
            await regs.write("TOD_STEP_LO", step_ns & 0xFFFFFFFF)
            await regs.write("TOD_STEP_HI", (step_ns >> 32) & 0xFFFFFFFF)

    async def command(self, set_=0, step=0):
        await self.regs.write("TOD_CMD", self.regs.map.compose("TOD_CMD", SET=set_, STEP=step))
        return self.env.apb.access_cycle

    def now_ns(self):
        return self.env.clock.tod_at_cycle(self.env.cycles())

    async def observe(self, what, refused, moved_ns=0, set_ns=None, set_access=None,
                      valid=True):
        """After the jumps have landed: time, epoch, TIME_VALID, TIME_REFUSED and irq."""
        env = self.env
        await env.wait_cycles(120)
        cycle, ts, epoch = await env.read_tod()
        got = ts.sec * NS_PER_SEC + ts.ns
        status = await env.status()
        irq_bits = await irq_status(env)
        mask = await self.regs.read("IRQ_MASK")
        line = int(env.dut.irq.value)
        entry = dict(case=what, refused_bit=irq_bits["TIME_REFUSED"], irq=line,
                     epoch_step=(epoch - self.epoch) % 16 if self.epoch is not None else None)
        if set_ns is not None:
            # a set is the time of the cycle after its request, and the command pulse
            # reaches the time of day in the TOD_CMD access cycle itself
            offset = got - set_ns
            request = cycle - 1 - offset // 16
            latency = request - set_access
            entry["set_latency"] = latency
            if offset % 16 or ts.frac or latency != 0:
                env.fail(f"{what}: snapshot {ts} at cycle {cycle} is not the set value "
                         f"{split(set_ns)} run on from a request in the TOD_CMD access "
                         f"cycle {set_access}")
            else:
                self.latencies.add(latency)
        else:
            expected = env.clock.tod_at_cycle(cycle) + moved_ns
            if got != expected or ts.frac:
                env.fail(f"{what}: snapshot {ts}, expected {split(expected)} "
                         f"({moved_ns} ns from the running time)")
        jumps = 0 if (set_ns is None and moved_ns == 0) else 1
        if self.epoch is not None and (epoch - self.epoch) % 16 != jumps:
            env.fail(f"{what}: epoch moved by {(epoch - self.epoch) % 16}, expected {jumps}")
        if status["TIME_VALID"] != int(valid):
            env.fail(f"{what}: TIME_VALID {status['TIME_VALID']}")
        if irq_bits["TIME_REFUSED"] != int(refused):
            env.fail(f"{what}: IRQ_STATUS.TIME_REFUSED {irq_bits['TIME_REFUSED']}, the request "
                     f"must be {'refused' if refused else 'accepted'}")
        want_line = int(bool(await self.regs.read("IRQ_STATUS") & mask))
        if line != want_line:
            env.fail(f"{what}: irq {line} with IRQ_MASK {mask:#x}")
        if irq_bits["TIME_REFUSED"]:
            await self.regs.write("IRQ_STATUS", irq_word(env, TIME_REFUSED=1))
            await env.wait_cycles(4)
            if (await irq_status(env))["TIME_REFUSED"] or int(env.dut.irq.value):
                env.fail(f"{what}: TIME_REFUSED or irq still set after its W1C")
        env.clock.anchor_tod(cycle, got)
        self.epoch = epoch
        self.log.append(entry)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_time_refused(dut):
    env = await quiet_master(dut, 54)
    regs = env.regs
    jumps = Jumps(env)
    await regs.write("IRQ_STATUS", (1 << len(IRQ_BITS)) - 1)
    await regs.write("IRQ_MASK", irq_word(env, TIME_REFUSED=1))
    _, _, jumps.epoch = await env.read_tod()
    step = 1_000_000

    # accepted
    target = 1_700_000_000 * NS_PER_SEC + 500_000_000
    await jumps.operands(set_ns=target)
    access = await jumps.command(set_=1)
    await jumps.observe("set while time is not valid", False, set_ns=target, set_access=access)
    await jumps.operands(step_ns=step)
    await jumps.command(step=1)
    await jumps.observe("forward step while valid", False, moved_ns=step)
    target = (jumps.now_ns() + NS_PER_SEC) // 16 * 16
    await jumps.operands(set_ns=target)
    access = await jumps.command(set_=1)
    await jumps.observe("forward set while valid", False, set_ns=target, set_access=access)

    # backward while valid
    await jumps.operands(set_ns=(jumps.now_ns() - NS_PER_SEC) // 16 * 16)
    await jumps.command(set_=1)
    await jumps.observe("backward set while valid", True)
    await jumps.operands(step_ns=-step)
    await jumps.command(step=1)
    await jumps.observe("backward step while valid", True)

    # set and step in one write: the set is applied, the step refused
    target = (jumps.now_ns() + 2 * NS_PER_SEC) // 16 * 16
    await jumps.operands(set_ns=target, step_ns=500_000)
    access = await jumps.command(set_=1, step=1)
    await jumps.observe("set and step in one TOD_CMD write", True, set_ns=target,
                        set_access=access)

    # a second request while the first has not landed
    await jumps.operands(step_ns=step)
    await jumps.command(step=1)
    await jumps.command(step=1)
    await jumps.observe("step while a step is in flight", True, moved_ns=step)
    await jumps.operands(set_ns=(jumps.now_ns() + 3 * NS_PER_SEC) // 16 * 16, step_ns=step)
    await jumps.command(step=1)
    await jumps.command(set_=1)
    await jumps.observe("set while a step is in flight", True, moved_ns=step)
    target = (jumps.now_ns() + 4 * NS_PER_SEC) // 16 * 16
    await jumps.operands(set_ns=target)
    access = await jumps.command(set_=1)
    await jumps.command(step=1)
    await jumps.observe("step while a set is in flight", True, set_ns=target, set_access=access)

    # backward is accepted once time is invalidated
    await regs.update("CTRL", TIME_INVALIDATE=1)
    await jumps.operands(step_ns=-step)
    await jumps.command(step=1)
    await jumps.observe("backward step after TIME_INVALIDATE", False, moved_ns=-step, valid=False)
    target = (jumps.now_ns() - NS_PER_SEC) // 16 * 16
    await jumps.operands(set_ns=target)
    access = await jumps.command(set_=1)
    await jumps.observe("backward set while not valid", False, set_ns=target, set_access=access)

    # masked out, the bit is set and the line stays low
    await regs.write("IRQ_MASK", 0)
    await jumps.operands(step_ns=-step)
    await jumps.command(step=1)
    await jumps.observe("backward step with the bit masked out", True)

    write_results("oc_time_refused", dict(cases=jumps.log, set_latency=sorted(jumps.latencies)))
    assert not env.failures, "; ".join(env.failures[:12])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_oc_master_negative_correction(dut):
    """Delay_Req correctionFields of about -10.5 ns come back in the Delay_Resp, across a
    wrap of the requests' sequenceId."""
    env = Env(dut, role="master", seed=55, link=lock_link())
    peer = env.far[0]
    peer.req_correction = -round(10.5 * FRAC) - 1_234
    peer.req_seq = 0xFFFC
    await env.start()
    await program_port(env)
    await env.commit()
    await anchor_clock(env)
    env.connect(0)
    start = env.cycles()
    while len(peer.responses) < 8 or len(peer.follow_ups) < 4:
        if env.cycles() - start > 200_000:
            raise AssertionError(f"{len(peer.responses)} Delay_Resp messages in 200,000 cycles")
        await env.wait_cycles(2048)
    worst = check_master_messages(env, peer, "l2")
    fractions = []
    for entry in peer.responses:
        msg, request = entry["msg"], entry["request"]
        if request is None:
            continue
        # the Delay_Resp carries the request's correctionField minus the fraction of t4
        fraction = request["correction"] - msg.correction
        fractions.append(fraction)
        if not 0 <= fraction < FRAC:
            env.fail(f"Delay_Resp seq {msg.sequence_id}: correctionField {msg.correction}, the "
                     f"Delay_Req carried {request['correction']}")
    answered = [entry["msg"].sequence_id for entry in peer.responses]
    if not {0xFFFF, 0} <= set(answered):
        env.fail(f"Delay_Resp sequenceIds {answered} do not cross the wrap")
    write_results("oc_master_negative_correction",
                  dict(request_correction=peer.req_correction, responses=len(peer.responses),
                       sequence_ids=answered, t4_fractions=fractions, t4_worst_ps=worst))
    assert not env.failures, "; ".join(env.failures[:8])

"""Cold starts of the ordinary clock over word-divider phases and initial offsets."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, EPOCH_FS, PS_SLAVE, STAGES, STAGE_HOLDOVER, STAGE_LOCKED  # noqa: E402
from sqmodel.link import CYCLE_FS, FS_PER_NS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402
from test_top import drain_events, lock_link, program_port, write_results  # noqa: E402

STAGE_FREE_RUN = 0
STAGE_TIME_ACQUIRE = 3
STAGE_TIMEOUT = 0x78
LOCK_LOST = 0x79
POLL = 1024

# (divider phase, master grid phase in ps at link-up, fiber slave to master in ns)
CASES = [(0, 0, 487.3), (5, 2_700, 487.3), (9, 5_300, 487.3), (13, 8_000, 487.3),
         (17, 10_700, 487.3), (2, 13_300, 487.3), (11, 6_100, 10_000.0)]


def grid_phase_ps(env, count=1024):
    """Mean phase of the latest clk_ref edges against the master's 16 ns grid."""
    last = len(env.clock.edges)
    errors = env.edge_errors_ps(max(0, last - count), last)
    return sum(errors) / len(errors) if errors else None


async def cold_start(dut, divider, phase_ps, fiber_ns, seed, one_pass=False):
    """Reset, link-up and acquisition. With one_pass, a lock loss record also fails."""
    name = f"oc_cold_start_d{divider}_p{phase_ps}" + ("_one_pass" if one_pass else "")
    link = lock_link()
    link.fiber_sm_subns = round(fiber_ns * FRAC)
    env = Env(dut, role="slave", seed=seed, link=link)
    await env.start()
    regs = env.regs
    env.dac_range = dict(main=(0x2000, 0xE000), helper=(0x2000, 0xE000))
    await program_port(env)
    await regs.update("MAIN_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await regs.update("HELPER_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.commit()
    timeouts = {n: await regs.read(n) for n in ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")}
    bound = sum(timeouts.values())
    stage_bit = regs.map.compose("IRQ_STATUS", STAGE_CHANGE=1)
    await regs.write("IRQ_STATUS", 0x7F)
    await regs.write("IRQ_MASK", stage_bit)
    await drain_events(env)
    await env.wait_cycles(16)
    if int(dut.irq.value) or (await env.status())["STAGE"] != STAGE_FREE_RUN:
        env.fail("irq high or stage not FREE_RUN before the link is up")

    # put the master's grid phase_ps past the block's latest clk_ref edge
    master = env.far[0]
    edge = env.clock.edges[-1]
    epoch = EPOCH_FS - (EPOCH_FS + edge) % CYCLE_FS + phase_ps * 1000
    master.epoch_fs = epoch
    env.master_epoch_fs = epoch
    env.connect(0, divider)
    start = env.cycles()

    history, records = [], []
    acquire_from = None
    last_free = start
    locked_at = None
    time_acquire_phase = None
    stage_irq = dict(seen=None, cleared=False)
    failure = None
    first_error_ns = None
    while env.cycles() - start < 60_000 + bound:
        await env.wait_cycles(POLL)
        status = await env.status()
        stage = status["STAGE"]
        state = await env.port_state(0)
        read_cycle, tod, _ = await env.read_tod()
        if env.tod_reads[-1][2] and first_error_ns is None:
            master_ns = (env.master_epoch_fs + await env.edge_time(read_cycle)) / FS_PER_NS
            first_error_ns = tod.sec * NS_PER_SEC + tod.ns - master_ns
        records += await drain_events(env)
        cycle = env.cycles()
        if not history or history[-1][1] != stage:
            history.append((cycle, stage))
        if stage == STAGE_FREE_RUN and acquire_from is None:
            last_free = cycle
        if stage != STAGE_FREE_RUN and acquire_from is None:
            acquire_from = last_free
        if stage == STAGE_TIME_ACQUIRE and time_acquire_phase is None:
            time_acquire_phase = grid_phase_ps(env)
        if stage != STAGE_FREE_RUN and stage_irq["seen"] is None:
            bits = await regs.read("IRQ_STATUS")
            stage_irq["seen"] = (regs.map.extract("IRQ_STATUS", "STAGE_CHANGE", bits),
                                 int(dut.irq.value))
            if stage != STAGE_LOCKED:
                await regs.write("IRQ_STATUS", stage_bit)
                stage_irq["cleared"] = True
        stages = [s for _, s in history]
        if STAGE_TIMEOUT in [r["code"] for r in records]:
            failure = "stage timeout logged"
            break
        if one_pass and LOCK_LOST in [r["code"] for r in records]:
            lost = [hex(r["data"]) for r in records if r["code"] == LOCK_LOST]
            failure = f"lock lost (0x79, data {lost}) during the cold start"
            break
        if any(b < a for a, b in zip(stages, stages[1:])) or STAGE_HOLDOVER in stages:
            failure = "the sequencer went back a stage"
            break
        if stage == STAGE_LOCKED and state == PS_SLAVE and status["TIME_VALID"]:
            locked_at = cycle
            break

    stages = [STAGES.get(s, s) for _, s in history]
    results = dict(divider=divider, phase_ps=phase_ps, fiber_ns=fiber_ns, timeouts=timeouts,
                   stage_history=[(c - start, STAGES.get(s, s)) for c, s in history],
                   events=[(hex(r["code"]), hex(r["data"])) for r in records],
                   first_valid_error_ns=first_error_ns,
                   grid_phase_at_time_acquire_ps=time_acquire_phase,
                   lock_from_link_up=None if locked_at is None else locked_at - start,
                   lock_from_acquisition=None if locked_at is None or acquire_from is None
                   else locked_at - acquire_from,
                   cycles_per_second=env.cycles_per_second())
    # the long fiber must leave microseconds for the servo to step out
    if fiber_ns > 1000 and (first_error_ns is None or first_error_ns > -fiber_ns / 2):
        env.fail(f"first valid time {first_error_ns} ns from the master, the coarse set should "
                 f"leave about the {fiber_ns} ns of fiber")
    if failure:
        timeouts_logged = [r["data"] for r in records if r["code"] == STAGE_TIMEOUT]
        env.fail(f"{failure}: stages {stages}, stage timeouts in stages "
                 f"{[STAGES.get(d & 7, d) for d in timeouts_logged]}, grid phase at "
                 f"TIME_ACQUIRE {time_acquire_phase} ps")
    elif locked_at is None:
        env.fail(f"no LOCKED and SLAVE within {60_000 + bound} cycles of link-up: {stages}")
    else:
        if results["lock_from_acquisition"] > bound + POLL:
            env.fail(f"LOCKED {results['lock_from_acquisition']} cycles after acquisition "
                     f"began, the stage timeouts add up to {bound}")
        results["grid_phase_at_lock_ps"] = grid_phase_ps(env)
        lock_thr_ps = await regs.read("TIME_LOCK_THR") * 1000 / FRAC
        if abs(results["grid_phase_at_lock_ps"]) > lock_thr_ps:
            env.fail(f"clk_ref sits {results['grid_phase_at_lock_ps']:.0f} ps off the master's "
                     f"grid at LOCKED, more than TIME_LOCK_THR")
        slide = await regs.field("PORT_STATUS", "BITSLIDE", 0)
        results["bitslide"] = slide
        if slide != divider:
            env.fail(f"BITSLIDE {slide}, the divider needs {divider}")
        bits = await regs.read("IRQ_STATUS")
        results["stage_change_after_w1c"] = regs.map.extract("IRQ_STATUS", "STAGE_CHANGE", bits)
        if stage_irq["cleared"] and not results["stage_change_after_w1c"]:
            env.fail("IRQ_STATUS.STAGE_CHANGE not set again by the stage changes after its W1C")
    results["stage_irq_first_change"] = stage_irq["seen"]
    if stage_irq["seen"] is not None and stage_irq["seen"] != (1, 1):
        env.fail(f"after the first stage change IRQ_STATUS.STAGE_CHANGE and irq read "
                 f"{stage_irq['seen']}")
    write_results(name, results)
    dut._log.info(f"{name}: {results['stage_history']}, grid phase at TIME_ACQUIRE "
                  f"{time_acquire_phase} ps, lock {results['lock_from_link_up']}")
    assert not env.failures, "; ".join(env.failures[:8])


def make_case(divider, phase_ps, fiber_ns, seed):
    async def case(dut):
        await cold_start(dut, divider, phase_ps, fiber_ns, seed)
    name = f"test_oc_cold_start_d{divider}_p{phase_ps}" + ("_long_fiber" if fiber_ns > 1000 else "")
    case.__name__ = case.__qualname__ = name
    return name, cocotb.test(timeout_time=40, timeout_unit="ms")(case)


for number, (divider, phase_ps, fiber_ns) in enumerate(CASES):
    test_name, test = make_case(divider, phase_ps, fiber_ns, 60 + number)
    globals()[test_name] = test
del test_name, test


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_oc_cold_start_one_pass(dut):
    """The first cold start case again, failing on any fall-back of the sequencer."""
    divider, phase_ps, fiber_ns = CASES[0]
    await cold_start(dut, divider, phase_ps, fiber_ns, 60, one_pass=True)

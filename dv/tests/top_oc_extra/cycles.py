"""Cycle-exact stimulus and sampling on clk_ref for the top-level tests."""

from bisect import bisect_right

from cocotb.triggers import ReadOnly, RisingEdge, Timer

from env import now_fs


async def current_cycle(env):
    """Number of the clk_ref cycle in progress, read after its starting edge."""
    await RisingEdge(env.dut.clk_ref)
    await ReadOnly()
    return int(env.dut.u_loop.u_plant.ref_cycles.value) - 1


async def reach_cycle(env, cycle):
    """Return inside cycle `cycle`, just after its starting edge (read-only phase)."""
    if cycle - env.cycles() > 64:
        await env.wait_cycles(cycle - env.cycles() - 32)
    while True:
        now = await current_cycle(env)
        if now == cycle:
            return now_fs()
        if now > cycle:
            raise AssertionError(f"cycle {cycle} already past (now {now})")


async def apb_write_at(env, register, value, access_cycle):
    """APB write whose access phase is exactly clk_ref cycle `access_cycle`."""
    dut = env.dut
    addr = env.regs.map.address(register)
    async with env.apb.lock:
        await reach_cycle(env, access_cycle - 1)
        await Timer(2, "ns")
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = value
        await RisingEdge(dut.clk_ref)
        await Timer(2, "ns")
        dut.s_apb_penable.value = 1
        await ReadOnly()
        if int(dut.u_loop.u_plant.ref_cycles.value) - 1 != access_cycle:
            raise AssertionError(f"APB access missed cycle {access_cycle}")
        if dut.s_apb_pready.value != 1:
            raise AssertionError("APB access without pready")
        await RisingEdge(dut.clk_ref)
        await Timer(2, "ns")
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0


async def sample_irq(env, first, last, trace):
    """Fill trace[cycle] with the irq level seen in every cycle from first to last."""
    await reach_cycle(env, first - 1)
    while True:
        cycle = await current_cycle(env)
        trace[cycle] = int(env.dut.irq.value)
        if cycle >= last:
            return


def sampling_cycle(env, t_fs):
    """The clk_ref edge (cycle number) that first samples a level changed at t_fs."""
    edges = env.clock.edges
    n = bisect_right(edges, t_fs)
    if n >= len(edges):
        raise KeyError(f"no clk_ref edge recorded after {t_fs} fs yet")
    if edges[n - 1] == t_fs:
        raise ValueError(f"change at {t_fs} fs coincides with a clk_ref edge")
    return env.clock.base() + n


async def ext_pulse(env, cycle, delay_ps, high_cycles=1):
    """Raise ext_event_in delay_ps after the edge that starts `cycle`, for high_cycles edges.

    Returns the simulation time of the rising edge of the input.
    """
    dut = env.dut
    await reach_cycle(env, cycle)
    await Timer(delay_ps, "ps")
    dut.ext_event_in.value = 1
    rise = now_fs()
    for _ in range(high_cycles):
        await RisingEdge(dut.clk_ref)
    await Timer(delay_ps, "ps")
    dut.ext_event_in.value = 0
    return rise

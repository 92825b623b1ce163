"""Port selection: the recovery port's link drops inside a run and its eligibility falls before the run ends."""

import cocotb

from test_portsel import Bench, simple_master
from test_run import drop_slave_link, slave_on


@cocotb.test()
async def link_drop_in_run_ineligible(dut):
    """The link of the SLAVE port drops early and late in a run, and its eligibility falls two cycles
    later, as a qualified port's ESMC unit drops it. The port must stay the recovery port until the run has
    been applied (it is one in the cycle its eligibility falls), then go to FAULTY without passing through
    PASSIVE, because FAULTY comes first among the rules between runs, and report one master loss with the
    link-down cause, as a link drop of a SLAVE port does."""
    ports = int(dut.NUM_PORTS.value)
    run_steps = 14 if ports > 1 else 11
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x7100, priority1=100)
    failures = []
    for step in (1, run_steps - 4):
        await slave_on(bench, master)
        _, problems, trace = await drop_slave_link(bench, step, falls=True)
        assert trace[1] == (2, "SLAVE", 1), f"step {step}: not the recovery port when its eligibility falls"
        failures += problems
    assert not failures, "\n".join(failures)


@cocotb.test()
async def disable_in_run_ineligible(dut):
    """As link_drop_in_run_ineligible, with the SLAVE port disabled instead of losing its link. The port
    must go to DISABLED without passing through PASSIVE and report one master loss with the disabled cause,
    because DISABLED comes first among the rules between runs."""
    ports = int(dut.NUM_PORTS.value)
    run_steps = 14 if ports > 1 else 11
    bench = Bench(dut, ports)
    await bench.start()
    master = simple_master(0, 0x7100, priority1=100)
    failures = []
    for step in (None, 1, run_steps - 4):
        await slave_on(bench, master)
        _, problems, trace = await drop_slave_link(bench, step, falls=True, disable=True)
        if step is not None:
            assert trace[1] == (2, "SLAVE", 1), f"step {step}: not the recovery port when its eligibility falls"
        failures += problems
    assert not failures, "\n".join(failures)

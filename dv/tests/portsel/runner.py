"""Port selection tests."""

PORT_SEL = [
    "rtl/ctrl/sq_port_sel_compare.v",
    "rtl/ctrl/sq_port_sel_table.v",
    "rtl/ctrl/sq_port_sel_run.v",
    "rtl/ctrl/sq_port_sel.v",
    "rtl/sva/sq_port_sel_checker.sv",
    "rtl/sva/sq_port_sel_run_checker.sv",
    "rtl/sva/sq_port_sel_table_checker.sv",
]

TESTS = [
    dict(name="portsel_compare", toplevel="sq_port_sel_compare",
         sources=["rtl/ctrl/sq_port_sel_compare.v"], test_module="test_compare"),
]
TESTS += [
    dict(name="portsel_bc", toplevel="sq_port_sel", sources=PORT_SEL, test_module="test_portsel,test_failover,test_eligible",
         parameters={"NUM_PORTS": 2}),
    dict(name="portsel_oc", toplevel="sq_port_sel", sources=PORT_SEL, test_module="test_portsel,test_eligible",
         parameters={"NUM_PORTS": 1}),
]
TESTS += [
    dict(name="portsel_run_bc", toplevel="sq_port_sel", sources=PORT_SEL, test_module="test_run",
         parameters={"NUM_PORTS": 2}),
    dict(name="portsel_run_oc", toplevel="sq_port_sel", sources=PORT_SEL, test_module="test_run",
         parameters={"NUM_PORTS": 1}),
]
# the recovery port's link drops inside a run and its eligibility falls before the run ends
TESTS += [
    dict(name=f"portsel_run_eligible_{kind}", toplevel="sq_port_sel", sources=PORT_SEL,
         test_module="test_run_eligible", parameters={"NUM_PORTS": ports})
    for kind, ports in (("bc", 2), ("oc", 1))
]
# transparent mode, mode changes and a link that drops inside a run, in the two-port build
TESTS += [
    dict(name="portsel_transparent_bc", toplevel="sq_port_sel", sources=PORT_SEL, test_module="test_transparent",
         parameters={"NUM_PORTS": 2}),
]
# the datasets against the configuration of the same cycle, across commits, failover and master change
TESTS += [
    dict(name=f"portsel_dataset_{kind}", toplevel="sq_port_sel", sources=PORT_SEL,
         test_module="test_dataset", parameters={"NUM_PORTS": ports})
    for kind, ports in (("bc", 2), ("oc", 1))
]

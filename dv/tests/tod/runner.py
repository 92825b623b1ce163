"""Time of day tests: the test build (64,000 ns PPS) and the product PPS period."""

RTL = ["rtl/common/sq_sync_level.v", "rtl/common/sq_ram_2p.v", "rtl/common/sq_sync_fifo.v",
       "rtl/tod/sq_tod_jump.v", "rtl/tod/sq_tod.v"]
SVA = ["rtl/sva/sq_sync_level_checker.sv", "rtl/sva/sq_ram_2p_checker.sv",
       "rtl/sva/sq_sync_fifo_checker.sv", "rtl/sva/sq_tod_checker.sv"]

TESTS = [
    dict(name="tod_test_build", toplevel="sq_tod", sources=RTL + SVA, test_module="test_tod",
         parameters={"PPS_PERIOD_NS": 64000}, seed=101),
    dict(name="tod_product", toplevel="sq_tod", sources=RTL + SVA, test_module="test_tod",
         parameters={"PPS_PERIOD_NS": 1000000000}, seed=202,
         testcase=["test_set_near_second", "test_steps_across_second", "test_random",
                   "test_same_cycle_requests", "test_host_refusals"]),
]

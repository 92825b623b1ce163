"""Servo tests, test build size (N = 2^8), two ports."""

TESTS = [
    dict(
        name="servo_unit",
        toplevel="sq_servo",
        sources=[],
        filelists=["rtl/servo/files.f", "rtl/servo/sva.f"],
        test_module="test_servo",
        parameters={"NUM_PORTS": 2, "DMTD_LOG2N": 8, "FREQ_MEM_LOG2": 6},
        seed=3301,
    ),
    # SAT_COUNT = 1 gives back the single-update rule
    dict(
        name="servo_sat_single",
        toplevel="sq_servo",
        sources=[],
        filelists=["rtl/servo/files.f", "rtl/servo/sva.f"],
        test_module="test_servo",
        parameters={"NUM_PORTS": 2, "DMTD_LOG2N": 8, "FREQ_MEM_LOG2": 6, "SAT_COUNT": 1},
        seed=3302,
        testcase="saturation_sustained",
        extra_env={"SQ_SAT_COUNT": "1"},
    ),
    # servo and fault manager in a closed loop on a beat-level plant
    dict(
        name="servo_loop",
        toplevel="sq_servo_loop_harness",
        sources=["dv/tests/servo/sq_servo_loop_harness.v"],
        filelists=["rtl/common/files.f", "rtl/common/sva.f", "rtl/servo/files.f",
                   "rtl/servo/sva.f", "rtl/ctrl/files.f", "rtl/ctrl/sva.f"],
        test_module="test_servo_loop",
        parameters={"DMTD_LOG2N": 8, "FREQ_MEM_LOG2": 6},
        seed=3303,
    ),
    # engagement on the grid after a holdover trim, phase jump at the reset threshold
    dict(
        name="servo_loop_faults",
        toplevel="sq_servo_loop_harness",
        sources=["dv/tests/servo/sq_servo_loop_harness.v"],
        filelists=["rtl/common/files.f", "rtl/common/sva.f", "rtl/servo/files.f",
                   "rtl/servo/sva.f", "rtl/ctrl/files.f", "rtl/ctrl/sva.f"],
        test_module="test_servo_loop_faults",
        parameters={"DMTD_LOG2N": 8, "FREQ_MEM_LOG2": 6},
        seed=3304,
    ),
]

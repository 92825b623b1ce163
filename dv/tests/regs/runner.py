PARAMS_OC = {
    "NUM_PORTS": 1, "DMTD_LOG2N": 8, "PPS_PERIOD_NS": 64000,
    "SYNC_INTERVAL_RESET": 4096, "LOG_SYNC_INTERVAL_RESET": -14,
    "ANNOUNCE_INTERVAL_RESET": 16384, "LOG_ANNOUNCE_INTERVAL_RESET": -12,
    "ANNOUNCE_TIMEOUT_RESET": 3,
    "HELPER_KP_RESET": 0x1111, "HELPER_KI_RESET": 0x2222, "MAIN_KP_RESET": 0x3333,
    "MAIN_KI_RESET": 0x4444, "TIME_KP_RESET": 0x5555, "TIME_KI_RESET": 0x6666,
    "SLEW_LIMIT_RESET": 0x7777, "DEGLITCH_THR_RESET": 0x18,
    "HELPER_TIMEOUT_RESET": 0x1000, "MAIN_TIMEOUT_RESET": 0x2000, "TIME_TIMEOUT_RESET": 0x3000,
}
PARAMS_BC = dict(PARAMS_OC, NUM_PORTS=2)

TESTS = [
    dict(name="regs_oc", toplevel="sq_regs", sources=[], filelists=["rtl/regs/files.f", "rtl/regs/sva.f"],
         test_module="test_regs", parameters=PARAMS_OC),
    dict(name="regs_bc", toplevel="sq_regs", sources=[], filelists=["rtl/regs/files.f", "rtl/regs/sva.f"],
         test_module="test_regs", parameters=PARAMS_BC),
]

"""Fault manager tests: event log, lock detectors and the re-lock sequencer."""

FILELISTS = ["rtl/common/files.f", "rtl/common/sva.f", "rtl/ctrl/files.f", "rtl/ctrl/sva.f"]

TESTS = [
    dict(name="fault_event_log", toplevel="sq_event_log", sources=[], filelists=FILELISTS,
         test_module="test_event_log", parameters={"NUM_SRC": 12}),
]
TESTS += [
    dict(name="fault_mgr_bc", toplevel="sq_fault_mgr", sources=[], filelists=FILELISTS,
         test_module="test_fault_mgr,test_fault_esmc", parameters={"NUM_PORTS": 2}),
    dict(name="fault_mgr_oc", toplevel="sq_fault_mgr", sources=[], filelists=FILELISTS,
         test_module="test_fault_mgr,test_fault_esmc", parameters={"NUM_PORTS": 1}),
]
# RX_ENABLE cleared on a qualified locked port, on the builds above
TESTS += [
    dict(name=f"fault_mgr_rx_enable_{kind}", toplevel="sq_fault_mgr", sources=[], filelists=FILELISTS,
         test_module="test_fault_rx_enable", parameters={"NUM_PORTS": ports})
    for kind, ports in (("bc", 2), ("oc", 1))
]
TESTS += [
    dict(name=f"fault_lock_detect_{width}", toplevel="sq_lock_detect",
         sources=["rtl/ctrl/sq_lock_detect.v", "rtl/sva/sq_lock_detect_checker.sv"],
         test_module="test_lock_detect", parameters={"ERR_W": width})
    for width in (32, 64)
]

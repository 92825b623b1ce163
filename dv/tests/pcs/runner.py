"""PCS unit tests."""

PCS_RTL = [
    "rtl/pcs/sq_pcs_enc.v",
    "rtl/pcs/sq_pcs_dec.v",
    "rtl/pcs/sq_pcs_rx_fsm.v",
    "rtl/pcs/sq_pcs_rx.v",
    "rtl/pcs/sq_pcs_tx.v",
    "rtl/pcs/sq_pcs_an.v",
    "rtl/pcs/sq_pcs.v",
]
COMMON_RTL = [
    "rtl/common/sq_sync_level.v",
    "rtl/common/sq_sync_handshake.v",
]
CHECKERS = [
    "rtl/sva/sq_pcs_tx_checker.sv",
    "rtl/sva/sq_pcs_rx_checker.sv",
    "rtl/sva/sq_pcs_an_checker.sv",
    "rtl/sva/sq_pcs_checker.sv",
]

TESTS = [
    dict(name="pcs_code", toplevel="sq_pcs_code_tb",
         sources=["rtl/pcs/sq_pcs_enc.v", "rtl/pcs/sq_pcs_dec.v", "dv/tests/pcs/sq_pcs_code_tb.v"],
         test_module="test_pcs_code"),
    dict(name="pcs_tx", toplevel="sq_pcs_tx",
         sources=["rtl/pcs/sq_pcs_enc.v", "rtl/pcs/sq_pcs_tx.v", CHECKERS[0]],
         test_module="test_pcs_tx"),
    dict(name="pcs_rx", toplevel="sq_pcs_rx",
         sources=["rtl/pcs/sq_pcs_enc.v", "rtl/pcs/sq_pcs_dec.v", "rtl/pcs/sq_pcs_rx_fsm.v",
                  "rtl/pcs/sq_pcs_rx.v", CHECKERS[1]],
         test_module="test_pcs_rx"),
    dict(name="pcs_top", toplevel="sq_pcs", sources=COMMON_RTL + PCS_RTL + CHECKERS,
         test_module="test_pcs_top", parameters={"LINK_TIMER_CYCLES": 1024},
         testcase=["top_autoneg_with_partner", "top_restart_and_remote_fault", "top_an_disabled",
                   "top_an_disabled_relink",
                   "top_counters", "top_error_delta_saturates", "top_loopback", "top_resets",
                   "top_ref_reset_idle", "top_relink_slide_change",
                   "top_an_partner_first", "top_an_partner_first_phase", "top_an_partner_last",
                   "top_an_cut_set_in_config", "top_an_cut_set_in_idle"]),
    dict(name="pcs_top_slide_reset", toplevel="sq_pcs", sources=COMMON_RTL + PCS_RTL + CHECKERS,
         test_module="test_pcs_top", parameters={"LINK_TIMER_CYCLES": 1024},
         testcase="top_slide_after_rx_reset"),
]

"""Top-level tests of domain resets, link-ups and steps on awkward cycles."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from runner import ROOT, TB, ARGS, checker_lists  # noqa: E402

TEST_LIST = "rtl/sq_ptp_test.f"
PRODUCT_LISTS = {1: "rtl/sq_ptp_oc.f", 2: "rtl/sq_ptp_bc.f"}
HERE = Path(__file__).resolve().parent

# The testbench hands its own defaults to the block, so the product builds get the
# product column of the interface specification here. The gains keep the testbench
# defaults, which no test of this group depends on.
PRODUCT = {"DMTD_LOG2N": 14, "PPS_PERIOD_NS": 1_000_000_000, "SYNC_INTERVAL_RESET": 62_500_000,
           "LOG_SYNC_INTERVAL_RESET": 0, "ANNOUNCE_INTERVAL_RESET": 125_000_000,
           "LOG_ANNOUNCE_INTERVAL_RESET": 1, "ANNOUNCE_TIMEOUT_RESET": 3,
           "LINK_TIMER_CYCLES": 625_000, "SLEW_LIMIT_RESET": 524_287, "DEGLITCH_THR_RESET": 512,
           "FREQ_MEM_LOG2": 12}

# One simulation per testcase, so that a checker that stops one leaves the others running.
CASES = [("dac_frames", "test_dac_frames_across_ref_reset"),
         ("link_up_an_off", "test_link_up_an_off_relinks"),
         ("event_log_reset", "test_event_log_ref_reset_pulse"),
         ("step_beside_pps", "test_step_lands_beside_pps_tick")]
PRODUCT_CASES = CASES[:3]


def entry(name, num_ports, seed, product=False):
    build_list = PRODUCT_LISTS[num_ports] if product else TEST_LIST
    parameters = dict(PRODUCT if product else {}, NUM_PORTS=num_ports)
    return dict(name=name, toplevel="sq_tb_top", sources=TB, test_module="test_corners",
                filelists=[build_list] + checker_lists(build_list), extra_args=ARGS,
                parameters=parameters, test_dir=str(HERE),
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": build_list},
                runs=[dict(label=label, testcase=testcase, seed=seed)
                      for label, testcase in (PRODUCT_CASES if product else CASES)])


TESTS = [
    entry("top_corners_oc", 1, 20271),
    entry("top_corners_bc", 2, 20272),
    entry("top_corners_product_oc", 1, 20273, product=True),
    entry("top_corners_product_bc", 2, 20274, product=True),
]

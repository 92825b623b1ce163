"""Further top-level tests of the ordinary clock build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from runner import ROOT, TB, ARGS, checker_lists  # noqa: E402

BUILD_LIST = "rtl/sq_ptp_test.f"
HERE = Path(__file__).resolve().parent


def entry(name, module, testcase, seed=20262, test_dir=HERE):
    return dict(name=name, toplevel="sq_tb_top", sources=TB, test_module=module,
                filelists=[BUILD_LIST] + checker_lists(BUILD_LIST), extra_args=ARGS,
                parameters={"NUM_PORTS": 1}, testcase=testcase, seed=seed, test_dir=str(test_dir),
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": BUILD_LIST})


COLD_STARTS = ["test_oc_cold_start_d0_p0", "test_oc_cold_start_d5_p2700",
               "test_oc_cold_start_d9_p5300", "test_oc_cold_start_d13_p8000",
               "test_oc_cold_start_d17_p10700", "test_oc_cold_start_d2_p13300",
               "test_oc_cold_start_d11_p6100_long_fiber"]

TESTS = [
    entry("top_oc_events", "test_oc_events",
          ["test_oc_ext_events", "test_oc_irq_classes", "test_oc_irq_w1c_same_cycle",
           "test_oc_master_negative_correction", "test_oc_time_refused"]),
    entry("top_oc_cold_start", "test_oc_cold_start", COLD_STARTS + ["test_oc_cold_start_one_pass"]),
    entry("top_oc_relink", "test_oc_relink", ["test_oc_relink_stale_delay"]),
]

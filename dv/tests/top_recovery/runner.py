"""Top-level recovery tests of the ordinary clock slave."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from runner import ROOT, TB, ARGS, checker_lists  # noqa: E402

BUILD_LIST = "rtl/sq_ptp_test.f"
HERE = Path(__file__).resolve().parent


def entry(name, module, testcase):
    return dict(name=name, toplevel="sq_tb_top", sources=TB, test_module=module,
                filelists=[BUILD_LIST] + checker_lists(BUILD_LIST), extra_args=ARGS,
                parameters={"NUM_PORTS": 1}, testcase=testcase, seed=20263, test_dir=str(HERE),
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": BUILD_LIST})


TESTS = [
    entry("top_oc_recovery", "test_recovery",
          ["test_oc_phase_jump_reset_threshold", "test_oc_holdover_trim_engage_on_grid",
           "test_oc_two_masters_one_port"]),
]

"""Top-level tests of the transparent clock in the two-port test build, scenarios sharing a lock."""

import importlib.util
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD_LIST = "rtl/sq_ptp_test.f"

# the harness files, arguments and checker lists are the ordinary clock's
_spec = importlib.util.spec_from_file_location("runner_top_shared", ROOT / "dv/tests/top/runner.py")
_top = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_top)


def entry(name, testcase):
    return dict(name=name, toplevel="sq_tb_top", sources=_top.TB, test_module="test_tc",
                filelists=[BUILD_LIST] + _top.checker_lists(BUILD_LIST), extra_args=_top.ARGS,
                parameters={"NUM_PORTS": 2}, testcase=testcase, seed=20261,
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": BUILD_LIST})


TESTS = [
    entry("top_tc_l2", ["test_tc_l2_group"]),
    entry("top_tc_udp", ["test_tc_udp_group"]),
    dict(entry("top_tc_f_faults", ["test_tc_faults_group"]), test_module="test_tc_faults"),
    dict(entry("top_tc_x_frames", ["test_tc_frames_group"]), test_module="test_tc_frames"),
    dict(entry("top_tc_fragment", ["test_tc_ip_fragment"]), test_module="test_tc_frames"),
]

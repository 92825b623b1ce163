"""Top-level tests of the boundary clock build, one simulation per entry, scenarios sharing its lock."""

import importlib.util
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD_LIST = "rtl/sq_ptp_test.f"

# the harness files, arguments and checker lists are the ordinary clock's
_spec = importlib.util.spec_from_file_location("runner_top_shared", ROOT / "dv/tests/top/runner.py")
_top = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_top)


def entry(name, testcase, module="test_bc"):
    return dict(name=name, toplevel="sq_tb_top", sources=_top.TB, test_module=module,
                filelists=[BUILD_LIST] + _top.checker_lists(BUILD_LIST), extra_args=_top.ARGS,
                parameters={"NUM_PORTS": 2}, testcase=testcase, seed=20261,
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": BUILD_LIST})


TESTS = [
    entry("top_bc_failover", ["test_bc_failover_group"]),
    entry("top_bc_service", ["test_bc_service_group"]),
    entry("top_bc_behind", ["test_bc_failover_behind_before_lock"]),
    entry("top_bc_masters", ["test_bc_excluded_master_readmitted"], module="test_bc_masters"),
]

"""Power-up and power-on reset tests of the ordinary clock build."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from runner import ROOT, TB, ARGS, checker_lists  # noqa: E402

BUILD_LIST = "rtl/sq_ptp_test.f"
HERE = Path(__file__).resolve().parent

# Verilator starts every variable from the seed of the run instead of zero.
RANDOM_START = ["+verilator+rand+reset+2"]


def run(label, testcase, seed):
    return dict(label=label, testcase=testcase, seed=seed,
                plusargs=RANDOM_START + [f"+verilator+seed+{seed}", f"+sq_seed={seed}"])


TESTS = [
    dict(name="top_power", toplevel="sq_tb_top", sources=TB, test_module="test_power",
         filelists=[BUILD_LIST] + checker_lists(BUILD_LIST), extra_args=ARGS,
         parameters={"NUM_PORTS": 1}, test_dir=str(HERE),
         extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / "top_power"),
                    "SQ_BUILD_LIST": BUILD_LIST},
         runs=[run("power_up_301", "test_power_up_random", 301),
               run("power_up_302", "test_power_up_random", 302),
               run("power_up_303", "test_power_up_random", 303),
               run("por", ["test_por_while_locked", "test_por_release_orders"], 304)]),
]

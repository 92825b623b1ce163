"""Top-level tests of domain resets, link-ups and steps on awkward cycles, OC and BC test builds."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from runner import ROOT, TB, ARGS, checker_lists  # noqa: E402

BUILD_LIST = "rtl/sq_ptp_test.f"
HERE = Path(__file__).resolve().parent

# One simulation per testcase, so that a checker that stops one leaves the others running.
CASES = [("dac_frames", "test_dac_frames_across_ref_reset"),
         ("link_up_an_off", "test_link_up_an_off_relinks"),
         ("event_log_reset", "test_event_log_ref_reset_pulse"),
         ("step_beside_pps", "test_step_lands_beside_pps_tick")]


def entry(name, num_ports, seed):
    return dict(name=name, toplevel="sq_tb_top", sources=TB, test_module="test_repairs",
                filelists=[BUILD_LIST] + checker_lists(BUILD_LIST), extra_args=ARGS,
                parameters={"NUM_PORTS": num_ports}, test_dir=str(HERE),
                extra_env={"SQ_BUILD_DIR": str(ROOT / "build" / name),
                           "SQ_BUILD_LIST": BUILD_LIST},
                runs=[dict(label=label, testcase=testcase, seed=seed) for label, testcase in CASES])


TESTS = [
    entry("top_repairs_oc", 1, 20271),
    entry("top_repairs_bc", 2, 20272),
]

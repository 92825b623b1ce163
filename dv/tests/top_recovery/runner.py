"""Top-level recovery tests of the ordinary clock slave."""

import importlib.util
from pathlib import Path

HERE = Path(__file__).resolve().parent

# the build and harness are those of the further ordinary clock tests
_spec = importlib.util.spec_from_file_location("runner_top_oc_extra_shared",
                                               HERE.parent / "top_oc_extra" / "runner.py")
_extra = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_extra)

TESTS = [
    _extra.entry("top_oc_recovery", "test_recovery",
                 ["test_oc_phase_jump_reset_threshold", "test_oc_holdover_trim_engage_on_grid",
                  "test_oc_two_masters_one_port"],
                 seed=20263, test_dir=HERE),
    _extra.entry("top_oc_masters", "test_masters",
                 ["test_oc_excluded_master_readmitted", "test_oc_parent_change_no_gap",
                  "test_oc_parent_change_delay_resp_wait"],
                 seed=20264, test_dir=HERE),
]

"""Top-level tests of the frame snapshot across commits."""

import importlib.util
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# the harness files, arguments and checker lists are the ordinary clock's
_spec = importlib.util.spec_from_file_location("runner_top_shared", ROOT / "dv/tests/top/runner.py")
_top = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_top)

TESTS = [
    _top.entry("top_snapshot", ["test_announce_commit_snapshot"], module="test_snapshot"),
]

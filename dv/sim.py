"""Build and run one cocotb test on Verilator with the project's settings."""

import os
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"

VERILATOR_ARGS = [
    "--assert",
    "-Wall",
    "-Wno-fatal",
    "-Wno-DECLFILENAME",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-Wno-PINCONNECTEMPTY",
    "--x-assign", "unique",
    "--x-initial", "unique",
]

# Line, branch and covergroup coverage is on unless SQ_COVERAGE=0. Each test writes
# build/<name>/coverage.dat, which make coverage merges.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVER_LIST = "rtl/sva/cover.f"


def coverage_enabled():
    return os.environ.get("SQ_COVERAGE", "1") != "0"


def read_filelist(path):
    """Expand a .f file into source paths and -G parameters."""
    sources, params, incdirs = [], {}, []
    path = Path(path)
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sub = read_filelist(ROOT / line[3:].strip())
            sources += sub[0]
            params.update(sub[1])
            incdirs += sub[2]
        elif line.startswith("-G"):
            key, value = line[2:].split("=", 1)
            params[key] = value
        elif line.startswith("+incdir+"):
            incdirs.append(str(ROOT / line[len("+incdir+"):]))
        elif line.startswith("-"):
            continue
        else:
            sources.append(str(ROOT / line))
    return sources, params, incdirs


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        filelists=(), seed=12345, extra_args=(), timescale=("1ns", "1fs"),
        testcase=None, extra_env=None, runs=None):
    """Build `toplevel` into build/<name> and run `test_module`; raise on any failure.

    `runs` lists several simulations of the one build, each a dict with a label and
    its own testcase, seed and plusargs. They run one after the other, and their
    coverage files are merged into coverage.dat.
    """
    srcs, params, incdirs = [], {}, [str(ROOT / "rtl" / "common")]
    for f in filelists:
        s, p, i = read_filelist(ROOT / f)
        srcs += s
        params.update(p)
        incdirs += i
    srcs += [str(ROOT / s) for s in sources]
    coverage = coverage_enabled()
    if coverage:
        srcs += read_filelist(ROOT / COVER_LIST)[0]
    params.update(parameters or {})
    seen, ordered = set(), []
    for s in srcs:
        if s not in seen:
            seen.add(s)
            ordered.append(s)
    build_dir = BUILD / name
    coverage_file = build_dir / "coverage.dat"
    if coverage_file.exists():
        coverage_file.unlink()
    runner = get_runner("verilator")
    runner.build(
        sources=ordered,
        hdl_toplevel=toplevel,
        includes=incdirs,
        parameters=params,
        build_dir=str(build_dir),
        build_args=VERILATOR_ARGS + (COVERAGE_ARGS if coverage else []) + list(extra_args),
        timescale=timescale,
        always=False,
    )
    env = dict(extra_env or {})
    env.setdefault("SQ_ROOT", str(ROOT))
    if runs is None:
        results = runner.test(
            hdl_toplevel=toplevel,
            test_module=test_module,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            seed=seed,
            testcase=testcase,
            extra_env=env,
            results_xml=str(build_dir / f"results_{test_module}.xml"),
            plusargs=[f"+verilator+coverage+file+{coverage_file}"] if coverage else [],
        )
        check_results(results)
        return results

    failures, parts = [], []
    for spec in runs:
        label = spec["label"]
        part = build_dir / f"coverage_{label}.dat"
        part.unlink(missing_ok=True)
        try:
            results = runner.test(
                hdl_toplevel=toplevel,
                test_module=test_module,
                build_dir=str(build_dir),
                test_dir=str(test_dir),
                seed=spec.get("seed", seed),
                testcase=spec["testcase"],
                extra_env=env,
                results_xml=str(build_dir / f"results_{test_module}_{label}.xml"),
                plusargs=list(spec.get("plusargs", ()))
                + ([f"+verilator+coverage+file+{part}"] if coverage else []),
            )
            check_results(results)
        except Exception as exc:  # one failed run must not hide the others
            failures.append(f"{label}: {exc}")
        if part.exists():
            parts.append(str(part))
    if coverage and parts:
        subprocess.run(["verilator_coverage", "--write", str(coverage_file)] + parts, check=True)
    if failures:
        raise RuntimeError("; ".join(failures))
    return None


def check_results(path):
    """A results file with no test case, or any failure, is a failure."""
    tree = ET.parse(path)
    cases = list(tree.iter("testcase"))
    if not cases:
        raise RuntimeError(f"{path}: no test ran")
    bad = [c.get("name") for c in cases
           if c.find("failure") is not None or c.find("error") is not None
           or c.find("skipped") is not None]
    if bad:
        raise RuntimeError(f"{path}: failed or skipped: {', '.join(bad)}")

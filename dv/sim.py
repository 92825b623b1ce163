"""Build and run one cocotb test on Verilator with the project's settings."""

import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import cocotb_tools.runner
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

# The top-level harness gets Verilator -O3 and its model at -O2 instead of
# Verilator's -Os, because its runs last minutes. Its combinational logic comes
# out as a few functions of about 13,000 lines each, on which GCC spends up to
# five minutes apiece, so functions are split at 2,000 statements. The unit
# models compile at -O1, which takes about 60 % of the -Os time and runs as
# fast (-O0 doubled the run of pcs_top). The C++ options go in as make
# variables, because -CFLAGS would also reach the run-once construction code,
# whose symbol table alone is megabytes and compiles unoptimized in a fraction
# of the time. SQ_SIM_OPT=0 turns this off.
OPTIMIZED_TOPLEVELS = {"sq_tb_top"}
OPT_ARGS = ["-O3", "--output-split-cfuncs", "2000"]
OPT_MAKE = ["OPT_FAST=-O2"]
UNIT_MAKE = ["OPT_FAST=-O1"]

# Every build compiles the same run-time library, so it is optimized the same
# way everywhere and the compiler cache below compiles it once per set of
# defines.
RUNTIME_MAKE = ["OPT_GLOBAL=-O2"]

# ccache in build/ccache, or in SQ_CCACHE_DIR (the mutant copies share the main
# tree's). SQ_CCACHE=0 turns it off.
CCACHE = shutil.which("ccache") if os.environ.get("SQ_CCACHE", "1") != "0" else None

# Simulations of one toplevel, source set, parameter set and build arguments
# share one Verilator build in build/sim.
SHARED = BUILD / "sim"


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


def optimized(toplevel):
    return toplevel in OPTIMIZED_TOPLEVELS and os.environ.get("SQ_SIM_OPT", "1") != "0"


def compile_options(toplevel):
    """Make variables of the C++ compile, empty for Verilator's defaults."""
    if os.environ.get("SQ_SIM_OPT", "1") == "0":
        return []
    return RUNTIME_MAKE + (OPT_MAKE if optimized(toplevel) else UNIT_MAKE)


def build_spec(toplevel, sources=(), parameters=None, filelists=(), extra_args=(),
               timescale=("1ns", "1fs"), **_run_only):
    """Everything a build depends on, and the folder of that build."""
    spec = dict(toplevel=toplevel, sources=[str(s) for s in sources],
                parameters={k: str(v) for k, v in (parameters or {}).items()},
                filelists=[str(f) for f in filelists], extra_args=[str(a) for a in extra_args],
                timescale=list(timescale), coverage=coverage_enabled(),
                optimized=optimized(toplevel), make=compile_options(toplevel),
                verilator=OPT_ARGS if optimized(toplevel) else [])
    digest = hashlib.sha1(json.dumps(spec, sort_keys=True).encode()).hexdigest()[:12]
    return spec, SHARED / f"{toplevel}_{digest}"


def build(toplevel, sources=(), parameters=None, filelists=(), extra_args=(),
          timescale=("1ns", "1fs"), **_run_only):
    """Build `toplevel` into its shared folder, once, and return the folder."""
    spec, build_dir = build_spec(toplevel, sources, parameters, filelists, extra_args, timescale)
    srcs, params, incdirs = [], {}, [str(ROOT / "rtl" / "common")]
    for f in filelists:
        s, p, i = read_filelist(ROOT / f)
        srcs += s
        params.update(p)
        incdirs += i
    srcs += [str(ROOT / s) for s in sources]
    if spec["coverage"]:
        srcs += read_filelist(ROOT / COVER_LIST)[0]
    params.update(parameters or {})
    seen, ordered = set(), []
    for s in srcs:
        if s not in seen:
            seen.add(s)
            ordered.append(s)
    args = VERILATOR_ARGS + (COVERAGE_ARGS if spec["coverage"] else []) + spec["extra_args"]
    args += spec["verilator"]
    jobs = os.environ.get("SQ_BUILD_JOBS")
    if jobs:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(jobs)

    # Without coverage, the sources go to Verilator relative to the build folder,
    # so that a mutant copy of the tree writes the same C++ as the others for every
    # build it leaves alone and ccache compiles that once. make coverage needs the
    # absolute names in coverage.dat.
    if not spec["coverage"]:
        def local(path):
            return os.path.relpath(path, build_dir) if Path(path).is_relative_to(ROOT) else path
        args += [f"-I{local(d)}" for d in incdirs] + [local(s) for s in ordered]
        ordered, incdirs = [], []

    make_vars = list(spec["make"])
    if CCACHE:
        make_vars.append(f"OBJCACHE={CCACHE}")

    # a lock, because two callers outside run_tests.py may share a build
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        (build_dir / "build.json").write_text(json.dumps(spec, indent=1, sort_keys=True))
        saved = {key: os.environ.get(key) for key in ("MAKEFLAGS", "CCACHE_DIR")}
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [saved["MAKEFLAGS"]] + make_vars))
        if CCACHE:
            os.environ["CCACHE_DIR"] = os.environ.get("SQ_CCACHE_DIR", str(BUILD / "ccache"))
        try:
            get_runner("verilator").build(
                sources=ordered,
                hdl_toplevel=toplevel,
                includes=incdirs,
                parameters=params,
                build_dir=str(build_dir),
                build_args=args,
                timescale=timescale,
                always=False,
            )
        finally:
            for key, value in saved.items():
                if value is None:
                    os.environ.pop(key, None)
                else:
                    os.environ[key] = value
    return build_dir


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        filelists=(), seed=12345, extra_args=(), timescale=("1ns", "1fs"),
        testcase=None, extra_env=None, runs=None, prebuilt=None):
    """Run `test_module` on the shared build of `toplevel`; raise on any failure.

    Results, coverage data and logs go to build/<name>. `prebuilt` is the build
    folder when the caller has built it already, otherwise it is built here.

    `runs` lists several simulations of the one build, each a dict with a label and
    its own testcase, seed and plusargs. They run one after the other, and their
    coverage files are merged into coverage.dat.
    """
    coverage = coverage_enabled()
    build_dir = Path(prebuilt) if prebuilt else build(
        toplevel, sources, parameters, filelists, extra_args, timescale)
    out_dir = BUILD / name
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "build_dir.txt").write_text(f"{build_dir}\n")
    coverage_file = out_dir / "coverage.dat"
    if coverage_file.exists():
        coverage_file.unlink()
    runner = get_runner("verilator")
    env = dict(extra_env or {})
    env.setdefault("SQ_ROOT", str(ROOT))
    if runs is None:
        results = runner.test(
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            seed=seed,
            testcase=testcase,
            extra_env=env,
            results_xml=str(out_dir / f"results_{test_module}.xml"),
            plusargs=[f"+verilator+coverage+file+{coverage_file}"] if coverage else [],
        )
        check_results(results)
        return results

    failures, parts = [], []
    for spec in runs:
        label = spec["label"]
        part = out_dir / f"coverage_{label}.dat"
        part.unlink(missing_ok=True)
        try:
            results = runner.test(
                hdl_toplevel=toplevel,
                hdl_toplevel_lang="verilog",
                test_module=test_module,
                build_dir=str(build_dir),
                test_dir=str(test_dir),
                seed=spec.get("seed", seed),
                testcase=spec["testcase"],
                extra_env=env,
                results_xml=str(out_dir / f"results_{test_module}_{label}.xml"),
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

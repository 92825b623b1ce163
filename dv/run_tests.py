#!/usr/bin/env python3
"""Run the registered cocotb tests in parallel and summarise."""

import argparse
import importlib.util
import json
import os
import sys
import time
import traceback
from concurrent.futures import ProcessPoolExecutor, as_completed
from pathlib import Path

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))

import sim  # noqa: E402


def discover():
    tests = []
    for runner in sorted((DV / "tests").glob("*/runner.py")):
        spec = importlib.util.spec_from_file_location(f"runner_{runner.parent.name}", runner)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for entry in module.TESTS:
            entry = dict(entry)
            entry.setdefault("test_dir", str(runner.parent))
            entry["group"] = runner.parent.name
            tests.append(entry)
    return tests


def known_failures():
    """Tests that run and report, but whose failure does not fail the run."""
    path = DV / "known_failures.txt"
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(":")
                known[name.strip()] = reason.strip()
    return known


def run_one(entry):
    entry = dict(entry)
    name = entry["name"]
    entry.pop("group")
    log = sim.BUILD / name / "run.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    fd = os.open(log, os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
    saved_out, saved_err = os.dup(1), os.dup(2)
    os.dup2(fd, 1)
    os.dup2(fd, 2)
    try:
        sim.run(**entry)
        ok, why = True, ""
    except BaseException as exc:  # a crash is a failure, never a pass
        traceback.print_exc()
        ok, why = False, str(exc).splitlines()[0] if str(exc) else type(exc).__name__
    finally:
        sys.stdout.flush()
        sys.stderr.flush()
        os.dup2(saved_out, 1)
        os.dup2(saved_err, 2)
        os.close(fd)
    return name, ok, why, time.time() - start, str(log)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--filter", default="", help="run tests whose name contains this")
    parser.add_argument("-x", "--exclude", default=None, help="skip tests whose name contains this")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    tests = [t for t in discover() if args.filter in t["name"]
             and not (args.exclude and args.exclude in t["name"])]
    if args.list:
        for t in tests:
            print(t["name"])
        return 0
    if not tests:
        print("no tests selected")
        return 1
    # the top-level tests take longest, so they start first
    tests.sort(key=lambda t: t["group"] != "top")
    known = known_failures()
    # the stamp tells make coverage which run its data files must come from
    sim.BUILD.mkdir(parents=True, exist_ok=True)
    (sim.BUILD / "test_run.json").write_text(json.dumps({
        "start": time.time(),
        "coverage": sim.coverage_enabled(),
        "tests": [t["name"] for t in tests],
    }))
    results = []
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t) for t in tests]
        for future in as_completed(futures):
            name, ok, why, secs, log = future.result()
            state = "PASS" if ok else ("KNOWN-FAIL" if name in known else "FAIL")
            print(f"{state:10s} {name:40s} {secs:7.1f} s  {why if not ok else ''}", flush=True)
            results.append((name, ok, log))
    failed = [r for r in results if not r[1] and r[0] not in known]
    fixed = [r for r in results if r[1] and r[0] in known]
    for name, _, log in failed:
        print(f"failed: {name} (log {log})")
    for name, _, _ in fixed:
        print(f"listed as known failure but passed: {name}")
    print(f"{len(results)} tests, {sum(r[1] for r in results)} passed, "
          f"{len(results) - sum(r[1] for r in results)} failed ({len(failed)} not listed)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

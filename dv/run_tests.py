#!/usr/bin/env python3
"""Run the registered cocotb tests in parallel and summarise."""

import argparse
import importlib.util
import json
import os
import resource
import sys
import time
import traceback
from concurrent.futures import FIRST_COMPLETED, ProcessPoolExecutor, wait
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


def cpu_seconds():
    """User and system time of this worker and the tools it has run."""
    own = resource.getrusage(resource.RUSAGE_SELF)
    tools = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + tools.ru_utime + tools.ru_stime


def captured(log, work):
    """Call `work` with stdout and stderr in `log`; return (ok, first line of the error)."""
    log.parent.mkdir(parents=True, exist_ok=True)
    fd = os.open(log, os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
    saved_out, saved_err = os.dup(1), os.dup(2)
    os.dup2(fd, 1)
    os.dup2(fd, 2)
    try:
        work()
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
    return ok, why


def build_one(entry):
    _, folder = sim.build_spec(**entry)
    start, cpu = time.time(), cpu_seconds()
    ok, why = captured(folder / "build.log", lambda: sim.build(**entry))
    return ok, why, time.time() - start, cpu_seconds() - cpu, str(folder / "build.log")


def run_one(entry, prebuilt):
    entry = dict(entry)
    entry.pop("group")
    entry.pop("run_secs", None)
    start, cpu = time.time(), cpu_seconds()
    ok, why = captured(sim.BUILD / entry["name"] / "run.log",
                       lambda: sim.run(**entry, prebuilt=prebuilt))
    return ok, why, time.time() - start, cpu_seconds() - cpu, str(sim.BUILD / entry["name"] / "run.log")


def build_failed(name, build_log, why):
    log = sim.BUILD / name / "run.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(f"not run, the build failed (log {build_log}): {why}\n")
    return False, f"build failed: {why}", 0.0, 0.0, str(log)


# Seconds of the last run, so that the longest chains start first. A test or
# build never timed before gets a default, long for the top-level benches, or
# the first guess that its entry gives as run_secs.
DURATIONS = sim.BUILD / "durations.json"
DEFAULT_SECS = {"run": 60.0, "build": 60.0}
DEFAULT_TOP_SECS = {"run": 900.0, "build": 300.0}


def read_durations():
    try:
        data = json.loads(DURATIONS.read_text())
        return {"run": dict(data.get("run", {})), "build": dict(data.get("build", {}))}
    except (OSError, ValueError):
        return {"run": {}, "build": {}}


def expected(durations, kind, key, entry):
    default = (DEFAULT_TOP_SECS if entry["group"].startswith("top") else DEFAULT_SECS)[kind]
    if kind == "run":
        default = entry.get("run_secs", default)
    return durations[kind].get(key, default)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--filter", action="append", default=[],
                        help="run tests whose name contains this, may be given more than once")
    parser.add_argument("-x", "--exclude", default=None, help="skip tests whose name contains this")
    parser.add_argument("--name", action="append", default=[],
                        help="run the test of exactly this name, may be given more than once")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--stop-at-failure", action="store_true",
                        help="start no further build or test once a test has failed")
    args = parser.parse_args()

    filters = args.filter or ([] if args.name else [""])
    tests = [t for t in discover()
             if (any(f in t["name"] for f in filters) or t["name"] in args.name)
             and not (args.exclude and args.exclude in t["name"])]
    if args.list:
        for t in tests:
            print(t["name"])
        return 0
    if not tests:
        print("no tests selected")
        return 1
    known = known_failures()
    if sim.CCACHE:
        print(f"compiler cache: {sim.CCACHE}", flush=True)
    else:
        print("compiler cache: none (no ccache or SQ_CCACHE=0), every build compiles in full",
              flush=True)
    # the stamp tells make coverage which run its data files must come from
    sim.BUILD.mkdir(parents=True, exist_ok=True)
    (sim.BUILD / "test_run.json").write_text(json.dumps({
        "start": time.time(),
        "coverage": sim.coverage_enabled(),
        "tests": [t["name"] for t in tests],
    }))

    # one build per distinct build folder, ahead of the runs that use it
    builds = {}
    for test in tests:
        _, folder = sim.build_spec(**test)
        builds.setdefault(str(folder), []).append(test)
    durations = read_durations()

    def run_secs(test):
        return expected(durations, "run", test["name"], test)

    def priority(job):
        kind, folder, test = job
        if kind == "run":
            return run_secs(test)
        users = builds[folder]
        return expected(durations, "build", Path(folder).name, users[0]) \
            + max(run_secs(t) for t in users)

    def report(name, ok, why, secs, cpu, log):
        state = "PASS" if ok else ("KNOWN-FAIL" if name in known else "FAIL")
        print(f"{state:10s} {name:40s} {secs:7.1f} s {cpu:7.1f} s cpu  {why if not ok else ''}",
              flush=True)
        results.append((name, ok, log))

    ready = [("build", folder, None) for folder in builds]
    pending, results, total_cpu = {}, [], 0.0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        while ready or pending:
            if args.stop_at_failure and any(not ok and name not in known
                                            for name, ok, _ in results):
                ready.clear()
                if not pending:
                    break
            ready.sort(key=priority, reverse=True)
            while ready and len(pending) < args.jobs:
                job = ready.pop(0)
                kind, folder, test = job
                if kind == "build":
                    future = pool.submit(build_one, dict(builds[folder][0]))
                else:
                    future = pool.submit(run_one, test, folder)
                pending[future] = job
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                kind, folder, test = pending.pop(future)
                ok, why, secs, cpu, log = future.result()
                total_cpu += cpu
                if kind == "run":
                    durations["run"][test["name"]] = secs
                    report(test["name"], ok, why, secs, cpu, log)
                    continue
                durations["build"][Path(folder).name] = secs
                users = builds[folder]
                print(f"{'BUILT' if ok else 'NO-BUILD':10s} {Path(folder).name:40s} {secs:7.1f} s "
                      f"{cpu:7.1f} s cpu  for {', '.join(t['name'] for t in users)}", flush=True)
                for user in users:
                    if ok:
                        ready.append(("run", folder, user))
                    else:
                        report(user["name"], *build_failed(user["name"], log, why))
            DURATIONS.write_text(json.dumps(durations, indent=1, sort_keys=True))
    failed = [r for r in results if not r[1] and r[0] not in known]
    fixed = [r for r in results if r[1] and r[0] in known]
    for name, _, log in failed:
        print(f"failed: {name} (log {log})")
    for name, _, _ in fixed:
        print(f"listed as known failure but passed: {name}")
    print(f"{len(results)} tests, {sum(r[1] for r in results)} passed, "
          f"{len(results) - sum(r[1] for r in results)} failed ({len(failed)} not listed), "
          f"{len(builds)} builds, {total_cpu / 60:.1f} min cpu")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

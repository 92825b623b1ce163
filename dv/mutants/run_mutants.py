#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""

import argparse
import csv
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 900
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
# seconds of each row in the last run, so that the longest rows start first
DURATIONS = WORK / "durations.json"
# verdict, killing test and times of each row in the last run
RESULTS = WORK / "results.json"


def known_survivors():
    """Rows that survive with a written reason; they are reported, not failed."""
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                row, _, reason = line.partition(":")
                known[row.strip()] = reason.strip()
    return known


def load():
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle))


def prepare(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    lines = target.read_text().split("\n")
    # the first of identical lines is the one mutated
    hits = [i for i, line in enumerate(lines) if line == row["old"]]
    if not hits:
        return None
    lines[hits[0]] = row["new"]
    target.write_text("\n".join(lines))
    return copy


def selected(copy, row):
    """Names of the tests that the row runs in the copy.

    An entry of the test column that is the name of a test selects that test
    alone, because the -k filter of run_tests.py would also take every longer
    name that contains it (mac takes mac_product and common_ram_macros). Any
    other entry selects every test whose name contains it.
    """
    listing = subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "--list"],
                             cwd=copy, capture_output=True, text=True)
    if listing.returncode != 0:
        return []
    every = listing.stdout.split()
    names = set()
    for entry in row["test"].split():
        names.update([entry] if entry in every else [n for n in every if entry in n])
    return [n for n in every if n in names]


def outcome(copy, names):
    """Verdict and killing test from the results files of the named tests.

    The verdict is 'killed', 'survived' or 'no-build'. The row is killed when
    a test ran and failed, and that test is returned with it. The run stops
    starting tests after that first failure, so the others may have no
    results. A row with no failing test survives only if every test ran; a
    test with no results file could not run, and then the row is 'no-build'.
    """
    if not names:
        return "no-build", ""
    missing = False
    for name in names:
        results = list((copy / "build" / name).glob("results_*.xml"))
        if not results:
            missing = True
            continue
        for path in results:
            cases = list(ET.parse(path).iter("testcase"))
            if not cases:
                missing = True
            if any(case.find("failure") is not None or case.find("error") is not None
                   for case in cases):
                return "killed", name
    return ("no-build" if missing else "survived"), ""


def tests_cpu(log):
    """CPU minutes of the builds and runs, from the summary line of run_tests.py."""
    found = re.findall(r"([0-9.]+) min cpu$", log, re.MULTILINE)
    return float(found[-1]) if found else 0.0


def run(row):
    start = time.time()
    copy = prepare(row)
    if copy is None:
        return row["id"], "line-gone", "", time.time() - start, 0.0
    # Coverage is not needed here and only slows the builds. The rows share one
    # compiler cache, so the run-time library and every unchanged model compile once.
    env = dict(os.environ, SQ_COVERAGE="0")
    env.setdefault("SQ_CCACHE_DIR", str(ROOT / "build" / "ccache"))
    # All tests of a row go to one run_tests.py, so that tests of one build
    # share it. Each test keeps its own time allowance.
    names = selected(copy, row)
    log = copy / "run_tests.log"
    try:
        tests = subprocess.run([sys.executable, "dv/run_tests.py", "-j", "1", "--stop-at-failure"]
                               + [arg for name in names for arg in ("--name", name)],
                               cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, timeout=TIMEOUT * max(1, len(names)), env=env)
    except subprocess.TimeoutExpired as expired:
        # a time-out is never a kill
        output = expired.stdout or ""
        log.write_text(output if isinstance(output, str) else output.decode(errors="replace"))
        return row["id"], "timeout", "", time.time() - start, 0.0
    log.write_text(tests.stdout)
    verdict, killer = outcome(copy, names)
    return row["id"], verdict, killer, time.time() - start, tests_cpu(tests.stdout)


def read_durations():
    try:
        return json.loads(DURATIONS.read_text())
    except (OSError, ValueError):
        return {}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true", help="only rows that have joined CI")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--rows", default="", help="comma-separated row ids to run")
    args = parser.parse_args()
    wanted = set(filter(None, args.rows.split(",")))
    rows = [r for r in load() if (not args.ci or r["ci"] == "yes")
            and (not wanted or r["id"] in wanted)]
    if not rows:
        print("no mutant rows selected")
        return 1
    durations = read_durations()
    start = time.time()
    # a row not timed yet counts a minute for each unit it tests
    order = sorted(rows, key=lambda r: durations.get(r["id"], 60.0 * len(r["test"].split())),
                   reverse=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        finished = list(pool.map(run, order))
    wall = time.time() - start
    results = {row_id: verdict for row_id, verdict, _, _, _ in finished}
    killers = {row_id: killer for row_id, _, killer, _, _ in finished}
    cpu = {row_id: minutes for row_id, _, _, _, minutes in finished}
    durations.update({row_id: secs for row_id, _, _, secs, _ in finished})
    WORK.mkdir(parents=True, exist_ok=True)
    DURATIONS.write_text(json.dumps(durations, indent=1, sort_keys=True))
    RESULTS.write_text(json.dumps({
        row_id: {"verdict": verdict, "killed_by": killer, "secs": round(secs, 1),
                 "cpu_min": minutes}
        for row_id, verdict, killer, secs, minutes in finished}, indent=1, sort_keys=True))
    known = known_survivors()
    bad = 0
    for row in rows:
        verdict = results[row["id"]]
        note = f"  known: {known[row['id']]}" if row["id"] in known else ""
        by = f" by {killers[row['id']]}" if killers[row["id"]] else ""
        print(f"{row['id']} {verdict:10s} {row['file']}  ({row['test']}){by}"
              f"  {cpu[row['id']]:.1f} min cpu{note}")
        # a known survivor is excused only when it ran and survived
        if verdict != "killed" and not (verdict == "survived" and row["id"] in known):
            bad += 1
        if verdict == "killed" and row["id"] in known:
            print(f"{row['id']} is listed as a known survivor but was killed")
    killed = sum(v == "killed" for v in results.values())
    excused = sum(results[r["id"]] == "survived" and r["id"] in known for r in rows)
    print(f"{killed} of {len(rows)} killed, {excused} known survivors, {bad} failed")
    # every tool the rows ran has been waited for, so it is counted here
    own = resource.getrusage(resource.RUSAGE_SELF)
    tools = resource.getrusage(resource.RUSAGE_CHILDREN)
    total = own.ru_utime + own.ru_stime + tools.ru_utime + tools.ru_stime
    print(f"{total / 60:.1f} min cpu, {int(wall // 60)} min {wall % 60:.0f} s wall, "
          f"{args.jobs} jobs")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

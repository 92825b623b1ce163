#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""

import argparse
import csv
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 900
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"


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


def selected(copy, test):
    """Names of the tests that run_tests.py -k test runs in the copy."""
    listing = subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "--list", "-k", test],
                             cwd=copy, capture_output=True, text=True)
    return listing.stdout.split() if listing.returncode == 0 else []


def outcome(copy, names):
    """'killed', 'survived' or 'no-build' from the results files of the named tests.

    A test with no results file could not run, and then the row is not
    counted as killed even when another of its tests failed.
    """
    if not names:
        return "no-build"
    killed = False
    for name in names:
        results = list((copy / "build" / name).glob("results_*.xml"))
        if not results:
            return "no-build"
        for path in results:
            cases = list(ET.parse(path).iter("testcase"))
            if not cases:
                return "no-build"
            if any(case.find("failure") is not None or case.find("error") is not None
                   for case in cases):
                killed = True
    return "killed" if killed else "survived"


def run(row):
    copy = prepare(row)
    if copy is None:
        return row["id"], "line-gone"
    # coverage is not needed here and only slows the builds
    env = dict(os.environ, SQ_COVERAGE="0")
    verdicts = []
    for test in row["test"].split():
        names = selected(copy, test)
        try:
            subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "-j", "1", "-k", test],
                           cwd=copy, capture_output=True, text=True, timeout=TIMEOUT, env=env)
        except subprocess.TimeoutExpired:
            verdicts.append("timeout")
            continue
        verdicts.append(outcome(copy, names))
    # a time-out or a test that could not run is never a kill
    for verdict in ("timeout", "no-build"):
        if verdict in verdicts:
            return row["id"], verdict
    if "killed" in verdicts:
        return row["id"], "killed"
    return row["id"], "survived"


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
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(pool.map(run, rows))
    known = known_survivors()
    bad = 0
    for row in rows:
        verdict = results[row["id"]]
        note = f"  known: {known[row['id']]}" if row["id"] in known else ""
        print(f"{row['id']} {verdict:10s} {row['file']}  ({row['test']}){note}")
        # a known survivor is excused only when it ran and survived
        if verdict != "killed" and not (verdict == "survived" and row["id"] in known):
            bad += 1
        if verdict == "killed" and row["id"] in known:
            print(f"{row['id']} is listed as a known survivor but was killed")
    killed = sum(v == "killed" for v in results.values())
    excused = sum(results[r["id"]] == "survived" and r["id"] in known for r in rows)
    print(f"{killed} of {len(rows)} killed, {excused} known survivors, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

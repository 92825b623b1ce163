#!/usr/bin/env python3
"""Merge the coverage of the last make test run and check it against the targets."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

DV = Path(__file__).resolve().parent
ROOT = DV.parent
BUILD = ROOT / "build"
OUT = BUILD / "coverage"
EXCLUSIONS = DV / "coverage_exclusions.txt"
KNOWN_MISSES = DV / "coverage_known_misses.txt"
COVER_LIST = ROOT / "rtl" / "sva" / "cover.f"
TARGET = 90.0

sys.path.insert(0, str(DV))


class CoverageError(Exception):
    pass


def expected_tests():
    import run_tests
    return [t["name"] for t in run_tests.discover()]


def data_files(partial=False):
    """Every test's coverage.dat, each written by the last full run."""
    stamp = BUILD / "test_run.json"
    if not stamp.exists():
        raise CoverageError(f"{stamp.relative_to(ROOT)} is missing, run make test first")
    run = json.loads(stamp.read_text())
    if not run.get("coverage"):
        raise CoverageError("the last test run was built without coverage (SQ_COVERAGE=0)")
    expected = [name for name in expected_tests() if not partial or name in run["tests"]]
    left_out = sorted(set(expected) - set(run["tests"]))
    if left_out:
        raise CoverageError(f"the last test run left out {len(left_out)} tests: {', '.join(left_out)}")
    files, problems = [], []
    for name in expected:
        path = BUILD / name / "coverage.dat"
        if not path.exists():
            problems.append(f"{name}: no coverage.dat")
        elif path.stat().st_mtime < run["start"]:
            problems.append(f"{name}: coverage.dat is older than the last test run")
        elif not (path.parent / "build_dir.txt").exists():
            problems.append(f"{name}: no build_dir.txt naming the build it ran on")
        else:
            files.append(path)
    if problems:
        raise CoverageError("coverage data missing or stale:\n  " + "\n  ".join(problems))
    return files


def build_folder(run_folder):
    """The Verilator build a test ran on, which several tests may share."""
    return Path((run_folder / "build_dir.txt").read_text().strip())


def verilator_coverage(*args):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage not found")
    result = subprocess.run([tool, *args], capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage {' '.join(args[:1])} failed:\n{result.stderr}")


def rtl_path(source):
    """Path relative to the root for an RTL file, None for testbench and checker files."""
    try:
        rel = Path(source).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None
    return rel if rel.startswith("rtl/") and not rel.startswith("rtl/sva/") else None


def read_lines(path):
    """Line counts of the RTL files from the DA records of verilator_coverage --write-info."""
    lines = defaultdict(dict)
    current = None
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            current = rtl_path(raw[3:])
        elif raw == "end_of_record":
            current = None
        elif raw.startswith("DA:"):
            if current is not None:
                number, count = raw[3:].split(",")[:2]
                line = int(number)
                lines[current][line] = lines[current].get(line, 0) + int(count)
        elif raw.split(":", 1)[0] not in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH",
                                          "BRDA", "BRF", "BRH"):
            raise CoverageError(f"unexpected line in {path.name}: {raw}")
    return lines


def read_points(path):
    """Branch points of the RTL files and covergroup bins from the merged data.

    A branch is one arm of an if or a ?: (Verilator's branch points), summed
    over every instance and parameter set of its source line.
    """
    branches = defaultdict(dict)
    bins = defaultdict(int)
    for raw in path.read_text().splitlines():
        if not raw.startswith("C '"):
            continue
        key, count = raw[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") == "covergroup":
            bins[fields["h"]] += int(count)
        elif fields.get("t") == "branch":
            source = rtl_path(fields["f"])
            if source is not None:
                point = (int(fields["l"]), int(fields["n"]), fields.get("o", ""))
                branches[source][point] = branches[source].get(point, 0) + int(count)
    return branches, bins


def read_exclusions():
    """Lines of the form 'path:first[-last] kind: reason', kind line, branch or all."""
    entries = []
    if not EXCLUSIONS.exists():
        return entries
    pattern = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all):\s*(.*)$")
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise CoverageError(f"{EXCLUSIONS.name}:{number}: cannot parse '{text}'")
        path, first, last, kind, reason = match.groups()
        if not reason:
            raise CoverageError(f"{EXCLUSIONS.name}:{number}: exclusion without a reason")
        if not (ROOT / path).exists():
            raise CoverageError(f"{EXCLUSIONS.name}:{number}: no file {path}")
        entries.append(dict(path=path, first=int(first), last=int(last or first), kind=kind,
                            reason=reason, where=number, used=0))
    return entries


def excluded(entries, path, line, kind):
    for entry in entries:
        if entry["path"] == path and entry["first"] <= line <= entry["last"] \
                and entry["kind"] in (kind, "all"):
            entry["used"] += 1
            return True
    return False


def read_known_misses():
    known = {}
    if KNOWN_MISSES.exists():
        for raw in KNOWN_MISSES.read_text().splitlines():
            text = raw.strip()
            if text and not text.startswith("#"):
                name, _, reason = text.partition(":")
                if not reason.strip():
                    raise CoverageError(f"{KNOWN_MISSES.name}: {name.strip()} has no reason")
                known[name.strip()] = reason.strip()
    return known


def declared_covergroups():
    names = set()
    for raw in COVER_LIST.read_text().splitlines():
        source = raw.split("//")[0].strip()
        if source:
            names.update(re.findall(r"^\s*covergroup\s+(\w+)", (ROOT / source).read_text(), re.M))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--partial", action="store_true",
                        help="report on the tests of a partial run, never a pass")
    args = parser.parse_args()
    try:
        files = data_files(args.partial)
        OUT.mkdir(parents=True, exist_ok=True)
        merged = OUT / "merged.dat"
        info = OUT / "merged.info"
        verilator_coverage("--write", str(merged), *map(str, files))
        verilator_coverage("--write-info", str(info), str(merged))
        annotated = OUT / "annotated"
        shutil.rmtree(annotated, ignore_errors=True)
        verilator_coverage("--annotate", str(annotated), "--annotate-min", "1", str(merged))
        lines = read_lines(info)
        branches, points = read_points(merged)
        exclusions = read_exclusions()
        known = read_known_misses()
        missing_groups = declared_covergroups() - {name.split(".")[0] for name in points}
    except CoverageError as error:
        print(f"coverage: {error}")
        return 1

    # A file with only instances and continuous assignments has no lines or
    # branches, so a file is checked against the sources each build read.
    rtl_files = sorted(p.relative_to(ROOT).as_posix() for p in (ROOT / "rtl").rglob("*.v"))
    built = set()
    for path in files:
        listing = build_folder(path.parent) / "Vtop__verFiles.dat"
        if listing.exists():
            built.update(rtl_path(name) for name in re.findall(r'^S .*"([^"]+)"$', listing.read_text(), re.M))
    never_built = [f for f in rtl_files if f not in built]
    structural = [f for f in rtl_files if f in built and f not in lines and f not in branches]

    # per file, after the exclusions
    per_file = {}
    missed = []
    for path in sorted(set(lines) | set(branches)):
        line_total = line_hit = branch_total = branch_hit = 0
        for line, count in sorted(lines[path].items()):
            if excluded(exclusions, path, line, "line"):
                continue
            line_total += 1
            line_hit += count > 0
            if count == 0:
                missed.append(f"{path}:{line} line")
        for (line, column, arm), count in sorted(branches[path].items()):
            if excluded(exclusions, path, line, "branch"):
                continue
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                missed.append(f"{path}:{line}:{column} branch {arm}")
        per_file[path] = (line_hit, line_total, branch_hit, branch_total)

    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for path, figures in per_file.items():
        unit = path.split("/")[1]
        for index, value in enumerate(figures):
            per_unit[unit][index] += value
    totals = [sum(f[i] for f in per_file.values()) for i in range(4)]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    report = []
    report.append("RTL line and branch coverage over make test")
    report.append("")
    report.append(f"{'unit':10s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    for unit, (lh, lt, bh, bt) in sorted(per_unit.items()):
        report.append(f"{unit:10s} {lh:7d} / {lt:5d} {percent(lh, lt):6.1f} "
                      f"{bh:7d} / {bt:5d} {percent(bh, bt):6.1f}")
    report.append(f"{'total':10s} {totals[0]:7d} / {totals[1]:5d} {line_percent:6.1f} "
                  f"{totals[2]:7d} / {totals[3]:5d} {branch_percent:6.1f}")
    report.append("")
    report.append("per file")
    for path, (lh, lt, bh, bt) in sorted(per_file.items()):
        report.append(f"  {path:40s} lines {percent(lh, lt):6.1f} ({lh}/{lt})  "
                      f"branches {percent(bh, bt):6.1f} ({bh}/{bt})")
    report.append("  no procedural code: " + ", ".join(structural))
    report.append("")
    report.append("exclusions")
    for entry in exclusions:
        report.append(f"  {entry['path']}:{entry['first']}-{entry['last']} {entry['kind']} "
                      f"({entry['used']} points): {entry['reason']}")
    report.append("")
    report.append("cover points")
    not_hit, fixed = [], []
    for name in sorted(points):
        count = points[name]
        state = "hit" if count else "not hit"
        note = f"  known: {known[name]}" if name in known and not count else ""
        report.append(f"  {state:8s} {count:9d}  {name}{note}")
        if not count and name not in known:
            not_hit.append(name)
        if count and name in known:
            fixed.append(name)
    unknown_known = sorted(set(known) - set(points))
    report.append("")
    report.append("lines and branches not hit")
    report += [f"  {item}" for item in missed]
    (OUT / "report.txt").write_text("\n".join(report) + "\n")

    hit_points = sum(1 for count in points.values() if count)
    print("\n".join(report[:len(per_unit) + 4]))
    print(f"cover points: {hit_points} of {len(points)} hit")
    for name in sorted(points):
        if not points[name]:
            print(f"  not hit: {name}" + (" (listed)" if name in known else ""))
    print(f"report: {(OUT / 'report.txt').relative_to(ROOT)}, "
          f"annotated sources: {annotated.relative_to(ROOT)}")

    failures = []
    if line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f} % is below {TARGET:.0f} %")
    if branch_percent < TARGET:
        failures.append(f"branch coverage {branch_percent:.1f} % is below {TARGET:.0f} %")
    if args.partial:
        failures.append("partial run, the figures cover only the tests of the last run")
    if missing_groups:
        failures.append("covergroups with no data: " + ", ".join(sorted(missing_groups)))
    if never_built:
        failures.append("RTL files that no test builds: " + ", ".join(never_built))
    for entry in exclusions:
        if not entry["used"]:
            failures.append(f"exclusion on line {entry['where']} of {EXCLUSIONS.name} matches nothing")
    for name in not_hit:
        failures.append(f"cover point not hit and not listed: {name}")
    for name in fixed:
        print(f"coverage: cover point listed as not hit but hit: {name}")
    for name in unknown_known:
        failures.append(f"{KNOWN_MISSES.name} names an unknown cover point: {name}")
    for text in failures:
        print(f"coverage: {text}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

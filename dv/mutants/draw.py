#!/usr/bin/env python3
"""Draw mutant lines at random and append them to the mutant table."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
RETIRED = TABLE.parent / "retired.txt"

# unit folder -> test run by `make mutants` for its rows
UNIT_TESTS = {
    "common": "common",
    "pcs": "pcs",
    "mac": "mac",
    "host": "host",
    "ptp": "ptp",
    "tod": "tod",
    "delay": "delay",
    "dmtd": "dmtd",
    "servo": "servo",
    "ctrl": "portsel fault_",
    "regs": "regs",
    "esmc": "esmc_rx esmc_state esmc_tx esmc_jump",
    "tc": "tc_unit tc_ingress",
}

# fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"\s\+\s", " - "),
    (r"\s-\s", " + "),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
    (r"\s\^\s", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|_state|valid|ready|enable|pending|busy|done)\b|"
                     r"(==|!=|&&|\|\|)")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|module|endmodule|input|output|inout|wire\s*\[|"
                  r"reg\s|localparam|parameter|function|endfunction|genvar|integer|begin\s*$|"
                  r"end\s*$|else\s*$|default|assert|property|for\s*\()")
# constant loads are mostly reset values, where a changed constant is often
# equivalent, so they are not drawn
CONSTANT_LOAD = re.compile(r"<=\s*(\{+[^;]*\{1'b[01]\}\}+|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;")


def changed_lines(revision):
    """Line numbers per file that are new or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    lines, current = {}, None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and current:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            start, count = int(added.group(1)), int(added.group(2) or 1)
            lines.setdefault(current, set()).update(range(start, start + count))
    return lines


def candidate_lines(units, changed=None):
    control, data = [], []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            rel = path.relative_to(ROOT)
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if changed is not None and number not in changed.get(str(rel), ()):
                    continue
                stripped = text.strip()
                if not stripped or SKIP.search(text) or CONSTANT_LOAD.search(text) or \
                        "<=" not in text and "=" not in text and "if" not in text:
                    continue
                if mutate(text) is None:
                    continue
                (control if CONTROL.search(text) else data).append(f"{rel}:{number}")
    return control, data


def mutate(text):
    """The line with the first operator of OPERATORS that applies to it, or None."""
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + \
                ("//" + comment if comment else "")
    return None


def shuf(items, count):
    if not items:
        return []
    out = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items), text=True,
                         capture_output=True, check=True).stdout
    return out.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=None,
                        help="control rows of the draw, half of --count by default")
    parser.add_argument("--units", nargs="+", choices=sorted(UNIT_TESTS), default=list(UNIT_TESTS),
                        help="unit folders to draw from, every unit by default")
    parser.add_argument("--changed-since", default=None, metavar="REVISION",
                        help="draw only from lines new or changed since this git revision")
    args = parser.parse_args()
    control_count = args.count // 2 if args.control is None else args.control
    rows = []
    if TABLE.exists():
        with open(TABLE, newline="") as handle:
            rows = list(csv.DictReader(handle))
    # a line already in the table is never drawn again
    taken = {(r["file"], r["old"]) for r in rows}
    changed = changed_lines(args.changed_since) if args.changed_since else None
    control, data = candidate_lines(args.units, changed)
    picks = [("control", p) for p in shuf(control, control_count)] + \
            [("data", p) for p in shuf(data, args.count - control_count)]
    # rows that left the table keep their numbers retired
    retired = [line.split(":")[0].strip() for line in RETIRED.read_text().splitlines()
               if line.strip() and not line.startswith("#")] if RETIRED.exists() else []
    next_id = max([int(r["id"][1:]) for r in rows] + [int(i[1:]) for i in retired],
                  default=0) + 1
    for kind, place in picks:
        rel, number = place.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        if (rel, text) in taken:
            continue
        unit = Path(rel).parts[1]
        rows.append({"id": f"M{next_id:02d}", "kind": kind, "file": rel, "old": text,
                     "new": mutate(text), "test": UNIT_TESTS[unit], "ci": "no"})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "kind", "file", "old", "new", "test", "ci"],
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# coverage.py: merge test coverage and check it per unit
# ============================================================================
"""Merges the coverage.dat files that the tests of make test leave in their
build folders with verilator_coverage, and checks line and branch coverage of
each RTL unit (rtl/<unit>/) and every cover point of the checkers.

A line counts once however many instances or builds hold it, and is hit when
any of them ran it. A branch is one arm of an if, case or conditional
operator. Points in dv/coverage/exclusions.txt are left out. The run fails
when a unit is under 90% of its lines or branches, a cover point or cover
bin was never hit, or data is missing.
"""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

BUILD_ROOT = os.environ.get("DW_BUILD_ROOT", "build/sim")
OUT_DIR = "build/coverage"
EXCLUSIONS = "dv/coverage/exclusions.txt"
CHECKERS = "dv/checkers"
RTL_DIR = "rtl"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Line points named after a statement block, the rest name a decision arm
BLOCK_KINDS = {"block"}


class Exclusion:
    def __init__(self, pattern, first, last, reason, text):
        self.pattern = pattern
        self.first = first
        self.last = last
        self.reason = reason
        self.text = text
        self.used = 0

    def covers(self, path, line):
        return fnmatch.fnmatch(path, self.pattern) and self.first <= line <= self.last


def read_exclusions(path, problems):
    exclusions = []
    if not os.path.isfile(path):
        problems.append(f"{path} is missing")
        return exclusions
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                problems.append(f"{path}:{number}: needs a file, a line range and a reason")
                continue
            pattern, lines, reason = fields
            match = re.fullmatch(r"(\d+)(?:-(\d+))?|\*", lines)
            if not match:
                problems.append(f"{path}:{number}: bad line range '{lines}'")
                continue
            if lines == "*":
                first, last = 0, sys.maxsize
            else:
                first = int(match.group(1))
                last = int(match.group(2) or first)
            exclusions.append(Exclusion(pattern, first, last, reason, line))
    return exclusions


def parse_point(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_points(path, problems):
    points = []
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                problems.append(f"{path}:{number}: line not understood")
                continue
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def statement_lines(fields):
    """Source lines of a line point, from its S field (for example 4-5,9)."""
    lines = []
    for part in fields.get("S", "").split(","):
        if re.fullmatch(r"\d+-\d+", part):
            first, last = map(int, part.split("-"))
            lines.extend(range(first, last + 1))
        elif part.isdigit():
            lines.append(int(part))
    return lines or [int(fields.get("l", "0"))]


def rtl_units():
    return sorted(name for name in os.listdir(RTL_DIR)
                  if os.path.isdir(os.path.join(RTL_DIR, name)) and name != "include")


def cover_sources():
    sources = []
    for path in sorted(glob.glob(os.path.join(CHECKERS, "**", "*.sv"), recursive=True)):
        with open(path) as handle:
            text = handle.read()
        if re.search(r"\bcover\s+property\b|\bcovergroup\b", text):
            sources.append(path)
    return sources


def has_points(unit):
    """A unit with no always block and no conditional operator gets no
    coverage point from Verilator."""
    for path in glob.glob(os.path.join(RTL_DIR, unit, "**", "*.v*"), recursive=True):
        with open(path) as handle:
            if re.search(r"\balways|\binitial\b|\?", handle.read()):
                return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int, default=4,
                        help="jobs for make test when no data exists")
    parser.add_argument("--unhit", metavar="UNIT", action="append", default=[],
                        help="also list the lines and branches of UNIT never hit")
    options = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

    data = sorted(glob.glob(os.path.join(BUILD_ROOT, "**", "coverage.dat"), recursive=True))
    if not data:
        print("coverage: no coverage data, running make test first")
        sys.stdout.flush()
        subprocess.run([sys.executable, "scripts/run_tests.py", "-j", str(options.jobs)])
        data = sorted(glob.glob(os.path.join(BUILD_ROOT, "**", "coverage.dat"), recursive=True))
    if not data:
        print(f"FAIL coverage: no coverage.dat under {BUILD_ROOT}")
        return 1

    # ========================================================================
    # Merge
    # ========================================================================

    os.makedirs(OUT_DIR, exist_ok=True)
    merged = os.path.join(OUT_DIR, "merged.dat")
    tests = sorted(os.path.relpath(os.path.dirname(path), BUILD_ROOT) for path in data)
    print(f"coverage: {len(data)} tests: {' '.join(tests)}")
    steps = [
        ["verilator_coverage", "--write", merged] + data,
        ["verilator_coverage", "--write-info", os.path.join(OUT_DIR, "merged.info"), merged],
        ["verilator_coverage", "--annotate-all", "--annotate", os.path.join(OUT_DIR, "annotated"),
         merged],
    ]
    for command in steps:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        if result.returncode != 0:
            print(f"FAIL coverage: {' '.join(command[:3])} exited with {result.returncode}")
            print(result.stdout[-2000:])
            return 1

    problems = []
    exclusions = read_exclusions(EXCLUSIONS, problems)
    points = read_points(merged, problems)
    if not points:
        problems.append(f"{merged} holds no coverage point")

    # ========================================================================
    # Lines and branches per unit
    # ========================================================================

    lines = {}
    branches = {}
    covers = {}

    def excluded(path, line):
        for exclusion in exclusions:
            if exclusion.covers(path, line):
                exclusion.used += 1
                return True
        return False

    for fields, count in points:
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            key = (path, int(fields.get("l", "0")), fields.get("n", ""), name)
            covers[key] = covers.get(key, 0) + count
            continue
        if not path.startswith(RTL_DIR + os.sep):
            continue
        unit = path.split(os.sep)[1]
        if kind == "line":
            for line in statement_lines(fields):
                if not excluded(path, line):
                    key = (unit, path, line)
                    lines[key] = lines.get(key, 0) + count
        if kind == "branch" or (kind == "line" and fields.get("o") not in BLOCK_KINDS):
            line = int(fields.get("l", "0"))
            if not excluded(path, line):
                key = (unit, path, line, fields.get("n", ""), fields.get("o", ""))
                branches[key] = branches.get(key, 0) + count

    report = []
    failed = False
    report.append(f"{'Unit':<8} {'Lines':>16} {'Branches':>16}  Verdict")
    for unit in rtl_units():
        line_keys = [key for key in lines if key[0] == unit]
        branch_keys = [key for key in branches if key[0] == unit]
        line_hit = sum(1 for key in line_keys if lines[key])
        branch_hit = sum(1 for key in branch_keys if branches[key])
        line_pct = percent(line_hit, len(line_keys))
        branch_pct = percent(branch_hit, len(branch_keys))
        if not line_keys and not branch_keys and not has_points(unit):
            verdict = "ok (no points)"
        elif not line_keys:
            verdict = "FAIL (no data)"
        elif line_pct < LINE_TARGET or (branch_keys and branch_pct < BRANCH_TARGET):
            verdict = "FAIL"
        else:
            verdict = "ok"
        failed |= not verdict.startswith("ok")
        report.append(f"{unit:<8} {line_pct:6.1f}% {line_hit:4d}/{len(line_keys):<4d}"
                      f" {branch_pct:6.1f}% {branch_hit:4d}/{len(branch_keys):<4d}  {verdict}")

    for unit in options.unhit:
        for key in sorted(key for key in lines if key[0] == unit and not lines[key]):
            report.append(f"  line never run: {key[1]}:{key[2]}")
        for key in sorted(key for key in branches if key[0] == unit and not branches[key]):
            report.append(f"  branch never taken: {key[1]}:{key[2]} {key[4]}")

    # ========================================================================
    # Cover points
    # ========================================================================

    unhit = sorted(key for key, count in covers.items() if count == 0)
    seen_files = {key[0] for key in covers}
    for source in cover_sources():
        if os.path.normpath(source) not in seen_files:
            problems.append(f"no cover point of {source} in the data (its tests did not run)")
    report.append("")
    report.append(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit")
    for path, line, _, name in unhit:
        report.append(f"  unhit: {path}:{line} {name}")

    for exclusion in exclusions:
        if not exclusion.used:
            report.append(f"note: exclusion matches nothing: {exclusion.text}")
    for problem in problems:
        report.append(f"FAIL coverage: {problem}")

    text = "\n".join(report)
    print(text)
    with open(os.path.join(OUT_DIR, "summary.txt"), "w") as handle:
        handle.write(f"tests: {' '.join(tests)}\n{text}\n")
    failed |= bool(unhit) or bool(problems)
    print(f"coverage: {'FAILED' if failed else 'passed'} (lines and branches at least "
          f"{LINE_TARGET:.0f}% per unit, every cover point hit)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

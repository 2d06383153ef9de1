#!/usr/bin/env python3
# ============================================================================
# pnr_report.py: summary and limit check of the layout runs
# ============================================================================

import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CLOCK_PERIOD = 2353.0


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return float(value)


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------


def synth_cells(path):
    # A hierarchical synthesis lists every module, and the design hierarchy
    # section gives the top with its submodules on its first line
    text = read_text(path)
    hierarchy = re.search(r"^=== design hierarchy ===$(.*)", text, re.MULTILINE | re.DOTALL)
    if hierarchy:
        match = re.search(r"^\s*(\d+)\s+\S+\s+\S+\s*$", hierarchy.group(1), re.MULTILINE)
    else:
        if len(re.findall(r"^=== .* ===$", text, re.MULTILINE)) != 1:
            raise ReportError(f"several modules and no design hierarchy in {path}")
        match = re.search(r"^\s*(\d+)\s+[\d.Ee+]+\s+cells\s*$", text, re.MULTILINE)
    if not match:
        raise ReportError(f"no cell count in {path}")
    return int(match.group(1))


CORNER_LINES = {
    "design": r"(\S+)",
    "clock period": r"(\S+)",
    "setup WC": r"(\S+) (\S+)",
    "hold WC": r"(\S+) (\S+)",
    "setup BC": r"(\S+) (\S+)",
    "hold BC": r"(\S+) (\S+)",
    "register-file macros": r"(\d+)",
    "write half-cycle WC": r"(\S+)",
    "ports in out": r"(\d+) (\d+)",
    "missing input delays": r"(\d+)",
    "missing output delays": r"(\d+)",
    "unrouted nets": r"(\d+)",
}
OPTIONAL_LINES = {"register-file macros", "write half-cycle WC"}


def corner_figures(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        for name, values in CORNER_LINES.items():
            match = re.fullmatch(re.escape(name) + r"\s+" + values, line)
            if match:
                break
        else:
            raise ReportError(f"cannot parse line {number} of {path}: {line!r}")
        if name in figures:
            raise ReportError(f"'{name}' twice in {path}")
        if name == "design":
            figures[name] = match.groups()
            continue
        try:
            numbers = [float(value) for value in match.groups()]
        except ValueError as error:
            raise ReportError(f"cannot parse '{name}' in {path}: {error}") from error
        if not all(math.isfinite(value) for value in numbers):
            raise ReportError(f"'{name}' in {path} is not a finite number: {line!r}")
        figures[name] = numbers
    for name in CORNER_LINES:
        if name not in figures and name not in OPTIONAL_LINES:
            raise ReportError(f"no '{name}' line in {path}")
    return figures


def read_run(name, work, nickname):
    reports = work / "reports" / PLATFORM / nickname / "base"
    logs = work / "logs" / PLATFORM / nickname / "base"

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    corners = corner_figures(reports / "pnr_corners.txt")

    return {
        "name": name,
        "synth cells": synth_cells(reports / "synth_stat.txt"),
        "cells": int(metric(finish, finish_path, "finish__design__instance__count__stdcell")),
        "macros": int(metric(finish, finish_path, "finish__design__instance__count__macros")),
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "utilization": metric(finish, finish_path, "finish__design__instance__utilization"),
        "drc": int(metric(route, route_path, "detailedroute__route__drc_errors")),
        "period": corners["clock period"][0],
        "setup WC": corners["setup WC"],
        "hold WC": corners["hold WC"],
        "setup BC": corners["setup BC"],
        "hold BC": corners["hold BC"],
        "unrouted": int(corners["unrouted nets"][0]),
        "ports": [int(value) for value in corners["ports in out"]],
        "missing delays": int(corners["missing input delays"][0] + corners["missing output delays"][0]),
    }


def limit_failures(run):
    failures = []
    if run["period"] != CLOCK_PERIOD:
        failures.append(f"clock period {run['period']} ps, not {CLOCK_PERIOD} ps")
    for check in ("setup WC", "hold WC", "setup BC", "hold BC"):
        worst, total = run[check]
        if worst < 0.0 or total < 0.0:
            failures.append(f"{check} slack {worst} ps, TNS {total} ps")
    if run["missing delays"] != 0:
        failures.append(f"{run['missing delays']} port delays missing (each data port needs a min and a max)")
    if run["unrouted"] != 0:
        failures.append(f"{run['unrouted']} unrouted nets")
    if run["drc"] != 0:
        failures.append(f"{run['drc']} router DRC violations")
    return failures


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", nargs=3, action="append", required=True,
                        metavar=("NAME", "WORK_HOME", "NICKNAME"))
    args = parser.parse_args()

    status = 0
    header = (f"{'run':<9} {'synth':>7} {'cells':>7} {'macros':>6} {'area um2':>9} {'util %':>6} "
              f"{'WC setup WNS/TNS':>17} {'WC hold WNS/TNS':>16} {'BC setup WNS/TNS':>17} "
              f"{'BC hold WNS/TNS':>16} {'unrouted':>8} {'DRC':>5}")
    print(header)
    for name, work, nickname in args.run:
        try:
            run = read_run(name, Path(work), nickname)
        except ReportError as error:
            print(f"{name:<9} FAIL: {error}")
            status = 1
            continue

        def pair(key):
            return f"{run[key][0]:.1f}/{run[key][1]:.1f}"

        print(f"{name:<9} {run['synth cells']:>7} {run['cells']:>7} {run['macros']:>6} "
              f"{run['area']:>9.1f} {run['utilization'] * 100:>6.1f} {pair('setup WC'):>17} "
              f"{pair('hold WC'):>16} {pair('setup BC'):>17} {pair('hold BC'):>16} "
              f"{run['unrouted']:>8} {run['drc']:>5}")
        for failure in limit_failures(run):
            print(f"{name:<9} FAIL: {failure}")
            status = 1

    print("pnr: PASS" if status == 0 else "pnr: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Layout figures"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"
FIGURE_LINES = {
    "setup_slack": re.compile(rf"^setup_slack (\w+) {NUMBER}$"),
    "hold_slack": re.compile(rf"^hold_slack (\w+) {NUMBER}$"),
    "setup_path": re.compile(r"^setup_path (\w+) (\S+) (\S+)$"),
    "hold_path": re.compile(r"^hold_path (\w+) (\S+) (\S+)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets (\d+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "area": re.compile(rf"^area {NUMBER}$"),
    "core_area": re.compile(rf"^core_area {NUMBER}$"),
    "utilization": re.compile(rf"^utilization {NUMBER}$"),
}
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|congestion information:|bbox\s*=|comment:|$)")


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    print(f"figures: reading {path}")
    return path.read_text().splitlines()


# Read the figures written at the end of the flow
def read_figures(path):
    figures = {}
    for number, line in enumerate(read_report(path), 1):
        for name, pattern in FIGURE_LINES.items():
            match = pattern.match(line.strip())
            if match:
                if name.endswith("_slack"):
                    figures[(name, match.group(1))] = float(match.group(2))
                elif name.endswith("_path"):
                    figures[(name, match.group(1))] = (match.group(2), match.group(3))
                else:
                    figures[name] = float(match.group(1))
                break
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}")
    per_corner = [name for name in FIGURE_LINES if name.endswith(("_slack", "_path"))]
    wanted = [(name, corner) for corner in CORNERS for name in per_corner]
    wanted += [name for name in FIGURE_LINES if name not in per_corner]
    missing = [name for name in wanted if name not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {missing}")
    return figures


# Count the violations in the router's last DRC report
def count_drc(path):
    count = 0
    for number, line in enumerate(read_report(path), 1):
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: line not understood: {line!r}")
        if line.strip().startswith("violation type:"):
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="reports folder of the flow")
    arguments = parser.parse_args()

    try:
        figures = read_figures(arguments.reports / "6_figures.rpt")
        drc = count_drc(arguments.reports / "5_route_drc.rpt")
    except (ReportError, OSError, ValueError) as error:
        print(f"figures: FAIL: {error}")
        return 2

    # Print the figures and compare each with its target
    misses = []
    rows = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[(f"{check}_slack", corner)]
            rows.append((f"worst {check} slack, {corner} (ps)", f"{slack:.1f}", slack >= 0))
            if slack < 0:
                start, end = figures[(f"{check}_path", corner)]
                print(f"figures: worst {check} path at {corner}: {start} to {end}")
    rows.append(("router DRC violations", str(drc), drc == 0))
    rows.append(("unrouted nets", str(int(figures["unrouted_nets"])), figures["unrouted_nets"] == 0))
    rows.append(("cells (fillers and taps apart)", str(int(figures["cells"])), True))
    rows.append(("macros", str(int(figures["macros"])), True))
    rows.append(("cell area (um2)", f"{figures['area']:.1f}", True))
    rows.append(("core area (um2)", f"{figures['core_area']:.1f}", True))
    rows.append(("utilization (%)", f"{figures['utilization']:.1f}", True))
    for name, value, met in rows:
        print(f"figures: {name:34} {value:>12}{'' if met else '   MISSED'}")
        if not met:
            misses.append(name)

    if misses:
        print(f"figures: FAIL: {', '.join(misses)}")
        return 1
    print("figures: PASS: every net routed, no DRC violation, no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())

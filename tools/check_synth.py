#!/usr/bin/env python3
"""Synthesis limit check

Reads the reports that tools/synth.tcl writes into a synthesis folder and fails
when the build misses its limit: the worst ideal slack, the count of endpoints
that fail the ideal timing, and the least slack of the estimated paths. It also
lists the estimated paths under the at-risk mark.
"""

import argparse
import pathlib
import re
import sys

PATH_LINE = re.compile(
    r"^Path from (\S+) to (\S+): starts at [-0-9.]+, arrives at [-0-9.]+, "
    r"is needed at [-0-9.]+, slack ([-0-9.]+)$"
)
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack ([-0-9.]+), from (\S+)$")
ENDPOINT_HEADER = "Endpoints that miss the clock by the ideal timing"
NO_ENDPOINT = "no path is found"
ESTIMATE_SHOWN = 4


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def worst_ideal_slack(folder):
    slacks = []
    for line in read(folder, "results.txt").splitlines():
        words = line.split()
        if words[:2] == ["worst", "slack"]:
            if len(words) != 3:
                raise ReportError(f"results.txt: unparsed line: {line}")
            slacks.append(float(words[2]))
    if len(slacks) != 1:
        raise ReportError(f"results.txt: {len(slacks)} worst slack lines, expected one")
    return slacks[0]


def failing_endpoints(folder):
    lines = read(folder, "at_risk.txt").splitlines()
    if ENDPOINT_HEADER not in lines:
        raise ReportError("at_risk.txt: no list of endpoints that fail the ideal timing")
    listed = [line for line in lines[lines.index(ENDPOINT_HEADER) + 1:] if line.strip()]
    if listed == [NO_ENDPOINT]:
        return []
    endpoints = []
    for line in listed:
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"at_risk.txt: unparsed line: {line}")
        endpoints.append((float(match.group(2)), match.group(1)))
    return sorted(endpoints)


def estimated_paths(folder):
    paths = []
    for line in read(folder, "estimate.txt").splitlines():
        if not line.startswith("Path from "):
            continue
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"estimate.txt: unparsed line: {line}")
        start, end, slack = match.groups()
        kind = ("register" if "/" in start else "port") + " to " + ("register" if "/" in end else "port")
        paths.append((float(slack), kind, start, end))
    if not paths:
        raise ReportError("estimate.txt: no path")
    return sorted(paths)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=pathlib.Path, help="synthesis output folder")
    parser.add_argument("--name", required=True, help="build name for the messages")
    parser.add_argument("--ideal", type=float, required=True,
                        help="least worst ideal slack in ps")
    parser.add_argument("--failing", type=int, required=True,
                        help="most endpoints that may fail the ideal timing")
    parser.add_argument("--estimate", type=float, required=True,
                        help="least slack in ps of every estimated path")
    parser.add_argument("--mark", type=float, default=60,
                        help="estimated slack in ps under which a path is listed as at risk")
    args = parser.parse_args()

    try:
        worst = worst_ideal_slack(args.folder)
        endpoints = failing_endpoints(args.folder)
        paths = estimated_paths(args.folder)
    except ReportError as error:
        print(f"check-synth: {args.name}: {error}")
        return 1

    if (worst < 0) != bool(endpoints):
        print(f"check-synth: {args.name}: worst slack {worst} ps disagrees with "
              f"{len(endpoints)} failing endpoints in at_risk.txt")
        return 1

    under = [path for path in paths if path[0] < args.mark]
    missed = [path for path in paths if path[0] < args.estimate]
    kinds = {}
    for slack, kind, _, _ in paths:
        kinds.setdefault(kind, []).append(slack)
    cut = [kind for kind, slacks in kinds.items() if len(slacks) >= ESTIMATE_SHOWN and max(slacks) < args.mark]

    print(f"check-synth: {args.name}: worst ideal slack {worst:.1f} ps (limit {args.ideal:g}), "
          f"{len(endpoints)} endpoints failing (limit {args.failing}), "
          f"least estimated slack {paths[0][0]:.1f} ps (limit {args.estimate:g})")
    for slack, endpoint in endpoints[:10]:
        print(f"check-synth:   ideal {slack:9.3f}  {endpoint}")
    if len(endpoints) > 10:
        print(f"check-synth:   and {len(endpoints) - 10} more, see {args.folder}/at_risk.txt")
    print(f"check-synth: {args.name}: {len(under)} shown estimated paths under the mark of {args.mark:g} ps")
    for slack, kind, start, end in under:
        print(f"check-synth:   estimate {slack:9.3f}  {kind}  {start} -> {end}")
    for kind in cut:
        print(f"check-synth:   {kind}: every shown path is under the mark, so more may be hidden")

    failures = []
    if worst < args.ideal:
        failures.append(f"worst ideal slack {worst:.1f} ps is under {args.ideal:g} ps")
    if len(endpoints) > args.failing:
        failures.append(f"{len(endpoints)} endpoints fail the ideal timing, more than {args.failing}")
    if missed:
        failures.append(f"{len(missed)} estimated paths are under {args.estimate:g} ps")
    for failure in failures:
        print(f"check-synth: {args.name}: FAILED: {failure}")
    if failures:
        return 1
    print(f"check-synth: {args.name}: within its limit")
    return 0


if __name__ == "__main__":
    sys.exit(main())

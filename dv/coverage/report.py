#!/usr/bin/env python3
"""Coverage report"""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def normal_path(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def read_data(path, root, points):
    """Add the counts of one Verilator coverage file to points"""
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage file")
        for number, text in enumerate(data, 2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number} cannot be parsed")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if pair:
                    key, _, value = pair.partition("\x02")
                    fields[key] = value
            kind = fields.get("t")
            if kind not in ("line", "branch"):
                continue
            try:
                key = (normal_path(fields["f"], root), int(fields["l"]), int(fields.get("n", "0")),
                       kind, fields.get("o", ""))
            except (KeyError, ValueError):
                fail(f"{path}:{number} lacks a file or line")
            entry = points.setdefault(key, [0, set()])
            entry[0] += int(match.group(2))
            span = fields.get("S")
            lines = set()
            if span:
                for part in span.split(","):
                    found = SPAN.match(part)
                    if not found:
                        fail(f"{path}:{number} has a line span '{span}' that cannot be parsed")
                    first = int(found.group(1))
                    last = int(found.group(2) or first)
                    lines.update(range(first, last + 1))
            entry[1].update(lines)


def read_exclusions(path):
    """Read 'pattern[:first-last] reason' lines"""
    rules = []
    with open(path, encoding="utf-8") as exclusions:
        for number, text in enumerate(exclusions, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            reason = reason.strip()
            if not reason:
                fail(f"{path}:{number} gives no reason")
            pattern, _, lines = where.partition(":")
            first, last = 1, sys.maxsize
            if lines:
                found = SPAN.match(lines)
                if not found:
                    fail(f"{path}:{number} has a line range '{lines}' that cannot be parsed")
                first = int(found.group(1))
                last = int(found.group(2) or first)
            rules.append((pattern, first, last, reason, number))
    return rules


def excluded(rules, path, line, used):
    for pattern, first, last, _, number in rules:
        if fnmatch.fnmatch(path, pattern) and first <= line <= last:
            used.add(number)
            return True
    return False


def read_plan_column(path, section, what):
    """Names in the first column of the first simple table below a section title of the test plan"""
    names = []
    with open(path, encoding="utf-8") as plan:
        lines = plan.read().splitlines()
    try:
        start = lines.index(section)
    except ValueError:
        fail(f"{path} has no '{section}' section")
    rules = 0
    for text in lines[start + 2:]:
        if text.startswith("="):
            rules += 1
            if rules == 3:
                break
            continue
        if rules == 2 and text and not text[0].isspace():
            names.append(text.split()[0])
    if not names:
        fail(f"{path} lists no {what}")
    return names


def read_plan_points(path):
    """Cover point names from the first column of the test plan's cover point table"""
    return read_plan_column(path, "Cover points", "cover points")


def read_point_counts(files):
    counts = defaultdict(int)
    for path in files:
        with open(path, encoding="utf-8") as points:
            for number, text in enumerate(points, 1):
                fields = text.split()
                if not fields:
                    continue
                if len(fields) != 2 or not fields[1].isdigit():
                    fail(f"{path}:{number} cannot be parsed: {text.strip()}")
                counts[fields[0]] += int(fields[1])
    return counts


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    first = previous = numbers[0]
    for number in numbers[1:]:
        if number != previous + 1:
            parts.append(f"{first}" if first == previous else f"{first}-{previous}")
            first = number
        previous = number
    parts.append(f"{first}" if first == previous else f"{first}-{previous}")
    return ",".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of coverage and cover point files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--source", default="rtl/", help="prefix of the files measured")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--require", action="append", default=[],
                        help="make target that must have left coverage data")
    parser.add_argument("--report", required=True)
    parser.add_argument("--holes", help="file for the uncovered lines and branches")
    arguments = parser.parse_args()
    root = os.getcwd()

    # Read every run's counts
    data_files = sorted(glob.glob(os.path.join(arguments.data, "*.dat")))
    point_files = sorted(glob.glob(os.path.join(arguments.data, "*.points")))
    if not data_files:
        fail(f"no coverage data in {arguments.data}")
    print(f"coverage: reading {len(data_files)} coverage files and {len(point_files)} cover point files")
    for target in arguments.require:
        if not any(os.path.basename(path).startswith(target + ".") for path in data_files):
            fail(f"no coverage data from {target}")
    points = {}
    for path in data_files:
        read_data(path, root, points)
    rules = read_exclusions(arguments.exclusions)
    used_rules = set()

    # Sort points into lines and branches of each source file
    branches = defaultdict(list)
    line_counts = defaultdict(dict)
    excluded_points = 0
    for (path, line, column, kind, comment), (count, span) in points.items():
        if not path.startswith(arguments.source):
            continue
        if excluded(rules, path, line, used_rules):
            excluded_points += 1
            continue
        if kind == "branch":
            branches[path].append((line, column, comment, count))
        for number in span or {line}:
            if excluded(rules, path, number, used_rules):
                continue
            line_counts[path][number] = min(count, line_counts[path].get(number, count))
    if not line_counts:
        fail(f"no lines of {arguments.source} in the coverage data")
    unused = [rule for rule in rules if rule[4] not in used_rules and rule[0].startswith(arguments.source)]
    for pattern, first, last, _, number in unused:
        print(f"coverage: exclusion at line {number} ({pattern}) matches nothing")

    # Count lines, branches and cover points
    plan_points = read_plan_points(arguments.plan)
    counts = read_point_counts(point_files)
    unknown = sorted(set(counts) - set(plan_points))

    report = []
    holes = []
    total_lines = total_hit_lines = total_branches = total_hit_branches = 0
    report.append(f"{'File':<32} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for path in sorted(set(line_counts) | set(branches)):
        lines = line_counts[path]
        hit_lines = sum(1 for count in lines.values() if count > 0)
        file_branches = branches[path]
        hit_branches = sum(1 for branch in file_branches if branch[3] > 0)
        total_lines += len(lines)
        total_hit_lines += hit_lines
        total_branches += len(file_branches)
        total_hit_branches += hit_branches
        line_share = 100.0 * hit_lines / len(lines) if lines else 100.0
        branch_share = 100.0 * hit_branches / len(file_branches) if file_branches else 100.0
        report.append(f"{path:<32} {hit_lines:>6}/{len(lines):<6} {line_share:6.1f} "
                      f"{hit_branches:>6}/{len(file_branches):<6} {branch_share:6.1f}")
        missed_lines = [number for number, count in lines.items() if count == 0]
        missed_branches = sorted((line, comment) for line, _, comment, count in file_branches if count == 0)
        if missed_lines or missed_branches:
            holes.append(f"{path}")
            if missed_lines:
                holes.append(f"  lines: {ranges(missed_lines)}")
            if missed_branches:
                holes.append("  branches: " + ", ".join(f"{line} {comment}" for line, comment in missed_branches))
    line_share = 100.0 * total_hit_lines / total_lines
    branch_share = 100.0 * total_hit_branches / total_branches if total_branches else 100.0
    report.append(f"{'Total':<32} {total_hit_lines:>6}/{total_lines:<6} {line_share:6.1f} "
                  f"{total_hit_branches:>6}/{total_branches:<6} {branch_share:6.1f}")

    report.append("")
    report.append("Exclusions")
    for pattern, first, last, reason, _ in rules:
        where = pattern if last == sys.maxsize else f"{pattern}:{first}-{last}"
        report.append(f"  {where}: {reason}")
    report.append(f"  {excluded_points} coverage points of {arguments.source} excluded")

    report.append("")
    report.append("Cover points")
    missed_points = [name for name in plan_points if counts.get(name, 0) == 0]
    for name in plan_points:
        report.append(f"  {name:<40} {counts.get(name, 0):>12}")
    for name in unknown:
        report.append(f"  {name:<40} {counts[name]:>12}  not in the test plan")
    hit_points = len(plan_points) - len(missed_points)

    report.append("")
    report.append("Uncovered lines and branches")
    report.extend(holes or ["  none"])

    summary = (f"lines {line_share:.1f}% ({total_hit_lines}/{total_lines}), "
               f"branches {branch_share:.1f}% ({total_hit_branches}/{total_branches}), "
               f"cover points {hit_points} of {len(plan_points)} hit")
    report.insert(0, f"Coverage of {arguments.source}: {summary}")
    report.insert(1, f"Targets: lines {arguments.line_target:.0f}%, branches {arguments.branch_target:.0f}%, "
                     f"every cover point hit")
    report.insert(2, f"Runs: {len(data_files)}")
    report.insert(3, "")
    os.makedirs(os.path.dirname(os.path.abspath(arguments.report)), exist_ok=True)
    with open(arguments.report, "w", encoding="utf-8") as output:
        output.write("\n".join(report) + "\n")
    if arguments.holes:
        with open(arguments.holes, "w", encoding="utf-8") as output:
            output.write(f"Uncovered lines and branches of {arguments.source} ({summary})\n")
            output.write("Branch lines name the if or case line; 'else' includes an if without an else.\n")
            output.write("\n".join(holes) + "\n")

    # Judge against the targets
    print("\n".join(report[:2]))
    print(f"coverage: report in {arguments.report}")
    problems = []
    if line_share < arguments.line_target:
        problems.append(f"line coverage {line_share:.1f}% is below {arguments.line_target:.0f}%")
    if branch_share < arguments.branch_target:
        problems.append(f"branch coverage {branch_share:.1f}% is below {arguments.branch_target:.0f}%")
    for name in missed_points:
        problems.append(f"cover point {name} was never hit")
    for name in unknown:
        problems.append(f"cover point {name} is counted but not in the test plan")
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        print("coverage: FAIL")
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Test plan against the test list, the make targets and the cover points"""

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import report  # noqa: E402

# Sections whose tables name tests of the list, by their name without the simulator suffix
LIST_SECTIONS = ("Unit tests", "Top-level tests")
# Sections whose tables name make targets
TARGET_SECTIONS = ("Longer runs", "Proofs", "Static checks and sign-off runs")
SIMULATOR_SUFFIXES = ("-sim", "-verilator")

# A cover checker names its points in lowercase words joined by hyphens, in the
# record calls or in a string table that they index
RECORD = re.compile(r"hl_cover_pkg::record\s*\(")
POINT = re.compile(r'"([a-z][a-z0-9]*(?:-[a-z0-9]+)+)"')
TARGET = re.compile(r"^([^#\t:][^:]*?)\s*::?(?!=)(.*)$")


def fail(message):
    print(f"check-test-plan: FAIL, {message}")
    sys.exit(1)


def plan_column(path, section):
    """First column of a section's table, through the coverage report's parser"""
    try:
        return report.read_plan_column(path, section, f"tests in '{section}'")
    except (OSError, SystemExit) as error:
        fail(f"the '{section}' table of {path} cannot be read ({error})")


def base_name(name):
    for suffix in SIMULATOR_SUFFIXES:
        if name.endswith(suffix):
            return name[:-len(suffix)]
    return name


def read_test_list(path):
    """Test names of the list, one 'name kind target expect' line each"""
    names = []
    if not os.path.isfile(path):
        fail(f"cannot read the test list {path}")
    with open(path, encoding="utf-8") as tests:
        for number, text in enumerate(tests, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 4:
                fail(f"{path}:{number} cannot be parsed: {text}")
            names.append(fields[0])
    if not names:
        fail(f"{path} lists no tests")
    return names


def read_cover_points(pattern):
    """Cover point names that the bound cover checkers record"""
    points = {}
    files = sorted(glob.glob(pattern))
    if not files:
        fail(f"no cover point files match {pattern}")
    for path in files:
        with open(path, encoding="utf-8") as source:
            text = source.read()
        if not RECORD.search(text):
            fail(f"{path} records no cover point")
        for name in POINT.findall(text):
            points[name] = path
    if not points:
        fail(f"no cover point is recorded in {pattern}")
    return points


def read_make_targets(makefile):
    """Targets that have a rule in the make database: a recipe or prerequisites"""
    try:
        result = subprocess.run(["make", "--no-print-directory", "-pRrq", "-f", makefile],
                                capture_output=True, text=True, check=False, timeout=120)
    except (OSError, subprocess.TimeoutExpired) as error:
        fail(f"cannot read the make database: {error}")
    lines = result.stdout.splitlines()
    if "# Files" not in lines:
        fail(f"make printed no database for {makefile}: {result.stderr.strip()[-300:]}")
    targets = set()
    name = None
    has_rule = False
    not_target = False
    for text in lines[lines.index("# Files"):]:
        if text.startswith("# files hash-table stats"):
            break
        if text == "# Not a target:":
            not_target = True
            continue
        match = TARGET.match(text)
        if match:
            if name and has_rule:
                targets.add(name)
            name, has_rule = match.group(1), bool(match.group(2).strip())
            if not_target or "/" in name or "%" in name:
                name = None
            not_target = False
            continue
        if name and (text.startswith("\t") or text.startswith("#  recipe to execute")):
            has_rule = True
    if name and has_rule:
        targets.add(name)
    if not targets:
        fail(f"no targets found in the make database of {makefile}")
    return targets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--tests", required=True, help="test list")
    parser.add_argument("--covers", required=True, help="glob of the cover checkers")
    parser.add_argument("--makefile", default="Makefile")
    arguments = parser.parse_args()
    problems = []

    # Read the plan's tables
    planned = {}
    for section in LIST_SECTIONS + TARGET_SECTIONS:
        names = plan_column(arguments.plan, section)
        print(f"check-test-plan: {arguments.plan}, {section}: {len(names)} rows")
        for name in names:
            planned.setdefault(section, set()).add(name.strip("`"))
    plan_points = report.read_plan_points(arguments.plan)
    print(f"check-test-plan: {arguments.plan}, Cover points: {len(plan_points)} rows")

    # Every test of the list is in the plan
    listed = read_test_list(arguments.tests)
    bases = {base_name(name) for name in listed}
    print(f"check-test-plan: {arguments.tests}: {len(listed)} entries, {len(bases)} tests without the "
          f"simulator suffix")
    list_planned = set().union(*(planned[section] for section in LIST_SECTIONS))
    for name in listed:
        if base_name(name) not in list_planned:
            problems.append(f"{name} of {arguments.tests} is not in the plan's test tables")

    # Every test the plan names exists
    for section in LIST_SECTIONS:
        for name in sorted(planned[section]):
            if name not in bases:
                problems.append(f"'{section}' names {name}, which is not in {arguments.tests}")
    targets = read_make_targets(arguments.makefile)
    print(f"check-test-plan: {arguments.makefile}: {len(targets)} make targets")
    for section in TARGET_SECTIONS:
        for name in sorted(planned[section]):
            if name not in targets:
                problems.append(f"'{section}' names {name}, which is not a make target")

    # Every cover point is in the plan, and every planned point exists
    points = read_cover_points(arguments.covers)
    print(f"check-test-plan: {arguments.covers}: {len(points)} cover points")
    for name, path in sorted(points.items()):
        if name not in plan_points:
            problems.append(f"cover point {name} of {path} is not in the plan")
    for name in plan_points:
        if name not in points:
            problems.append(f"the plan names cover point {name}, which no cover checker records")

    for problem in problems:
        print(f"check-test-plan: {problem}")
    if problems:
        fail(f"{len(problems)} problems")
    print("check-test-plan: PASS")


if __name__ == "__main__":
    main()

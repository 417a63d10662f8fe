#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import os
import csv
import pathlib
import resource
import shutil
import subprocess
import sys
import time


def copy_tree(destination):
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], check=True,
                           capture_output=True, text=True).stdout.split("\n")
    if destination.exists():
        shutil.rmtree(destination)
    for name in files:
        source = pathlib.Path(name)
        if not name or name.startswith("build/") or not source.is_file():
            continue
        target = destination / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def run_one(row, args):
    identifier = row["id"]
    waiver = row.get("waiver", "").strip()

    # Find the drawn line, following it if edits above it moved it
    path = pathlib.Path(row["file"])
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Take the nearest line with the same text; two equally near are ambiguous
        matches = sorted((abs(index + 1 - number), index + 1)
                         for index, text in enumerate(lines) if text.strip() == row["old"])
        if not matches or len(matches) > 1 and matches[0][0] == matches[1][0]:
            return identifier, "error", f"ERROR {identifier}: {row['file']} no longer has the line '{row['old']}'"
        number = matches[0][1]

    # Apply the fault to a copy
    work = pathlib.Path(args.work) / identifier
    copy_tree(work)
    mutated = work / row["file"]
    text = mutated.read_text().splitlines()
    text[number - 1] = text[number - 1].replace(row["old"], row["new"], 1)
    mutated.write_text("\n".join(text) + "\n")

    # Check that the mutant builds. slang reads a unit in well under a second, where a
    # Verilator lint took seconds for each row; warnings are not errors in either.
    lint = subprocess.run(["slang", "-q", "-Irtl/include", "--top", row["top"]] + row["files"].split(","),
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return identifier, "error", f"ERROR {identifier}: the mutant does not build"

    # Run the catching test
    log = work / "mutant.log"
    try:
        with log.open("w") as output:
            result = subprocess.run(["make", "--no-print-directory", row["test"], f"SIM_ERROR_LIMIT={args.error_limit}"],
                                    cwd=work,
                                    stdout=output, stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return identifier, "error", f"ERROR {identifier}: wall-clock time-out, which is not a kill"

    place = f"{row['file']}:{number}"
    if result.returncode != 0:
        return identifier, "killed", f"KILLED {identifier} {place} by {row['test']}"
    if waiver:
        return identifier, "killed", f"WAIVED {identifier} {place}: {waiver}"
    return identifier, "survived", f"SURVIVED {identifier} {place}: {row['old']} -> {row['new']}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    # End the catching test at its first error. One error already fails the run, and a
    # test that fails every clock would otherwise run on and write a log of many gigabytes.
    parser.add_argument("--error-limit", type=int, default=1)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--unit", nargs="*", default=None, help="run only the rows of these units")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    units = set()
    for line in pathlib.Path(args.units).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)

    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))

    selected = []
    skipped = []
    unselected = 0
    for row in rows:
        if args.only and row["id"] not in args.only or args.unit and row["unit"] not in args.unit:
            unselected += 1
            continue
        if row["unit"] not in units:
            skipped.append(row["id"])
            continue
        selected.append(row)

    start = time.monotonic()
    killed, survived, errors = [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for identifier, outcome, message in pool.map(lambda row: run_one(row, args), selected):
            print(message, flush=True)
            {"killed": killed, "survived": survived, "error": errors}[outcome].append(identifier)

    print()
    print(f"mutants not yet in CI: {' '.join(skipped) if skipped else 'none'}")
    if unselected:
        print(f"rows not selected in this run: {unselected}")
    if errors:
        print(f"errors: {' '.join(errors)}")
    if survived:
        print(f"survivors: {' '.join(survived)}")
    print(f"{len(killed)} passed, {len(survived) + len(errors)} failed")
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {time.monotonic() - start:.0f} s, {children.ru_utime + children.ru_stime:.0f} CPU-s")
    if not selected:
        print("no mutant ran", file=sys.stderr)
        return 1
    return 1 if survived or errors else 0


if __name__ == "__main__":
    sys.exit(main())

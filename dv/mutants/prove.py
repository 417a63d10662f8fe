#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the design with eqy."""

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys


def find_line(row):
    # Follow the drawn line as run.py does
    lines = pathlib.Path(row["file"]).read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return lines, number
    matches = sorted((abs(index + 1 - number), index + 1)
                     for index, text in enumerate(lines) if text.strip() == row["old"])
    if not matches or len(matches) > 1 and matches[0][0] == matches[1][0]:
        return lines, None
    return lines, matches[0][1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--id", required=True)
    parser.add_argument("--top", help="module to compare, the row's top unless named")
    parser.add_argument("--files", help="files of that module's build, the row's files unless named")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--work", default="build/mutants/prove")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    with open(args.table, newline="") as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    if args.id not in rows:
        print(f"FAIL {args.id}: no such row", file=sys.stderr)
        return 1
    row = rows[args.id]
    top = args.top or row["top"]
    files = (args.files or row["files"]).split(",")
    if row["file"] not in files:
        print(f"FAIL {args.id}: {row['file']} is not among the files compared", file=sys.stderr)
        return 1

    # Write the mutated copy of the drawn file
    lines, number = find_line(row)
    if number is None:
        print(f"FAIL {args.id}: {row['file']} no longer has the line '{row['old']}'", file=sys.stderr)
        return 1
    work = pathlib.Path(args.work).resolve() / args.id
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    mutated = work / "gate" / pathlib.Path(row["file"]).name
    mutated.parent.mkdir()
    mutated.write_text("\n".join(lines) + "\n")

    # Describe both designs to eqy, with memories mapped to registers, which its SAT strategy needs
    root = pathlib.Path.cwd()
    include = root / "rtl" / "include"
    gold = " ".join(str(root / name) for name in files)
    gate = " ".join(str(mutated) if name == row["file"] else str(root / name) for name in files)
    config = work / "mutant.eqy"
    config.write_text(
        "[gold]\n"
        f"read_verilog -sv -I{include} {gold}\n"
        f"prep -top {top}\n"
        "memory_map\n\n"
        "[gate]\n"
        f"read_verilog -sv -I{include} {gate}\n"
        f"prep -top {top}\n"
        "memory_map\n\n"
        "[strategy sat]\n"
        "use sat\n"
        f"depth {args.depth}\n")

    # Run the proof; only a PASS of every partition proves the row
    print(f"prove {args.id}: {row['file']}:{number} in {top}, depth {args.depth}", flush=True)
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(config)], cwd=work,
                            capture_output=True, text=True)
    log = work / "eqy.log"
    log.write_text(result.stdout + result.stderr)
    proven = result.stdout.count("Successfully proved equivalence of partition")
    passed = result.returncode == 0 and (work / "eqy" / "PASS").exists() and "DONE (PASS, rc=0)" in result.stdout
    print(f"prove {args.id}: {proven} partitions proven (log {log})")
    if not passed:
        print(f"FAIL {args.id}: not proved equivalent")
        return 1
    print(f"PASS {args.id}: equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())

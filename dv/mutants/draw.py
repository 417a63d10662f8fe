#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys

# Operators tried in order on a drawn line; the first that matches is used
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" ? ", " ? ~"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|enable|full|empty|pop|push|flush|dead|busy|token|select)\b")
# Reset branches and constant loads make weak faults, so they are not drawn
CONSTANT_LOAD = re.compile(r"<=\s*(\{[^{}]*\{\s*1'b[01]\s*\}\}|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;")
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire\s*\[|reg\s*\[|wire\s+\w+;|reg\s+\w+;|end|begin|\)|\(|$)")


def candidate_lines(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
            continue
        if "rst_n" in text or CONSTANT_LOAD.search(text) or re.match(r"^\s*for\s*\(", text):
            continue
        for old, new in OPERATORS:
            index = text.find(old)
            if old == "<=" and index >= 0 and re.match(r"^\s*\w+(\[[^\]]*\])?\s*<=", text):
                # A non-blocking assignment is not a compare
                rest = text.find("<=", index + 2)
                if rest < 0:
                    continue
                index = rest
            if index < 0:
                continue
            mutated = text[:index] + new + text[index + len(old):]
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((number, text, mutated, kind))
            break
    return rows


def shuf(lines, count, seed):
    # Draw with shuf, repeatable from the seed
    command = f"shuf -n {count} --random-source=<(yes {seed})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(lines) + "\n",
                            check=True, capture_output=True, text=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True,
                        help="unit:test:top:drawn files:other files of the unit's build")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--control", type=int,
                        help="rows to draw in control logic, half of the count unless given")
    args = parser.parse_args()

    # Leave out lines that already have a row, so a later draw only adds new lines
    table = pathlib.Path(args.table)
    taken = set()
    if table.exists():
        for line in table.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) > 8:
                taken.add((fields[5], fields[8]))

    pool = {"control": [], "data": []}
    faults = {}
    builds = {}
    skipped = 0
    for spec in args.unit:
        unit, target, top, drawn, others = spec.split(":")
        builds[unit] = (top, ",".join(name for name in drawn.split(",") + others.split(",") if name))
        for name in drawn.split(","):
            path = pathlib.Path(name)
            for number, old_text, new_text, kind in candidate_lines(path):
                if (name, old_text.strip()) in taken:
                    skipped += 1
                    continue
                key = f"{unit}\t{target}\t{name}\t{number}\t{kind}"
                pool[kind].append(key)
                faults[key] = (old_text.strip(), new_text.strip())

    if skipped:
        print(f"left out {skipped} lines that already have a row")

    # Draw half in control logic, half in data path, unless told otherwise
    control = args.count - args.count // 2 if args.control is None else args.control
    drawn = shuf(pool["control"], control, args.seed + "c") if control > 0 else []
    drawn += shuf(pool["data"], args.count - control, args.seed + "d")
    if len(drawn) < args.count:
        print(f"only {len(drawn)} lines could be drawn", file=sys.stderr)
        return 1

    new_table = not table.exists()
    with table.open("a") as handle:
        if new_table:
            handle.write("id\tunit\ttest\ttop\tfiles\tfile\tline\tkind\told\tnew\twaiver\n")
        for offset, row in enumerate(sorted(drawn)):
            unit, target, name, number, kind = row.split("\t")
            old_text, new_text = faults[row]
            top, files = builds[unit]
            handle.write("\t".join([
                f"M{args.first_id + offset:02d}", unit, target, top, files, name, number, kind,
                old_text, new_text, "",
            ]) + "\n")
            print(f"drew {name}:{number} ({kind}) {old_text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

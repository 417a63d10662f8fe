#!/usr/bin/env python3
"""Planted faults for the top-level checker."""

import shutil
import subprocess
import sys
from pathlib import Path

TOP = Path(__file__).resolve().parent
sys.path.insert(0, str(TOP.parent / "model"))
sys.path.insert(0, str(TOP))

import hl_check  # noqa: E402
from check_top import RUN_FILES  # noqa: E402
from hl_model import records  # noqa: E402

CHECKER = TOP / "check_top.py"

# Fault, the log it changes and the error kinds the checker must report
FAULTS = {
    "swap": ("two neighbouring tags of different channels swapped in ring.txt and memory.txt", {"order"}),
    "ring": ("two neighbouring tags swapped in ring.txt alone", {"ring"}),
    "address": ("one tag written one ring slot up in memory.txt", {"ring"}),
    "drop": ("one tag left out of ring.txt", {"loss"}),
    "count": ("one overflow record's count raised by one in ring.txt and memory.txt", {"loss"}),
}


class Logs:
    def __init__(self, folder):
        self.folder = folder
        self.ring = [text.split() for text in (folder / "ring.txt").read_text().splitlines() if text.strip()]
        self.memory = [text.split() for text in (folder / "memory.txt").read_text().splitlines() if text.strip()]

    def write(self):
        (self.folder / "ring.txt").write_text("".join(" ".join(fields) + "\n" for fields in self.ring))
        (self.folder / "memory.txt").write_text("".join(" ".join(fields) + "\n" for fields in self.memory))

    def record(self, position):
        return records.decode(int(self.ring[position][2], 16))

    def rewrite_memory(self, mapping):
        for fields in self.memory:
            fields[1] = mapping.get(fields[1], fields[1])


def tag_pair(logs):
    """Two neighbouring tags of different channels from the middle of the ring."""
    for position in range(len(logs.ring) // 2, len(logs.ring) - 1):
        first, second = logs.record(position), logs.record(position + 1)
        if first["type"] == second["type"] == "tag" and first["channel"] != second["channel"]:
            return position
    return None


def plant(logs, fault):
    """Plant one fault; give a line that says where, or None when the run has no place for it."""
    ring = logs.ring
    if fault in ("swap", "ring"):
        position = tag_pair(logs)
        if position is None:
            return None
        first, second = ring[position][2], ring[position + 1][2]
        ring[position][2], ring[position + 1][2] = second, first
        if fault == "swap":
            logs.rewrite_memory({first: second, second: first})
        return f"records {ring[position][1]} and {ring[position + 1][1]} of ring epoch {ring[position][0]}"
    if fault == "address":
        position = next((index for index in range(len(ring) // 2, len(ring)) if logs.record(index)["type"] == "tag"),
                        None)
        if position is None:
            return None
        moved = 0
        for fields in logs.memory:
            if fields[1] == ring[position][2]:
                fields[0] = str(int(fields[0]) + 1)
                moved += 1
        return f"record {ring[position][1]} of ring epoch {ring[position][0]}, {moved} writes moved" if moved else None
    if fault == "drop":
        position = next((index for index in range(len(ring) // 2, len(ring)) if logs.record(index)["type"] == "tag"),
                        None)
        if position is None:
            return None
        dropped = ring.pop(position)
        return f"record {dropped[1]} of ring epoch {dropped[0]}"
    if fault == "count":
        position = next((index for index in range(len(ring)) if logs.record(index)["type"] == "overflow"), None)
        if position is None:
            return None
        old = ring[position][2]
        new = f"{int(old, 16) + 1:016x}"
        ring[position][2] = new
        logs.rewrite_memory({old: new})
        return f"overflow record {ring[position][1]} of ring epoch {ring[position][0]}"
    raise ValueError(fault)


def main(argv=None):
    args = hl_check.arguments("Plant faults in copies of a passing top-level run and require the checker to fail.",
                              "run", "output folder of a passing testbench run",
                              more=[("output", "folder for the copies")], argv=argv)
    run = Path(args.run)
    output = Path(args.output)
    report = hl_check.Report("planted_faults")
    if hl_check.missing("planted_faults", run, RUN_FILES):
        return 1

    # Require the run to pass as it is, so every failure below comes from its fault
    result = subprocess.run([sys.executable, str(CHECKER), str(run)], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print(f"FAIL planted_faults: the checker exits with {result.returncode} on {run} as it is")
        return 1
    report.note(f"the checker passes {run} as it is")

    for fault, (description, kinds) in FAULTS.items():
        copy = output / f"{run.name}-fault-{fault}"
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(run, copy)
        logs = Logs(copy)
        where = plant(logs, fault)
        if where is None:
            report.error("fault", f"{fault}: the run has no place for this fault")
            continue
        logs.write()
        report.note(f"{fault}: {description}, at {where}")
        result = subprocess.run([sys.executable, str(CHECKER), str(copy)], capture_output=True, text=True)
        (copy / "check.log").write_text(result.stdout + result.stderr)
        found = {text.split(":")[0].split()[1] for text in result.stdout.splitlines() if text.startswith("ERROR ")}
        if result.returncode != 1 or "Traceback" in result.stderr:
            report.error("fault", f"{fault}: the checker exited with {result.returncode}, not 1 "
                         f"(log in {copy / 'check.log'})")
        elif not kinds & found:
            report.error("fault", f"{fault}: the checker failed with {sorted(found)}, none of {sorted(kinds)}")
        else:
            report.note(f"{fault}: the checker fails with errors of kind {', '.join(sorted(found))}")
        for text in result.stdout.splitlines():
            if text.startswith("ERROR "):
                print(f"  {text}")
    return hl_check.finish(report, "planted_faults")


if __name__ == "__main__":
    sys.exit(main())

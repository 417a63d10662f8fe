"""Checker reporting and exit codes."""

import argparse
from collections import defaultdict
from pathlib import Path


class Report:
    """Error count with a limit on the lines printed per kind of error."""

    def __init__(self, prefix="check", limit=12):
        self.prefix = prefix
        self.errors = 0
        self.limit = limit
        self.shown = defaultdict(int)
        self.compared = 0

    def error(self, kind, text):
        self.errors += 1
        self.shown[kind] += 1
        if self.shown[kind] <= self.limit:
            print(f"ERROR {kind}: {text}")
        elif self.shown[kind] == self.limit + 1:
            print(f"ERROR {kind}: further errors of this kind not shown")

    def note(self, text):
        print(f"{self.prefix}: {text}")

    def expect(self, kind, what, observed, expected):
        """Count one register value compared, and report it when it differs from the model."""
        self.compared += 1
        if observed != expected:
            self.error(kind, f"{what}: read 0x{observed:08x}, model 0x{expected:08x}")


def arguments(description, target, target_help=None, top=False, more=(), argv=None):
    """Parse the command line: the log or run folder, further (name, help) arguments, and for the top level the
    channel count, the simulator's name and the build's filter count."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument(target, help=target_help)
    for name, text in more:
        parser.add_argument(name, help=text)
    if top:
        parser.add_argument("--channels", type=int, default=16)
        parser.add_argument("--simulator", default="the simulator", help="name used in the clock rate line")
        parser.add_argument("--filters", type=int, default=None,
                            help="HFL_FILTERS of the build, when the run reads no BUILD_ID")
    return parser.parse_args(argv)


def missing(name, folder, files=()):
    """Print the FAIL line for the first input that does not exist; folder alone when files is empty."""
    paths = [Path(folder) / file for file in files] or [Path(folder)]
    for path in paths:
        if not path.exists():
            print(f"FAIL {name}: {path} is missing")
            return True
    return False


def clock_rate(run, clocks, simulator, report):
    """Print the clock rate from the wall-clock stamps the testbench run leaves."""
    run = Path(run)
    try:
        wall = float((run / "wall_end.txt").read_text()) - float((run / "wall_start.txt").read_text())
        print(f"check: clock rate under {simulator}: {clocks / wall:.0f} clocks per second "
              f"({clocks} clocks in {wall:.1f} s)")
    except (OSError, ValueError, TypeError, ZeroDivisionError):
        report.error("testbench", "no wall-clock stamps for the clock rate")


def finish(report, label, testbench_errors=0):
    """Count the testbench's own errors, print the PASS or FAIL line and give the exit code."""
    if testbench_errors:
        report.error("testbench", f"the testbench reported {testbench_errors} errors")
    if report.errors:
        print(f"FAIL {label}: {report.errors} errors")
        return 1
    print(f"PASS {label}")
    return 0


def read_host_log(path, notes=False):
    """Host writes paired in order with their responses, and reads, in log order.

    A write gets the response and the edge of the first B line that follows it
    without one. With notes, the testbench's X lines are kept as well.
    """
    items, writes = [], []
    with open(path) as stream:
        for text in stream:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "W":
                item = {"kind": "W", "edge": int(fields[1]), "address": int(fields[2], 16),
                        "data": int(fields[3], 16), "response": None, "done": None}
                items.append(item)
                writes.append(item)
            elif fields[0] == "B":
                pending = [item for item in writes if item["response"] is None]
                if pending:
                    pending[0]["response"] = int(fields[2])
                    pending[0]["done"] = int(fields[1])
            elif fields[0] == "R":
                items.append({"kind": "R", "edge": int(fields[1]), "address": int(fields[2], 16),
                              "data": int(fields[3], 16), "response": int(fields[4])})
            elif fields[0] == "X" and notes:
                items.append({"kind": "X", "edge": int(fields[1]), "name": fields[2]})
    return items

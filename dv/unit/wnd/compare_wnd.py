#!/usr/bin/env python3
"""Check a wander unit run: every register read against the model of the specification."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_check import Report  # noqa: E402
from hl_model import wander  # noqa: E402

PERIOD = wander.PERIOD
COUNT_MASK = wander.COUNT_MASK
CLOSE_MARGIN = 128
ENGINE_CLOCKS = 6724
# Clocks from a snapshot's copy to its interrupt pulse, either way
IRQ_SLACK = 2


class Run:
    """One run: its latched settings, its START and its windows."""

    def __init__(self, number, control, tau0, period, issued, done):
        self.number = number
        self.control = control
        self.tau0 = tau0
        self.period = period
        self.issued = issued
        self.done = done
        self.start = None
        self.base = None
        self.end = None
        self.end_issued = None
        self.raws = None
        self.results = None

    def pass_clock(self, window, lag):
        """First clock in which bus_horizon is at or past T_window."""
        return self.base + wander.START_LEAD + window * self.tau0 + (lag + PERIOD - 1) // PERIOD

    def closed_by(self, clock, lag, margin=0):
        """Windows closed by this clock: with a margin, surely closed; without, possibly closed."""
        if self.base is None:
            return 0
        last = clock
        if self.end is not None:
            last = min(last, self.end_issued if margin else self.end)
        last -= margin
        reach = last - self.pass_clock(0, lag)
        return max(0, reach // self.tau0) if reach >= 0 else 0

    def engine_idle(self, clock, lag):
        """No window of the run can have reached the engine in the engine's time before this clock."""
        if self.base is None:
            return True
        last = self.closed_by(clock + 8, lag)
        for window in range(max(1, last - 1), last + 1):
            passed = self.pass_clock(window, lag)
            if clock - CLOSE_MARGIN - ENGINE_CLOCKS <= passed <= clock + 8:
                return False
        return True


def parse_log(path, report):
    log = {"events": [], "ops": [], "irqs": [], "resets": [], "rises": [], "falls": [], "bases": {},
           "header": None, "end": None, "failures": []}
    with open(path) as stream:
        for number, text in enumerate(stream):
            fields = text.split()
            if not fields:
                continue
            kind = fields[0]
            try:
                if kind == "E":
                    log["events"].append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4], 16)))
                elif kind == "R":
                    log["ops"].append({"kind": "R", "issued": int(fields[1]), "done": int(fields[2]),
                                       "offset": int(fields[3], 16), "data": int(fields[4], 16) if "x" not in fields[4] else None,
                                       "error": int(fields[5])})
                elif kind == "W":
                    log["ops"].append({"kind": "W", "issued": int(fields[1]), "done": int(fields[2]),
                                       "offset": int(fields[3], 16), "data": int(fields[4], 16),
                                       "strobe": int(fields[5], 16), "error": int(fields[6])})
                elif kind == "S":
                    log["ops"].append({"kind": "S", "issued": int(fields[1]), "done": int(fields[1])})
                    log["resets"].append(int(fields[1]))
                elif kind == "I":
                    log["irqs"].append(int(fields[1]))
                elif kind == "BR":
                    log["rises"].append(int(fields[1]))
                elif kind == "BF":
                    log["falls"].append(int(fields[1]))
                elif kind == "BASE":
                    log["bases"][int(fields[1])] = (int(fields[2]), int(fields[3], 16))
                elif kind == "H":
                    log["header"] = (int(fields[1], 16), int(fields[2]))
                elif kind == "END":
                    log["end"] = (int(fields[1]), int(fields[2]))
                elif kind == "X":
                    log["failures"].append(" ".join(fields[1:]))
                else:
                    report.error("log", f"line {number + 1}: unknown record {kind}")
            except (ValueError, IndexError):
                report.error("log", f"line {number + 1}: unparsed: {text.strip()}")
    return log


def merge_strobe(old, data, strobe):
    value = old
    for byte in range(4):
        if strobe >> byte & 1:
            value = (value & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
    return value & 0xFFFFFFFF


def read_intended(path):
    intended = {}
    if path.exists():
        for text in path.read_text().splitlines():
            fields = text.split()
            intended[int(fields[0])] = [None if field == "-" else int(field) for field in fields[1:]]
    return intended


class Checker:
    def __init__(self, log, intended, report):
        self.log = log
        self.report = report
        self.intended = intended
        self.count0, self.lag = log["header"]
        self.control_word = 0
        self.tau0_word = wander.TAU0_RESET
        self.period = 0
        self.select = 0
        self.run = None
        self.running = False
        self.runs = []
        self.live_run = None
        self.start = 0
        self.snapshot = wander.Results.cleared()
        self.snapshot_pending = None
        self.pending_since = None
        self.irqs = sorted(log["irqs"])
        self.irq_index = 0
        self.snapshots = 0
        self.reads = 0
        self.compared = defaultdict(int)

    # Snapshot requests and interrupts in clock order
    def advance_irqs(self, clock):
        while self.irq_index < len(self.irqs) and self.irqs[self.irq_index] <= clock:
            irq = self.irqs[self.irq_index]
            self.irq_index += 1
            if self.pending_since is None:
                self.report.error("snapshot", f"interrupt at clock {irq} without a snapshot request")
                continue
            waited = irq - self.pending_since
            if waited > CLOSE_MARGIN + ENGINE_CLOCKS + 16:
                self.report.error("snapshot", f"snapshot requested at clock {self.pending_since} took {waited} clocks")
            self.take_snapshot(self.pending_since, irq)
            self.pending_since = None

    def take_snapshot(self, requested, irq):
        self.snapshots += 1
        run = self.live_run
        if run is None:
            self.snapshot = wander.Results.cleared()
            self.snapshot_pending = None
            return
        low = run.closed_by(requested, self.lag, CLOSE_MARGIN)
        high = run.closed_by(irq + IRQ_SLACK, self.lag)
        self.snapshot = None
        self.snapshot_pending = {"run": run, "low": low, "high": high, "reads": {}, "irq": irq}

    def resolve_snapshot(self):
        """The snapshot's window count comes from its SAMPLES and MISSING reads."""
        pending = self.snapshot_pending
        reads = pending["reads"]
        if not all(offset in reads for offset in (0x20, 0x24, 0x28, 0x2C)):
            return False
        samples = reads[0x20] | reads[0x24] << 32
        missing = reads[0x28] | reads[0x2C] << 32
        windows = samples + missing
        run = pending["run"]
        if not pending["low"] <= windows <= pending["high"]:
            self.report.error("snapshot", f"snapshot at clock {pending['irq']} holds {windows} windows of run "
                              f"{run.number}, expected {pending['low']} to {pending['high']}")
        self.ensure_windows(run, max(windows, pending["high"]))
        if windows >= len(run.results):
            self.report.error("snapshot", f"snapshot holds {windows} windows, more than the run's events give")
            windows = len(run.results) - 1
        self.snapshot = run.results[windows]
        self.snapshot_pending = None
        self.report.note(f"snapshot at clock {pending['irq']}: run {run.number}, {windows} windows "
                         f"({self.snapshot.samples} samples, {self.snapshot.missing} missing), "
                         f"MTIE(1000) {self.snapshot.mtie[1000]}, TDEV_COUNT(1000) {self.snapshot.tdev_count[1000]}")
        for offset, value in reads.items():
            self.compare_result(offset, value, pending["selects"][offset] if "selects" in pending else 0)
        return True

    def ensure_windows(self, run, windows):
        if run.raws is not None and len(run.raws) >= windows:
            return
        count = max(windows, 1) + 4
        run.raws = wander.raw_samples([(channel, falling, time) for _, channel, falling, time in self.log["events"]],
                                      run.control, run.start, run.tau0, count)
        run.results = wander.history(run.raws, run.period)
        intended = self.intended.get(run.number)
        if intended is not None:
            for index, (model, planned) in enumerate(zip(run.raws, intended)):
                if model != planned:
                    self.report.error("stimulus", f"run {run.number} window {index}: model raw TE {model}, "
                                      f"the stimulus meant {planned}")
                    break

    def compare_result(self, offset, value, select):
        expected = wander.result_registers(self.snapshot, select)[offset]
        self.compared["result"] += 1
        if value != expected:
            n = wander.WINDOWS[select] if select < len(wander.WINDOWS) else None
            self.report.error("result", f"offset 0x{offset:02x} (select {select}, n {n}): read 0x{value:08x}, "
                              f"model 0x{expected:08x}")

    # Register reads other than results
    def expected_read(self, op):
        offset = op["offset"]
        if offset == wander.CTRL:
            return (self.control_word & (wander.CTRL_FIELDS & ~1)) | int(self.running), 0xFFFFFFFF
        if offset == wander.TAU0:
            return self.tau0_word, 0xFFFFFFFF
        if offset == wander.PERIOD_REGISTER:
            return self.period, 0xFFFFFFFF
        if offset == wander.SNAPSHOT:
            return 0, 0xFFFFFFFF
        if offset == wander.STATUS:
            return self.expected_status(op)
        if offset == wander.START_LO:
            return self.start & 0xFFFFFFFF, 0xFFFFFFFF
        if offset == wander.START_HI:
            return self.start >> 32, 0xFFFFFFFF
        if offset == wander.SELECT:
            return self.select, 0xFFFFFFFF
        if offset == wander.N_REGISTER:
            return (wander.WINDOWS[self.select] if self.select < len(wander.WINDOWS) else 0), 0xFFFFFFFF
        return None, 0

    def expected_status(self, op):
        value = int(self.running)
        known = 0x1
        irq_inside = any(op["issued"] - IRQ_SLACK <= irq <= op["done"] + IRQ_SLACK for irq in self.irqs)
        if not irq_inside:
            known |= 0x2
            if self.pending_since is not None:
                value |= 0x2
        run = self.live_run
        idle = run is None or (run.engine_idle(op["issued"], self.lag) and run.engine_idle(op["done"], self.lag))
        if idle:
            known |= 0x4
        return value, known | 0xFFFFFFF8

    def check(self):
        report = self.report
        ops = self.log["ops"]
        falls = sorted(self.log["falls"])
        bases = self.log["bases"]
        reset_at = None
        select_at = {}
        for index, op in enumerate(ops):
            self.advance_irqs(op["issued"])
            kind = op["kind"]
            if kind == "S":
                self.soft_reset(op["issued"])
                reset_at = op["issued"]
                continue
            offset = op["offset"]
            mapped = offset <= wander.LAST
            if op["error"] != (0 if mapped else 1):
                report.error("response", f"{'write' if kind == 'W' else 'read'} of offset 0x{offset:02x} at clock "
                             f"{op['issued']}: error {op['error']}")

            # Accesses that arrive during a soft reset are answered after it
            if reset_at is not None:
                following = [fall for fall in falls if fall >= reset_at]
                if following and op["issued"] < following[0] and op["done"] < following[0]:
                    report.error("reset", f"access at clock {op['issued']} answered at {op['done']}, "
                                 f"before the soft reset ended at {following[0]}")
                if following and op["issued"] == following[0]:
                    self.compared["first clock after reset"] += 1

            if kind == "W":
                self.write(op, index, bases)
                self.advance_irqs(op["done"])
                continue

            # Reads
            self.reads += 1
            self.advance_irqs(op["done"])
            if not mapped:
                continue
            if op["data"] is None:
                report.error("read", f"read of 0x{offset:02x} at clock {op['issued']} returned unknown data")
                continue
            if wander.SAMPLES_LO <= offset <= wander.LAST and offset != wander.N_REGISTER:
                if self.snapshot_pending is not None:
                    self.snapshot_pending["reads"][offset] = op["data"]
                    self.snapshot_pending.setdefault("selects", {})[offset] = self.select
                    self.resolve_snapshot()
                else:
                    self.compare_result(offset, op["data"], self.select)
                continue
            expected, known = self.expected_read(op)
            self.compared["register"] += 1
            if (op["data"] ^ expected) & known:
                report.error("register", f"offset 0x{offset:02x} at clock {op['issued']}: read 0x{op['data']:08x}, "
                             f"expected 0x{expected:08x} under mask 0x{known:08x}")
        self.advance_irqs(1 << 62)
        if self.pending_since is not None:
            report.error("snapshot", f"snapshot requested at clock {self.pending_since} never finished")
        if self.snapshot_pending is not None:
            report.error("snapshot", "the last snapshot was never read")
        report.note(f"{len(self.runs)} runs, {self.snapshots} snapshots, {self.reads} reads, "
                    f"{self.compared['result']} result words and {self.compared['register']} other registers "
                    f"compared, {self.compared['first clock after reset']} accesses in the first clock after a "
                    f"soft reset")

    def write(self, op, index, bases):
        offset, data, strobe = op["offset"], op["data"], op["strobe"]
        if offset == wander.CTRL:
            word = merge_strobe(self.control_word | int(self.running), data, strobe)
            enable = word & 1
            if enable and not self.running:
                self.start_run(op, word, bases)
            elif not enable and self.running:
                self.running = False
                self.run.end = op["done"]
                self.run.end_issued = op["issued"]
            self.control_word = word & wander.CTRL_FIELDS & ~1
        elif offset == wander.TAU0:
            self.tau0_word = wander.tau0_written(merge_strobe(self.tau0_word, data, strobe) & 0x07FFFFFF)
        elif offset == wander.PERIOD_REGISTER:
            self.period = merge_strobe(self.period, data, strobe)
        elif offset == wander.SELECT:
            self.select = merge_strobe(self.select, data, strobe) & 0xF
        elif offset == wander.SNAPSHOT and strobe & 1 and data & 1:
            if self.pending_since is None:
                self.pending_since = op["issued"]

    def start_run(self, op, word, bases):
        number = len(self.runs)
        run = Run(number, wander.Control.decode(word), wander.tau0_clocks(self.tau0_word), self.period,
                  op["issued"], op["done"])
        if number not in bases:
            self.report.error("start", f"run {number} started at clock {op['issued']} but its START was never read")
            run.base = op["issued"]
            run.start = (self.count0 + run.base + wander.START_LEAD) & COUNT_MASK
        else:
            run.base, run.start = bases[number]
        earliest = (self.count0 + op["issued"] + wander.START_LEAD) & COUNT_MASK
        offset = (run.start - earliest) & COUNT_MASK
        if offset > op["done"] - op["issued"]:
            self.report.error("start", f"run {number}: START 0x{run.start:012x}, the write was taken between counts "
                              f"0x{(self.count0 + op['issued']) & COUNT_MASK:012x} and "
                              f"0x{(self.count0 + op['done']) & COUNT_MASK:012x}")
        self.report.note(f"run {number} from clock {op['issued']}: START 0x{run.start:012x}, tau0 {run.tau0} clocks, "
                         f"P {run.period}, tested {run.control.tested}/{run.control.tested_falling}, reference "
                         f"{run.control.reference}/{run.control.reference_falling}")
        self.runs.append(run)
        self.run = run
        self.live_run = run
        self.running = True
        self.start = run.start

    def soft_reset(self, clock):
        if self.running:
            self.run.end = clock
            self.run.end_issued = clock
        self.running = False
        self.live_run = None
        self.start = 0
        self.snapshot = wander.Results.cleared()
        self.snapshot_pending = None
        self.pending_since = None
        # Interrupts up to the reset's end belong to requests it cancelled
        falls = [fall for fall in self.log["falls"] if fall >= clock]
        end = falls[0] if falls else clock + 8
        while self.irq_index < len(self.irqs) and self.irqs[self.irq_index] <= end:
            self.report.note(f"interrupt at clock {self.irqs[self.irq_index]} around the soft reset at {clock}")
            self.irq_index += 1


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a wander unit run against the model.")
    parser.add_argument("log", type=Path)
    parser.add_argument("--intended", type=Path)
    args = parser.parse_args(argv)
    report = Report(limit=15)
    if not args.log.exists():
        print(f"FAIL compare_wnd: {args.log} is missing")
        return 1
    log = parse_log(args.log, report)
    if log["header"] is None or log["end"] is None:
        print(f"FAIL compare_wnd: {args.log} has no header or did not finish")
        return 1
    for text in log["failures"]:
        report.error("testbench", text)
    if log["end"][1]:
        report.error("testbench", f"the testbench reported {log['end'][1]} errors")
    intended = read_intended(args.intended) if args.intended else {}
    print(f"check: {args.log}: {len(log['events'])} bus events, {len(log['ops'])} register steps, "
          f"{len(log['irqs'])} interrupts, {log['end'][0]} clocks")
    Checker(log, intended, report).check()
    if report.errors:
        print(f"FAIL compare_wnd {args.log.stem}: {report.errors} errors")
        return 1
    print(f"PASS compare_wnd {args.log.stem}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

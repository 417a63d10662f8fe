"""Wander checks of the top-level runs: every wander register read against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hl_check import read_host_log  # noqa: E402
from hl_model import wander  # noqa: E402

TESTS = ("wander", "wander-absent", "errors-wander", "load_guard")
BASE = wander.BASE
SPAN = 0x100
REG_BUILD_ID = 0x00000
REG_SOFT_RESET = 0x0000C
RESET_ANALYSIS = 1 << 4
RESP_OKAY = 0
RESP_SLVERR = 2
BUILD_HAS_WND = 1 << 9
# Clocks from a tick to the window surely closed: horizon lag, bus settle, closing and register path
CLOSE_CLOCKS = 300
# Clocks from an accepted AXI write to the unit taking it
WRITE_CLOCKS = 24


def handles(test_name):
    return test_name in TESTS



def in_range(address):
    return BASE <= address < BASE + SPAN


class Run:
    def __init__(self, number, control, tau0, period, edge):
        self.number = number
        self.control = control
        self.tau0 = tau0
        self.period = period
        self.edge = edge
        self.start = None
        self.stop = None
        self.stop_done = None
        self.results = None

    def windows_closed(self, count, margin):
        """Windows whose end tick lies margin clocks or more before this count."""
        if self.start_unwrapped is None:
            return 0
        reach = count - margin - self.start_unwrapped
        return max(0, reach // self.tau0) if reach >= 0 else 0


class Replay:
    def __init__(self, events, settings, expected, report):
        self.settings = settings
        self.report = report
        self.events = [(entry.channel, entry.falling, entry.time) for entry in expected if entry.selected]
        self.control_word = 0
        self.tau0_word = wander.TAU0_RESET
        self.period = 0
        self.select = 0
        self.running = False
        self.run = None
        self.live = None
        self.runs = []
        self.start = 0
        self.snapshot = wander.Results.cleared()
        self.pending = None
        self.compared = 0
        self.missing_kinds = {"reference": 0, "tested": 0}

    def count(self, edge):
        return self.settings.count(edge)[0]

    def results_of(self, run, windows):
        if run.results is None or len(run.results) <= windows:
            run.raws = wander.raw_samples(self.events, run.control, run.start, run.tau0, windows + 4)
            run.results = wander.history(run.raws, run.period)
        return run.results[windows]

    def write(self, access):
        address, data = access["address"], access["data"]
        offset = address - BASE
        if address == REG_SOFT_RESET and data & RESET_ANALYSIS:
            if self.running:
                self.run.stop = access["edge"]
                self.run.stop_done = access["done"]
            self.running = False
            self.live = None
            self.start = 0
            self.snapshot = wander.Results.cleared()
            self.pending = None
            return
        if not in_range(address):
            return
        if offset == wander.CTRL:
            enable = data & 1
            if enable and not self.running:
                self.start_run(access, data)
            elif not enable and self.running:
                self.running = False
                self.run.stop = access["edge"]
                self.run.stop_done = access["done"]
            self.control_word = data & wander.CTRL_FIELDS & ~1
        elif offset == wander.TAU0:
            self.tau0_word = wander.tau0_written(data & 0x07FFFFFF)
        elif offset == wander.PERIOD_REGISTER:
            self.period = data
        elif offset == wander.SELECT:
            self.select = data & 0xF
        elif offset == wander.SNAPSHOT and data & 1:
            if self.pending is None:
                self.pending = {"request": access["edge"], "run": self.live, "reads": {}, "selects": {},
                                "complete": None}

    def start_run(self, access, data):
        run = Run(len(self.runs), wander.Control.decode(data), wander.tau0_clocks(self.tau0_word), self.period,
                  access["edge"])
        run.start_unwrapped = None
        self.runs.append(run)
        self.run = run
        self.live = run
        self.running = True
        self.start = None

    def take_start(self, access):
        """The first reads of WND_START after a start give the run's START."""
        run = self.run
        if run is None or run.start is not None or not self.running:
            return False
        offset = access["address"] - BASE
        if offset == wander.START_LO:
            run.start_low = access["data"]
        elif offset == wander.START_HI and hasattr(run, "start_low"):
            run.start = (access["data"] & 0x3FFF) << 32 | run.start_low
            self.start = run.start
            count = self.count(run.edge)
            lead = (run.start - count) & wander.COUNT_MASK
            run.start_unwrapped = count + lead
            self.report.note(f"wander run {run.number}: START {run.start} from the write at edge {run.edge} "
                             f"(count {count}), tau0 {run.tau0}, P {run.period}, tested "
                             f"{run.control.tested}/{run.control.tested_falling}, reference "
                             f"{run.control.reference}/{run.control.reference_falling}")
            if not wander.START_LEAD <= lead <= wander.START_LEAD + WRITE_CLOCKS:
                self.report.error("wander", f"run {run.number}: START is {lead} counts after the starting write, "
                                  f"expected 64 plus the register path")
            return True
        return False

    def snapshot_done(self, edge):
        pending = self.pending
        pending["complete"] = edge
        run = pending["run"]
        if run is None:
            self.snapshot = wander.Results.cleared()
            self.pending = None
            return
        request_count = self.count(pending["request"])
        done_count = self.count(edge)
        if run.stop is not None:
            request_count = min(request_count, self.count(run.stop))
            done_count = min(done_count, self.count(run.stop_done if run.stop_done is not None else run.stop)
                             + WRITE_CLOCKS)
        pending["low"] = run.windows_closed(request_count, CLOSE_CLOCKS)
        pending["high"] = run.windows_closed(done_count, 0)

    def result_read(self, access):
        offset = access["address"] - BASE
        pending = self.pending
        if pending is not None and pending.get("complete") is not None:
            pending["reads"][offset] = access["data"]
            pending["selects"][offset] = self.select
            reads = pending["reads"]
            if all(word in reads for word in (0x20, 0x24, 0x28, 0x2C)):
                windows = (reads[0x20] | reads[0x24] << 32) + (reads[0x28] | reads[0x2C] << 32)
                run = pending["run"]
                if run is None:
                    self.snapshot = wander.Results.cleared()
                else:
                    if not pending["low"] <= windows <= pending["high"]:
                        self.report.error("wander", f"snapshot requested at edge {pending['request']} holds "
                                          f"{windows} windows of run {run.number}, expected {pending['low']} to "
                                          f"{pending['high']}")
                    self.snapshot = self.results_of(run, windows)
                    self.count_missing(run, windows)
                    self.report.note(f"wander snapshot requested at edge {pending['request']}: run {run.number}, "
                                     f"{windows} windows, {self.snapshot.samples} samples, "
                                     f"{self.snapshot.missing} missing, TE {self.snapshot.te}, "
                                     f"MTIE(1) {self.snapshot.mtie[1]}, MTIE(5) {self.snapshot.mtie[5]}")
                self.pending = None
                for word, value in reads.items():
                    self.compare_result(word, value, pending["selects"][word], access["edge"])
            return
        self.compare_result(offset, access["data"], self.select, access["edge"])

    def count_missing(self, run, windows):
        origin = wander.tick(run.start, run.tau0, 0)
        span = run.tau0 * wander.PERIOD
        for index, raw in enumerate(run.raws[:windows]):
            if raw is not None:
                continue
            low = index * span
            has_reference = any(channel == run.control.reference and falling == run.control.reference_falling
                                and low <= ((time - origin) & wander.TIME_MASK) < low + span
                                for channel, falling, time in self.events)
            self.missing_kinds["tested" if has_reference else "reference"] += 1

    def compare_result(self, offset, value, select, edge):
        expected = wander.result_registers(self.snapshot, select)[offset]
        self.compared += 1
        if value != expected:
            self.report.error("wander", f"WND offset 0x{offset:02x} (select {select}) read at edge {edge}: "
                              f"0x{value:08x}, model 0x{expected:08x}")

    def other_read(self, access):
        offset = access["address"] - BASE
        value = access["data"]
        expected, mask = None, 0xFFFFFFFF
        if offset == wander.CTRL:
            expected = self.control_word | int(self.running)
        elif offset == wander.TAU0:
            expected = self.tau0_word
        elif offset == wander.PERIOD_REGISTER:
            expected = self.period
        elif offset == wander.SNAPSHOT:
            expected = 0
        elif offset == wander.SELECT:
            expected = self.select
        elif offset == wander.N_REGISTER:
            expected = wander.WINDOWS[self.select] if self.select < len(wander.WINDOWS) else 0
        elif offset in (wander.START_LO, wander.START_HI):
            if self.start is None:
                return
            expected = self.start & 0xFFFFFFFF if offset == wander.START_LO else self.start >> 32
        elif offset == wander.STATUS:
            expected, mask = int(self.running), 0xFFFFFFF9
            if self.pending is not None and self.pending.get("complete") is None and not value & 2:
                self.snapshot_done(access["edge"])
            if self.live is None:
                mask = 0xFFFFFFFF
        if expected is None:
            return
        self.compared += 1
        if (value ^ expected) & mask:
            self.report.error("wander", f"WND offset 0x{offset:02x} read at edge {access['edge']}: 0x{value:08x}, "
                              f"expected 0x{expected:08x} under mask 0x{mask:08x}")


def check_absent(accesses, report):
    checked = 0
    for access in accesses:
        if access["kind"] == "R" and access["address"] == REG_BUILD_ID and access["data"] & BUILD_HAS_WND:
            report.error("wander", f"BUILD_ID 0x{access['data']:08x} has HAS_WND set")
        if in_range(access["address"]):
            checked += 1
            if access["response"] != RESP_SLVERR:
                report.error("wander", f"{'write' if access['kind'] == 'W' else 'read'} of 0x{access['address']:05x} "
                             f"at edge {access['edge']}: response {access['response']}, expected SLVERR")
    if checked < 2 * SPAN // 4:
        report.error("wander", f"only {checked} accesses to the wander range in the build without it")
    report.note(f"wander range: {checked} accesses answered SLVERR in the build without the unit")


def replay_accesses(replay, accesses, report):
    """Replay the host's accesses in log order, comparing every wander register read with the model."""
    for access in accesses:
        address = access["address"]
        if access["kind"] == "W":
            if in_range(address) and access["response"] != (RESP_OKAY if address - BASE <= wander.LAST else RESP_SLVERR):
                report.error("wander", f"write of 0x{address:05x} at edge {access['edge']}: response "
                             f"{access['response']}")
            replay.write(access)
            continue
        if address == REG_BUILD_ID and not access["data"] & BUILD_HAS_WND:
            report.error("wander", f"BUILD_ID 0x{access['data']:08x} has HAS_WND clear")
        if not in_range(address):
            continue
        offset = address - BASE
        if access["response"] != (RESP_OKAY if offset <= wander.LAST else RESP_SLVERR):
            report.error("wander", f"read of 0x{address:05x} at edge {access['edge']}: response {access['response']}")
            continue
        if offset > wander.LAST:
            continue
        if replay.take_start(access):
            replay.compared += 1
            continue
        if wander.SAMPLES_LO <= offset <= wander.LAST and offset != wander.N_REGISTER:
            replay.result_read(access)
        else:
            replay.other_read(access)


def check(run, events, settings, expected, report):
    path = Path(run) / "events.txt"
    accesses = read_host_log(path)
    if events.test == "wander-absent":
        check_absent(accesses, report)
        return
    replay = Replay(events, settings, expected, report)
    replay_accesses(replay, accesses, report)
    if replay.pending is not None:
        report.error("wander", f"snapshot requested at edge {replay.pending['request']} was never read")
    kinds = replay.missing_kinds
    report.note(f"wander: {len(replay.runs)} runs, {replay.compared} register words compared, missing windows "
                f"without a reference edge {kinds['reference']}, without a tested edge {kinds['tested']}")
    if not replay.runs:
        report.error("wander", "no wander run in the log")
    if not kinds["reference"] or not kinds["tested"]:
        report.error("wander", "the snapshots cover no window without a reference edge or none without a tested edge")

"""Measurement checks of top-msr-carries: the contexts against the model, then the cases the test is written for."""

import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import check_analysis  # noqa: E402
from hl_model import measure  # noqa: E402
from hl_model.records import TIME_MASK  # noqa: E402

TEST = "msr-carries"
FAR_WINDOW = 1 << 20
# 1 ms at 480 MHz in LSB, and the longest difference taken as short
LONG = 480000 * 4096
SHORT = 64 * 4096
BITS = (20, 22, 30, 39)
DIFFERENCE_MODES = (measure.INTERVAL, measure.PERIOD, measure.FREQUENCY)


def handles(test_name):
    return test_name == TEST


class CarryChecker(check_analysis.Checker):
    """The analysis checker, keeping every finished run with its index and the bus events around it."""

    made = []

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.finished = []
        CarryChecker.made.append(self)

    def finish_context(self, index, run, values, read_edge):
        super().finish_context(index, run, values, read_edge)
        result = run["result"]
        self.finished.append((index, run["settings"], result, self.window(result.start, result.end)))


def relative(time, origin):
    return (time - origin) & TIME_MASK


def low_part(time, bit):
    return time & ((1 << bit) - 1)


def role_times(events, settings, result, kind):
    """Times of one role's events inside the run."""
    length = relative(result.end, result.start)
    return sorted({event.time for role, event, _ in measure.role_events(events, settings)
                   if role == kind and relative(event.time, result.start) < length})


def windows(events, settings, result):
    """(open time, length) of every window that ended inside the run, by the trigger rule."""
    length = relative(result.end, result.start)
    width = settings.window_length
    found = []
    end = None
    for time in sorted(role_times(events, settings, result, measure.READY),
                       key=lambda value: relative(value, result.start)):
        position = relative(time, result.start)
        if end is None or position >= end:
            end = position + width
            if end <= length:
                found.append((time, width))
    return found


def check(run, events, settings, expected, report):
    CarryChecker.made.clear()
    original = check_analysis.Checker
    check_analysis.Checker = CarryChecker
    try:
        check_analysis.check(run, events, settings, expected, report)
    finally:
        check_analysis.Checker = original
    if len(CarryChecker.made) != 1:
        report.error("coverage", f"{TEST}: {len(CarryChecker.made)} analysis checkers made, expected one")
        return
    coverage(CarryChecker.made[0], report)


def coverage(checker, report):
    """Fail a run that missed a case the test is written for."""
    contexts = set()
    far_classes = set()
    carries = defaultdict(int)
    window_ends = defaultdict(int)
    borrows = defaultdict(int)
    lengths = defaultdict(int)
    bounds = defaultdict(int)
    extremes = defaultdict(int)
    for index, settings, result, events in checker.finished:
        contexts.add(index)
        mode = settings.mode
        if settings.offset in (measure.RESULT_MAX, measure.RESULT_MIN) and result.raw:
            extremes[settings.offset] += len(result.raw)
        for value in result.raw:
            position = value - settings.offset - measure.RESULT_MAX
            if position in (-1, 0, 1):
                bounds[position] += 1

        # Window ends: the carries of the open time plus the length, and the starts one LSB either side
        if mode == measure.TOTALIZE_WINDOW:
            starts = set(role_times(events, settings, result, measure.START))
            for opened, width in windows(events, settings, result):
                if width < FAR_WINDOW - 1:
                    continue
                far_classes.add((width > FAR_WINDOW) - (width < FAR_WINDOW))
                for bit in BITS:
                    if (low_part(opened, bit) + low_part(width, bit)) >> bit:
                        carries[bit] += 1
                for step in (-1, 0, 1):
                    if (opened + width + step) & TIME_MASK in starts:
                        window_ends[step] += 1

        # Differences: the pair behind each raw result, found among the role's events
        if mode in DIFFERENCE_MODES:
            references = role_times(events, settings, result, measure.START)
            targets = set(role_times(events, settings, result, measure.STOP if mode == measure.INTERVAL
                                     else measure.START))
            for value in result.raw:
                for reference in references:
                    target = (reference + value) & TIME_MASK
                    if target in targets:
                        for bit in BITS:
                            if low_part(target, bit) < low_part(reference, bit):
                                borrows[(mode, bit)] += 1
                        break
                lengths[(mode, "long" if value >= LONG else "short" if value < SHORT else "medium")] += 1

    missing = []
    for index in sorted(set(range(8)) - contexts):
        missing.append(f"run on context {index}")
    for name, width_class in (("2^20 - 1", -1), ("2^20", 0), ("above 2^20", 1)):
        if width_class not in far_classes:
            missing.append(f"window of {name} LSB")
    for bit in (20, 22, 39):
        if not carries[bit]:
            missing.append(f"window of at least 2^20 - 1 LSB whose end carries into bit {bit}")
    for step, name in ((-1, "one LSB inside"), (0, "at"), (1, "one LSB outside")):
        if not window_ends[step]:
            missing.append(f"start {name} the end of a window of at least 2^20 - 1 LSB")
    for mode in DIFFERENCE_MODES:
        for bit in BITS:
            if not borrows[(mode, bit)]:
                missing.append(f"{measure.MODE_NAMES[mode]} result whose subtraction borrows across bit {bit}")
        for length in ("long", "short"):
            if not lengths[(mode, length)]:
                missing.append(f"{length} {measure.MODE_NAMES[mode]} result")
    for position, name in ((-1, "one below the top of the range"), (0, "at the top of the range"),
                           (1, "one above the top of the range")):
        if not bounds[position]:
            missing.append(f"result {name}")
    for offset in (measure.RESULT_MAX, measure.RESULT_MIN):
        if not extremes[offset]:
            missing.append(f"result with OFFSET {offset}")
    report.note(f"{TEST}: {len(checker.finished)} runs on contexts {sorted(contexts)}")
    report.note(f"{TEST}: window ends carried into bits {dict(sorted(carries.items()))}, starts one LSB before, "
                f"at and after the end {[window_ends[step] for step in (-1, 0, 1)]}")
    borrow_counts = {f"{measure.MODE_NAMES[mode]} bit {bit}": count for (mode, bit), count in sorted(borrows.items())}
    length_counts = {f"{measure.MODE_NAMES[mode]} {name}": count for (mode, name), count in sorted(lengths.items())}
    report.note(f"{TEST}: borrows {borrow_counts}")
    report.note(f"{TEST}: results by length {length_counts}")
    report.note(f"{TEST}: results one below, at and one above the top of the range "
                f"{[bounds[position] for position in (-1, 0, 1)]}, raw results under the extreme offsets "
                f"{dict(extremes)}")
    for case in missing:
        report.error("coverage", f"{TEST}: the run has no {case}")

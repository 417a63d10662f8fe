#!/usr/bin/env python3
"""Calibration, table and filter checks of the top-level runs."""

import bisect
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

TOP = Path(__file__).resolve().parent
sys.path.insert(0, str(TOP.parent / "model"))
sys.path.insert(0, str(TOP))

import check_top as top  # noqa: E402
import hl_check  # noqa: E402
from hl_model import calibration, capture, channel, records, timing  # noqa: E402

LINES = capture.LINES
PERIOD_LSB = timing.PERIOD

REG_SOFT_RESET = 0x0000C
REG_APPLY = 0x00008
REG_TABLE_SELECT = 0x00080
REG_TABLE_DATA = 0x00084
REG_WINDOW_DATA = 0x00088
REG_TABLE_SWAP = 0x0008C
REG_CHANNEL_BASE = 0x00100
REG_CHANNEL_STRIDE = 0x40
CH_CTRL = 0x00
CH_DEAD_TIME = 0x08
CH_DIVIDER = 0x0C
CTRL_RESET = 0x0C
RESET_CHANNELS = 0
RESET_TABLES = 2
RESET_CALIBRATION = 3
# A table soft reset accepted at edge n takes edges up to sample n + 1, and the next from the first sample
# with READY set: the edges in flight leave 17 clocks after sample n + 1 and the rewrite takes 96 clocks,
# which puts that sample at n + 114, give or take the clocks either end of the rewrite
TABLE_RESET_FIRST = 2
TABLE_RESET_READY = (112, 117)

# An edge of sample k reaches the filter stage in cycle k + 17, held edges one later
FILTER_LATENCY = 17
# Samples after a swap write in which the new version may first be latched
SWAP_FIRST = 0
SWAP_LAST = 24
# Samples of a candidate span after the last possible boundary
SWAP_TAIL = 200

TESTS = ("filters", "cal_reset", "cal_drift", "cal_live", "cal_idle", "cal_source", "cal_swap", "accuracy",
         "table_reset", "cal_reset_write", "offset_close", "cal_clear", "cal_write_swaps")
# Tests whose mean interval error must meet its target whatever their length. The sigma target is for
# tables from 2^18 hits, and these tests calibrate with fewer.
MEAN_TESTS = ("offset_close",)

# A tag goes to the calibration unit when cal_select was high in its capture cycle or the five before
SOURCE_LOOKBACK = calibration.SOURCE_LOOKBACK
# Samples around an interrupt rise in which the calibration swap that raised it takes effect
CAL_SWAP_BEFORE = 40
CAL_SWAP_AFTER = 2
# Start of a run that the ports do not show: samples after the START write, after a CAL_DONE and after a time-out
START_AFTER_WRITE = (1, 24)
START_AFTER_DONE = (-16, 64)
START_AFTER_TIMEOUT = (100, 400)
# Samples of a swap's candidate span after the last possible boundary, and for a choice of tables
ALTERNATIVE_TAIL = 3000
# Accuracy targets of the specification's interval measurement, in ps
SIGMA_TARGET = 6.0
MEAN_TARGET = 1.0
REG_CH_OFFSET = 0x04


class QuietReport(top.Report):
    """Collects the generic checker's settings complaints, which do not apply to these runs."""

    def error(self, kind, text):
        self.errors += 1

    def note(self, text):
        pass


def handles(test_name):
    return test_name in TESTS


def decode_taps(texts):
    """The four lines of a logged sample from their run-length form."""
    lines = np.empty((LINES, capture.TAPS), dtype=np.uint8)
    for line, text in enumerate(texts):
        fields = text.split(":")
        bounds = [int(field) for field in fields[1:]] + [capture.TAPS - 1]
        lengths = np.diff(np.array([-1] + bounds))
        levels = (int(fields[0]) + np.arange(len(lengths))) & 1
        lines[line] = np.repeat(levels, lengths)
    return lines


# Calibration source selection and interrupts

class Selects:
    """cal_select by cycle, from the delay line's log."""

    def __init__(self, path):
        self.cycles = [-(1 << 62)]
        self.values = [0]
        with open(path) as stream:
            for text in stream:
                if text.startswith("L "):
                    fields = text.split()
                    self.cycles.append(int(fields[1]))
                    self.values.append(int(fields[2], 16))

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def bit_array(self, number, first, last):
        cycles = np.arange(first, last + 1)
        index = np.searchsorted(np.array(self.cycles[1:], dtype=np.int64), cycles, side="right")
        return (np.array(self.values, dtype=np.int64)[index] >> number) & 1

    def high_within(self, number, first, last):
        index = bisect.bisect_right(self.cycles, first) - 1
        while index < len(self.cycles) and self.cycles[index] <= last:
            if self.values[index] >> number & 1:
                return True
            index += 1
        return False

    def rise_after(self, number, cycle, mask=None):
        """First cycle from cycle on at which the bit (or every bit of mask) goes high."""
        wanted = mask if mask is not None else 1 << number
        for index in range(1, len(self.cycles)):
            if self.cycles[index] < cycle:
                continue
            if self.values[index] & wanted == wanted and self.values[index - 1] & wanted != wanted:
                return self.cycles[index]
        return None


def interrupt_rises(events):
    return sorted(edge for edge, kind, _ in events.notes if kind == "IRQ")


# Code-density runs of the top level

class TopRun:
    def __init__(self, number, config, begins):
        self.channel = number
        self.config = config
        self.begins = begins
        self.outcome = None
        self.end = None
        self.event = None
        self.cut = None
        self.alternatives = []
        self.counts = None


class CalRuns:
    """Every code-density run, its hits from the logged taps and its tables, in time order."""

    def __init__(self, line_log, events, settings, registers, selects, channels, report):
        self.line_log = line_log
        self.settings = settings
        self.registers = registers
        self.selects = selects
        self.channels = channels
        self.report = report
        self.rises = interrupt_rises(events)
        self.last_sample = events.end[0]
        self.runs = []
        self.resets = sorted(edge for edge, address, data, _ in events.writes
                             if address == REG_SOFT_RESET and data & ((1 << RESET_TABLES) | (1 << RESET_CALIBRATION)))
        aborts = registers.aborts()
        starts = registers.starts()
        commands = sorted(cycle for cycle, _ in registers.commands)
        status_reads = sorted((item["edge"], item["data"]) for item in events.accesses
                              if item["kind"] == "R" and item["address"] == calibration.CAL_STATUS)
        busy_until = None
        previous = None
        self.ignored_starts = []
        for start in starts:
            # A START while the unit is busy, the clear after a time-out or an abort included, is ignored
            reads = [(edge, data) for edge, data in status_reads if previous is None or edge > previous]
            following = min([cycle for cycle in commands if cycle > start], default=1 << 62)
            outcome = calibration.start_outcome(start, busy_until, reads, following)
            if outcome is None:
                report.error("calibration", f"START at edge {start}: no CAL_STATUS read tells whether the unit was "
                             "still busy")
                continue
            if outcome == "ignored":
                self.ignored_starts.append(start)
                report.note(f"calibration: START at edge {start} ignored, the unit is busy")
                continue
            previous = start
            config = registers.config(start)
            stop = min([value for value in aborts + self.resets if value > start], default=self.last_sample)
            if config.background:
                self.background(start, config, stop)
                busy_until = stop
                continue
            begins = self.begin_range(config.channel, config, start, START_AFTER_WRITE)
            run = self.run(config.channel, config, begins, stop)
            if run is None:
                busy_until = stop
                continue
            self.runs.append(run)
            if run.outcome == "finished":
                busy_until = run.end
            elif run.outcome == "timeout":
                busy_until = run.end + calibration.CLEAR_CLOCKS
            elif stop in aborts:
                busy_until = stop + calibration.CLEAR_CLOCKS
            else:
                busy_until = stop

    def enabled(self, cycle):
        return [int(self.settings.control_at(number, cycle) & 1) for number in range(self.channels)]

    def begin_range(self, number, config, after, window):
        if config.source:
            begin = self.selects.rise_after(number, after + window[0])
            return [begin] if begin is not None else []
        return list(range(after + window[0], after + window[1] + 1))

    def background(self, start, config, stop):
        number = calibration.background_channel(self.enabled(start), config.channel)
        begins = self.begin_range(number, config, start, START_AFTER_WRITE) if number is not None else []
        while number is not None and begins and begins[0] < stop:
            run = self.run(number, config, begins, stop)
            if run is None:
                return
            self.runs.append(run)
            if run.event is None:
                return
            window = START_AFTER_DONE if run.outcome == "finished" else START_AFTER_TIMEOUT
            number = calibration.background_channel(self.enabled(run.event), (number + 1) % self.channels)
            if number is None:
                return
            begins = self.begin_range(number, config, run.event, window)

    def hits(self, number, first, last, polarity):
        logged = self.line_log.taps.get(number, {})
        listed = sorted(sample for sample in logged if first <= sample <= last + 1)

        def taps_of(sample):
            if sample not in logged:
                return None
            return decode_taps(logged[sample])

        span = calibration.capture_span(taps_of, first, last, lambda sample: [(192, 8)] * LINES, lambda sample: 0,
                                        lambda sample: False, cal_of=lambda sample: polarity, samples=listed)
        samples = np.array([sample for sample, _ in span.cal_hits], dtype=np.int64)
        codes = np.array([codes for _, codes in span.cal_hits], dtype=np.int64).reshape(-1, LINES)
        return samples, codes

    def held(self, number, config, samples):
        """Whether cal_select held at SOURCE over each sample's settle time."""
        if not len(samples):
            return np.zeros(0, dtype=bool)
        first = int(samples.min()) - config.settle
        last = int(samples.max())
        bits = self.selects.bit_array(number, first, last)
        cycles = np.arange(first, last + 1)
        wrong = np.where(bits != config.source, cycles, -(1 << 62))
        last_wrong = np.maximum.accumulate(wrong)
        return last_wrong[samples - first] < samples - config.settle

    def run(self, number, config, begins, stop, chunk=20000):
        if not begins:
            self.report.error("calibration", f"no start found for the run of channel {number}")
            return None
        run = TopRun(number, config, begins)
        first = begins[0]
        last = min(first + config.limit + 8 if config.limit else stop, stop, self.last_sample)
        counters = [calibration.RunCounter(number, config, begin) for begin in begins]
        position = first
        hit_samples = 0
        while position <= last and not all(counter.finished for counter in counters):
            end = min(position + chunk - 1, last)
            samples, codes = self.hits(number, position, end, config.falling)
            held = self.held(number, config, samples)
            hit_samples += len(samples)
            for counter in counters:
                keep = samples >= counter.begin
                counter.feed(samples[keep], codes[keep], held[keep])
            position = end + 1
        outcomes = {}
        for counter in counters:
            key = (counter.end, tuple(tuple(int(value) for value in histogram) for histogram in counter.histograms))
            outcomes.setdefault(key, (counter.begin, counter))
        ends = {key[0] for key in outcomes}
        if len(ends) > 1:
            self.report.error("calibration", f"run of channel {number}: the possible starts {begins[0]} to "
                              f"{begins[-1]} end differently ({sorted(str(end) for end in ends)})")
        begin, counter = next(iter(outcomes.values()))
        run.counts = counter.counts
        if counter.finished and counter.end + capture.LATENCY < stop:
            run.outcome = "finished"
            run.end = counter.end
            for _, alternative in outcomes.values():
                if alternative.finished:
                    run.alternatives.append(calibration.channel_tables(alternative.histograms, config.k, config.guard))
        elif config.limit and begin + config.limit - 1 + capture.LATENCY < stop:
            run.outcome = "timeout"
            run.end = begin + config.limit - 1
        else:
            run.outcome = "stopped"
        if run.outcome in ("finished", "timeout"):
            after = [rise for rise in self.rises if rise > run.end]
            run.event = after[0] if after else None
            cut = [edge for edge in self.resets if edge > run.end and (run.event is None or edge < run.event)]
            if cut:
                # A soft reset before the interrupt ends the write phase without its swap
                run.outcome = "cut"
                run.cut = cut[0]
                run.event = None
                run.alternatives = []
            elif run.event is None:
                self.report.error("calibration", f"run of channel {number}: no interrupt after sample {run.end}")
        distinct = f", {len(run.alternatives)} possible tables" if len(run.alternatives) > 1 else ""
        self.report.note(f"calibration run of channel {number} from sample {begins[0]}"
                         f"{'' if len(begins) == 1 else f' to {begins[-1]}'} (K {config.k}, "
                         f"{'falling' if config.falling else 'rising'}, source {config.source}): {run.outcome}"
                         f"{'' if run.end is None else f' at sample {run.end}'}, interrupt at {run.event}, "
                         f"{hit_samples} hit samples, counts {counter.counts}{distinct}")
        return run


# Register history

class TableFile:
    """Both versions of one channel's tables and windows, with the host's writes and swaps."""

    def __init__(self):
        self.reset()

    def reset(self):
        linear = timing.linear_table()
        self.tables = [[list(linear) for _ in range(LINES)] for _ in range(2)]
        self.windows = [[(192, 8)] * LINES for _ in range(2)]
        self.active = 0

    def snapshot(self, version):
        return [list(table) for table in self.tables[version]], list(self.windows[version])


class History:
    """Filter settings, offsets, table periods and swaps of every channel, from the logged writes.

    cal_swaps are (interrupt edge, channel, alternatives of (tables, windows)); loads are
    (edge, {channel: offset}) copies of proposals into the offset shadow registers. phases are
    (channel, last hit sample, interrupt edge or None, soft reset edge or None) of the runs that wrote tables,
    for the host swaps that wait behind a calibration swap.
    """

    def __init__(self, events, settings, channels, cal_swaps=(), loads=(), phases=()):
        self.channels = channels
        self.settings = settings
        self.changes = defaultdict(list)
        self.offsets = defaultdict(lambda: [(-(1 << 62), 0)])
        self.resets = []
        self.table_resets = []
        self.table_reset_responses = []
        self.swaps = defaultdict(list)
        self.undecided = []
        self.held_swaps = []
        files = [TableFile() for _ in range(channels)]
        held = defaultdict(int)
        writing = [(item["edge"], item["data"] >> 16 & 0xF) for item in events.accesses
                   if item["kind"] == "R" and item["address"] == calibration.CAL_STATUS and item["data"] >> 1 & 1]

        # Periods of the active version: [first sample, version, tables, windows, (low, high), alternatives]
        self.periods = defaultdict(list)
        for number in range(channels):
            tables, windows = files[number].snapshot(0)
            self.periods[number].append([-(1 << 62), 0, tables, windows, None, None])

        responses = sorted(events.responses)
        items = [(edge, 0, "write", (address, data)) for edge, address, data, _ in events.writes]
        items += [(edge, 1, "cal", (number, alternatives)) for edge, number, alternatives in cal_swaps]
        items += [(edge, 2, "load", values) for edge, values in loads]
        shadow = [[CTRL_RESET, 0, 0] for _ in range(channels)]
        pending = [list(item) for item in shadow]
        shadow_offset = [0] * channels
        offset = [0] * channels
        select = {"channel": 0, "line": 0, "code": 0}
        origins = list(settings.origins)
        for edge, _, kind, payload in sorted(items, key=lambda item: item[:2]):
            while origins and origins[0] <= edge:
                start = origins.pop(0)
                shadow = [[CTRL_RESET, 0, 0] for _ in range(channels)]
                pending = [list(item) for item in shadow]
                shadow_offset = [0] * channels
                offset = [0] * channels
                select = {"channel": 0, "line": 0, "code": 0}
                self.reset_tables(files, start)
                for number in range(channels):
                    self.changes[number].append((start, channel.Settings.from_registers(CTRL_RESET)))
                    self.offsets[number].append((start, 0))
            if kind == "cal":
                number, alternatives = payload
                target = files[number]
                tables, windows = alternatives[0]
                target.tables[1 - target.active] = [list(table) for table in tables]
                target.windows[1 - target.active] = list(windows)
                target.active = 1 - target.active
                self.swaps[number].append(edge)

                # Host swaps held in the write phase follow in the next clock, taken here as one boundary
                late = 0
                if held[(number, edge)]:
                    late = 1
                    written = target.active
                    for _ in range(held[(number, edge)]):
                        target.active = 1 - target.active
                        self.swaps[number].append(edge + 1)
                    if target.active != written:
                        tables, windows = target.snapshot(target.active)
                        alternatives = None
                self.periods[number].append([None, target.active, tables, windows,
                                             (edge - CAL_SWAP_BEFORE, edge + CAL_SWAP_AFTER + late), alternatives])
                continue
            if kind == "load":
                for number, value in payload.items():
                    shadow_offset[number] = value
                continue
            address, data = payload
            if REG_CHANNEL_BASE <= address < REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * channels:
                number = (address - REG_CHANNEL_BASE) // REG_CHANNEL_STRIDE
                register = (address - REG_CHANNEL_BASE) % REG_CHANNEL_STRIDE
                if register == CH_CTRL:
                    shadow[number][0] = data & 0xFFFF
                elif register == REG_CH_OFFSET:
                    shadow_offset[number] = timing.signed_offset(data)
                elif register == CH_DEAD_TIME:
                    shadow[number][1] = data & 0xFFFF
                elif register == CH_DIVIDER:
                    shadow[number][2] = data & 0xFFFF
            elif address == REG_APPLY and data & 1:
                for number in range(channels):
                    if shadow_offset[number] != offset[number] and not pending[number][0] & 1:
                        offset[number] = shadow_offset[number]
                        self.offsets[number].append((edge, offset[number]))
                    if shadow[number] != pending[number]:
                        pending[number] = list(shadow[number])
                        self.changes[number].append((edge, channel.Settings.from_registers(*pending[number])))
            elif address == REG_SOFT_RESET:
                if data >> RESET_CHANNELS & 1:
                    self.resets.append(edge)
                if data >> RESET_TABLES & 1:
                    following = [response for response in responses if response >= edge]
                    self.soft_reset_tables(files, edge, following[0] if following else edge)
            elif address == REG_TABLE_SELECT:
                select = {"channel": data & 0xF, "line": (data >> 4) & 3, "code": (data >> 8) & 0xFF}
            elif address == REG_TABLE_DATA:
                number = select["channel"]
                if number < channels and select["code"] < 192:
                    target = files[number]
                    target.tables[1 - target.active][select["line"]][select["code"]] = data & 0x1FFF
                select["code"] = 0 if select["code"] >= 191 else select["code"] + 1
            elif address == REG_WINDOW_DATA:
                number = select["channel"]
                if number < channels:
                    window = data & 0xFF
                    if window == 0 or window > 192:
                        window = 192
                    target = files[number]
                    target.windows[1 - target.active][select["line"]] = (window, (data >> 8) & 0x1F)
            elif address == REG_TABLE_SWAP:
                for number in range(channels):
                    if data >> number & 1:
                        phase = self.write_phase(number, edge, phases, writing)
                        if phase is not None:
                            self.held_swaps.append((number, edge, phase))
                            if phase != "dropped":
                                held[(number, phase)] += 1
                            continue
                        target = files[number]
                        target.active = 1 - target.active
                        tables, windows = target.snapshot(target.active)
                        self.swaps[number].append(edge)
                        self.periods[number].append([None, target.active, tables, windows,
                                                     (edge + SWAP_FIRST, edge + SWAP_LAST), None])

    def write_phase(self, number, edge, phases, writing):
        """The interrupt edge of the calibration swap that a host swap of the channel waits behind, "dropped"
        when a soft reset cuts that write phase short, or None when it passes at once. The swap is taken as
        held only after a CAL_STATUS read that shows the phase; a swap the log cannot place is noted in
        undecided."""
        for channel_number, end, swap, cut in phases:
            close = swap if swap is not None else cut
            if channel_number != number or edge <= end or edge > close + CAL_SWAP_AFTER:
                continue
            seen = any(end < read <= edge and read_channel == number for read, read_channel in writing)
            if swap is not None and edge >= swap - CAL_SWAP_BEFORE:
                self.undecided.append(f"host swap of channel {number} at edge {edge} too close to the calibration "
                                      f"swap of interrupt edge {swap} to order them")
            elif swap is None and edge >= cut:
                continue
            elif not seen:
                self.undecided.append(f"host swap of channel {number} at edge {edge} after its run's last hit at "
                                      f"{end}, and no CAL_STATUS read before it shows the write phase")
            else:
                return swap if swap is not None else "dropped"
            return None
        return None

    def reset_tables(self, files, edge):
        self.table_resets.append(edge)
        for number, target in enumerate(files):
            target.reset()
            tables, windows = target.snapshot(0)
            self.periods[number].append([edge, 0, tables, windows, None, None])

    def soft_reset_tables(self, files, edge, response):
        """The reset tables from the first sample with READY set, which is found from the ring within the
        specified range; the seventh field is the reset's write edge, after which the channel takes no
        edge until then. That sample comes before the write response."""
        self.table_resets.append(edge)
        last = max(min(edge + TABLE_RESET_READY[1], response), edge + TABLE_RESET_READY[0])
        self.table_reset_responses.append((edge, response))
        for number, target in enumerate(files):
            target.reset()
            tables, windows = target.snapshot(0)
            self.periods[number].append([None, 0, tables, windows, (edge + TABLE_RESET_READY[0], last), None, edge])

    def timeline(self, number):
        return channel.Timeline([(edge + FILTER_LATENCY, item) for edge, item in self.changes[number]])

    def enabled(self, number, sample):
        return bool(self.settings.control_at(number, sample) & 1) and not self.settings.reset_low(sample)

    def offset_at(self, number, sample):
        value = 0
        for start, item in self.offsets[number]:
            if start <= sample:
                value = item
        return value


class Periods:
    """Active version of one channel by sample, with chosen first samples for the swaps."""

    def __init__(self, periods):
        self.items = [list(item) for item in periods]
        self.starts = []
        self.refresh()

    def refresh(self):
        self.starts = [item[0] if item[0] is not None else (1 << 62) for item in self.items]

    def unresolved(self):
        return [index for index, item in enumerate(self.items) if item[0] is None]

    def at(self, sample):
        index = bisect.bisect_right(self.starts, sample) - 1
        return self.items[max(index, 0)]


# Prediction

class Ring:
    def __init__(self, ring):
        self.by_channel = defaultdict(set)
        for _, _, record in ring:
            fields = records.decode(record)
            if fields["type"] == "tag":
                self.by_channel[fields["channel"]].add((fields["falling"], fields["time"]))


def edge_time(settings, history, periods, number, edge):
    tables = periods.at(edge.sample)[2]
    count, _ = settings.count(edge.sample)
    offset = history.offset_at(number, edge.sample)
    average = timing.average([tables[edge.source[line]][edge.code[line]] for line in range(LINES)], edge.late)
    return count * PERIOD_LSB - average + offset, count, offset


def run_channel(line_log, history, number, ring, selects, report, last_sample):
    """Capture and tag times of one channel, with each swap's first sample found from the ring."""
    settings = history.settings
    logged = line_log.taps.get(number, {})
    listed = sorted(logged)
    decoded = {}

    def taps_of(sample):
        if sample not in logged:
            return None
        if sample not in decoded:
            decoded[sample] = decode_taps(logged[sample])
        return decoded[sample]

    periods = Periods(history.periods[number])

    def window_of(sample):
        return periods.at(sample)[3]

    def version_of(sample):
        return periods.at(sample)[1]

    waits = [item for item in periods.items if len(item) > 6]

    def taking_of(sample):
        for item in waits:
            if item[6] + TABLE_RESET_FIRST <= sample and (item[0] is None or sample < item[0]):
                return False
        return history.enabled(number, sample)

    def streamed_evidence(edge):
        return not selects.high_within(number, edge.sample + edge.held - SOURCE_LOOKBACK, edge.sample + edge.held)

    edges = []
    position = 0
    state = calibration.CaptureState()
    observed = ring.by_channel.get(number, set())
    for index in periods.unresolved():
        low, high = periods.items[index][4]
        alternatives = periods.items[index][5] or [(periods.items[index][2], periods.items[index][3])]
        tail = ALTERNATIVE_TAIL if len(alternatives) > 1 else SWAP_TAIL
        start = max(position, low - 2)
        if start > position:
            span = calibration.capture_span(taps_of, position, start - 1, window_of, version_of, taking_of,
                                            state=state, samples=listed)
            edges += span.edges
            state = span.final
            position = start
        best = None
        for choice, (tables, windows) in enumerate(alternatives):
            periods.items[index][2] = tables
            periods.items[index][3] = windows
            for candidate in range(max(low, position), high + 1):
                periods.items[index][0] = candidate
                periods.refresh()
                span = calibration.capture_span(taps_of, position, high + tail, window_of, version_of, taking_of,
                                                state=state, samples=listed)
                evidence = [edge for edge in span.edges if streamed_evidence(edge)]
                found = sum(1 for edge in evidence
                            if (edge.falling, edge_time(settings, history, periods, number, edge)[0]
                                & records.TIME_MASK) in observed)
                # The first sample of a table soft reset also decides how many edges are taken, so there
                # a predicted tag missing from the ring counts against the candidate
                score = 2 * found - len(evidence) if len(periods.items[index]) > 6 else found
                if best is None or score > best[4]:
                    best = (candidate, found, len(evidence), choice, score)
        periods.items[index][0] = best[0]
        periods.items[index][2], periods.items[index][3] = alternatives[best[3]]
        periods.refresh()
        chosen = f", tables {best[3] + 1} of {len(alternatives)}" if len(alternatives) > 1 else ""
        kind = "table soft reset" if len(periods.items[index]) > 6 else "swap"
        report.note(f"channel {number}: {kind} near edge {low} to {high} takes effect from sample {best[0]} "
                    f"({best[1]} of {best[2]} nearby streamed tags found in the ring{chosen})")
    span = calibration.capture_span(taps_of, position, last_sample, window_of, version_of, taking_of, state=state,
                                    samples=listed)
    edges += span.edges
    return edges, span.misses, periods


def predict(line_log, events, settings, history, ring, selects, report):
    channels = history.channels
    last_sample = events.end[0]
    expected = []
    misses = {}
    tags_by_channel = {}
    entries_by_channel = {}
    for number in range(channels):
        edges, channel_misses, periods = run_channel(line_log, history, number, ring, selects, report, last_sample)
        misses[number] = channel_misses
        entries = []
        previous = None
        previous_clear = None
        for edge in sorted(edges, key=lambda item: (item.sample, item.held)):
            unwrapped, count, offset = edge_time(settings, history, periods, number, edge)
            _, epoch = settings.count(edge.sample)
            entry = top.Expected(number, edge, edge.sample, count, offset, unwrapped, epoch)
            capture_cycle = edge.sample + edge.held
            entry.diverted = selects.high_within(number, capture_cycle - SOURCE_LOOKBACK, capture_cycle)
            clear = max([value for value in settings.clears + settings.origins + history.resets
                         if value <= edge.sample], default=None)
            if clear != previous_clear:
                previous = None
                previous_clear = clear
            if previous is not None and entry.unwrapped < previous.unwrapped:
                entry.unwrapped = previous.unwrapped
                entry.clamped = True
            previous = entry
            entries.append(entry)
        entries_by_channel[number] = entries
        tags_by_channel[number] = [channel.Tag(channel=number, falling=entry.falling, time=entry.time,
                                               cycle=entry.sample + FILTER_LATENCY + entry.held)
                                   for entry in entries if not entry.diverted]

    # Filters, with every channel's gate level; diverted tags pass none of them
    resets = [edge + 1 for edge in history.resets]
    level = channel.gate_levels(tags_by_channel, resets)
    for number in range(channels):
        timeline = history.timeline(number)
        passed, _ = channel.filter_channel(tags_by_channel[number], timeline, level, resets)
        passing = {id(tag) for tag, _ in passed}
        tags = iter(tags_by_channel[number])
        for entry in entries_by_channel[number]:
            if entry.diverted:
                entry.selected = True
                entry.streamed = False
            else:
                tag = next(tags)
                entry.selected = id(tag) in passing
                entry.streamed = entry.selected and bool(timeline.at(tag.cycle).stream)
            expected.append(entry)
    return expected, misses


# Offset runs of the top level

def offset_runs(events, registers, selects, history, expected, channels, report):
    """Proposals of every offset run from the model's diverted tags, and the loads they make."""
    results = []
    loads = []
    everything = (1 << channels) - 1
    rises = interrupt_rises(events)
    tags = [calibration.CalTag(channel=entry.channel, cycle=entry.sample + entry.held, falling=entry.falling,
                               time=entry.time) for entry in expected if entry.diverted]
    for start in registers.offset_starts():
        config = registers.config(start)
        begin = selects.rise_after(0, start, mask=everything)
        if begin is None:
            report.error("offset", f"offset run started at edge {start} never selects the source on every channel")
            continue
        participants = [number for number in range(channels)
                        if history.enabled(number, begin) and number != config.reference]
        offsets = {number: history.offset_at(number, begin) for number in range(channels)}
        outcome = calibration.offset_run_detail(config, begin, participants, tags, offsets)
        proposals, completed, end = outcome.proposals, outcome.completed, outcome.end
        event = next((rise for rise in rises if end is not None and rise > end), None)
        report.note(f"offset run from sample {begin} (reference {config.reference}, M {config.m}): "
                    f"{len(completed)} of {len(participants)} channels completed, {len(outcome.failed)} failed on "
                    f"close tags, {outcome.close_count} pairs left out, ends at {end}, interrupt at {event}; "
                    f"proposals {proposals}")
        results.append({"begin": begin, "config": config, "proposals": proposals, "completed": completed,
                        "failed": outcome.failed, "close_count": outcome.close_count, "end": end, "event": event})
        if end is not None and config.auto_load and event is not None and not outcome.failed:
            loads.append((event, dict(proposals)))
    for edge in registers.loads():
        previous = [result for result in results if result["begin"] < edge]
        if previous:
            loads.append((edge, dict(previous[-1]["proposals"])))
    return results, loads


def check_offset_reads(events, results, loads, report):
    """CAL_PROPOSED, CAL_OFFSET_MASK and CH_OFFSET reads after each offset run."""
    compared = 0
    for edge, address, data, response in read_records(events):
        done = [result for result in results if result["event"] is not None and result["event"] < edge]
        if not done:
            continue
        result = done[-1]
        if calibration.CAL_PROPOSED <= address < calibration.CAL_PROPOSED + 4 * 16:
            number = (address - calibration.CAL_PROPOSED) // 4
            expected = result["proposals"].get(number, 0) & 0xFFFF
            compared += 1
            if data & 0xFFFF != expected:
                report.error("offset", f"CAL_PROPOSED of channel {number} read 0x{data & 0xFFFF:04x} at edge {edge}, "
                             f"model 0x{expected:04x}")
        elif address == calibration.CAL_OFFSET_MASK:
            expected = sum(1 << number for number in result["completed"])
            compared += 1
            if data != expected:
                report.error("offset", f"CAL_OFFSET_MASK read 0x{data:04x} at edge {edge}, model 0x{expected:04x}")
        elif address == calibration.CAL_CLOSE_MASK:
            expected = sum(1 << number for number in result["failed"])
            compared += 1
            if data != expected:
                report.error("offset", f"CAL_CLOSE_MASK read 0x{data:04x} at edge {edge}, model 0x{expected:04x}")
        elif address == calibration.CAL_CLOSE_COUNT:
            compared += 1
            if data != result["close_count"]:
                report.error("offset", f"CAL_CLOSE_COUNT read {data} at edge {edge}, model {result['close_count']}")
        elif (REG_CHANNEL_BASE <= address < REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * 16
              and (address - REG_CHANNEL_BASE) % REG_CHANNEL_STRIDE == REG_CH_OFFSET):
            number = (address - REG_CHANNEL_BASE) // REG_CHANNEL_STRIDE
            loaded = [values for load_edge, values in loads if load_edge < edge and number in values]
            if loaded:
                compared += 1
                if data & 0xFFFF != loaded[-1][number] & 0xFFFF:
                    report.error("offset", f"CH_OFFSET of channel {number} read 0x{data & 0xFFFF:04x} at edge {edge}, "
                                 f"loaded 0x{loaded[-1][number] & 0xFFFF:04x}")
    report.note(f"{compared} offset register reads compared")


def read_records(events):
    """Register reads of the run: (edge, address, data, response) from the event log."""
    found = []
    with open(events.path) as stream:
        for text in stream:
            if text.startswith("R "):
                fields = text.split()
                found.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[4])))
    return found


def check_run_reads(events, cal_runs, report):
    """CAL_LINE_COUNT reads after each run against the model's counts."""
    compared = 0
    runs = [run for run in cal_runs.runs if run.event is not None]
    for edge, address, data, response in read_records(events):
        if not calibration.CAL_LINE_COUNT0 <= address < calibration.CAL_LINE_COUNT0 + 16:
            continue
        ended = [run for run in runs if run.event + 20 < edge]
        later = [run for run in cal_runs.runs if run.begins[0] < edge and (not ended or run.begins[0] > ended[-1].end)]
        if not ended or later:
            continue
        line = (address - calibration.CAL_LINE_COUNT0) // 4
        compared += 1
        if data != ended[-1].counts[line]:
            report.error("calibration", f"CAL_LINE_COUNT{line} read {data} at edge {edge}, model "
                         f"{ended[-1].counts[line]} (run of channel {ended[-1].channel})")
    report.note(f"{compared} line count reads compared")


# Interval accuracy

def interval_accuracy(events, expected, line_log, report, targets):
    pairs = [(int(args[0]), float(args[1]), float(args[2])) for _, kind, args in events.notes if kind == "PAIR"]
    if not pairs:
        return
    period_ps = line_log.period_ps
    lsb_ps = period_ps / PERIOD_LSB
    tags = {number: sorted((entry.unwrapped * lsb_ps, entry) for entry in expected
                           if entry.channel == number and not entry.falling and not entry.diverted)
            for number in (0, 1)}
    times = {number: [item[0] for item in tags[number]] for number in (0, 1)}

    def nearest(number, when):
        position = bisect.bisect_left(times[number], when)
        best = None
        for index in (position - 1, position):
            if 0 <= index < len(times[number]) and (best is None or abs(times[number][index] - when) < abs(best - when)):
                best = times[number][index]
        return best

    errors = []
    for index, first, second in pairs:
        start = nearest(0, first)
        stop = nearest(1, second)
        if start is None or stop is None or abs(start - first) > 200.0 or abs(stop - second) > 200.0:
            report.error("accuracy", f"interval {index}: no tag near the true edges at {first:.1f} and {second:.1f} ps")
            continue
        errors.append((stop - start) - (second - first))
    errors = np.array(errors)
    scale = [args for _, kind, args in events.notes if kind == "ACCURACY"]
    label = f"PVT scale {float(scale[0][0]):.4f}, K {scale[0][1]}, M {scale[0][2]}" if scale else "the run"
    sigma = errors.std() if len(errors) else float("nan")
    mean = errors.mean() if len(errors) else float("nan")
    print(f"check: accuracy at {label}: {len(errors)} intervals, sigma {sigma:.3f} ps, mean {mean:+.3f} ps, "
          f"largest {np.abs(errors).max() if len(errors) else float('nan'):.2f} ps "
          f"(targets: sigma at most {SIGMA_TARGET} ps, mean at most {MEAN_TARGET} ps)")
    if targets == "mean" and not abs(mean) <= MEAN_TARGET:
        report.error("accuracy", f"{label}: mean {mean:+.3f} ps misses its target")
    elif targets is True and not (sigma <= SIGMA_TARGET and abs(mean) <= MEAN_TARGET):
        report.error("accuracy", f"{label}: sigma {sigma:.3f} ps and mean {mean:+.3f} ps miss the targets")


def drift_summary(events, expected, line_log, report):
    """Tag errors against the true edges on each channel's tables, for the runs that follow a drift."""
    lsb_ps = line_log.period_ps / PERIOD_LSB
    for number in range(2):
        truths = {falling: line_log.edges.get((number, falling), []) for falling in (0, 1)}
        errors = []
        for entry in expected:
            if entry.channel != number or entry.diverted or entry.clamped:
                continue
            when = (entry.unwrapped - entry.offset) * lsb_ps
            values = truths[entry.falling]
            position = bisect.bisect_left(values, when)
            near = [values[index] for index in (position - 1, position) if 0 <= index < len(values)]
            if near:
                errors.append((entry.sample, when - min(near, key=lambda value: abs(value - when))))
        if errors:
            late = np.array([error for sample, error in errors[len(errors) * 3 // 4:]])
            report.note(f"channel {number}: last quarter of its tags {late.mean():+.1f} ps from the true edges "
                        f"(sigma {late.std():.1f} ps, before the offset is removed)")


def check(run, events, settings, expected, report, channels=16):
    """Predict the run with its tables, filters and calibration and compare the ring and counters."""
    run = Path(run)
    events.path = run / "events.txt"
    line_log = top.LineLog(run / "line.txt", channels)
    ring = top.read_ring(run / "ring.txt")
    memory = top.read_memory(run / "memory.txt")
    quiet = QuietReport()
    settings = top.Settings(events, channels, quiet)
    selects = Selects(run / "line.txt")
    registers = calibration.RegisterFile([(edge, address, data, strobe) for edge, address, data, strobe in events.writes],
                                         settings.origins)
    cal_runs = CalRuns(line_log, events, settings, registers, selects, channels, report)
    cal_swaps = [(run_item.event, run_item.channel, run_item.alternatives) for run_item in cal_runs.runs
                 if run_item.outcome == "finished" and run_item.event is not None]
    phases = [(run_item.channel, run_item.end, run_item.event, run_item.cut) for run_item in cal_runs.runs
              if run_item.outcome == "finished" and run_item.event is not None or run_item.outcome == "cut"]
    history = History(events, settings, channels, cal_swaps, phases=phases)
    for text in history.undecided:
        report.error("table", text)
    for number, edge, phase in history.held_swaps:
        outcome = "dropped by the soft reset" if phase == "dropped" else f"after the calibration swap of edge {phase}"
        report.note(f"host swap of channel {number} at edge {edge} held in the write phase, {outcome}")
    predicted, misses = predict(line_log, events, settings, history, Ring(ring), selects, report)
    for edge, response in history.table_reset_responses:
        report.note(f"table soft reset at edge {edge} answered at edge {response}")
        if response < edge + TABLE_RESET_READY[0]:
            report.error("table", f"table soft reset at edge {edge} answered at edge {response}, before the first "
                         f"sample with READY set (n + {TABLE_RESET_READY[0]} at the earliest)")

    # Offsets that the offset runs load change the prediction from their apply on
    results, loads = offset_runs(events, registers, selects, history, predicted, channels, report)
    if loads:
        history = History(events, settings, channels, cal_swaps, loads, phases)
        predicted, misses = predict(line_log, events, settings, history, Ring(ring), selects, report)
        results, loads = offset_runs(events, registers, selects, history, predicted, channels, report)
    report.note(f"model: {len(predicted)} accepted edges, {sum(1 for entry in predicted if not entry.selected)} "
                f"filtered, {sum(1 for entry in predicted if entry.diverted)} to the calibration unit, "
                f"{sum(1 for entry in predicted if entry.streamed)} streamed, "
                f"{sum(len(items) for items in history.swaps.values())} swaps, {len(cal_runs.runs)} calibration runs")
    summary = top.compare_stream(events, settings, predicted, [], ring, memory, report)
    top.compare_counters(events, settings, predicted, {}, misses, summary, report)
    check_offset_reads(events, results, loads, report)
    check_run_reads(events, cal_runs, report)
    if events.test in MEAN_TESTS:
        targets = "mean"
    else:
        targets = events.test == "accuracy" and any(int(args[3]) >= 20000 for _, kind, args in events.notes
                                                    if kind == "ACCURACY")
    interval_accuracy(events, predicted, line_log, report, targets)
    if events.test == "cal_drift":
        drift_summary(events, predicted, line_log, report)
    return predicted


def main(argv=None):
    args = hl_check.arguments("Check a calibration or filter run against the reference model.", "run", top=True,
                              argv=argv)
    run = Path(args.run)
    report = top.Report()
    if hl_check.missing("check_cal", run, top.RUN_FILES):
        return 1
    events = top.EventLog(run / "events.txt")
    if events.end is None:
        print("FAIL check_cal: the run did not finish")
        return 1
    if not events.segments:
        print("FAIL check_cal: the run defines no segment to compare")
        return 1
    if not handles(events.test):
        print(f"FAIL check_cal: test {events.test} is not a calibration or filter test")
        return 1
    print(f"check: reading {run}, test {events.test}")
    check(run, events, None, None, report, args.channels)
    hl_check.clock_rate(run, events.clocks, args.simulator, report)
    return hl_check.finish(report, f"check_cal {events.test}", events.end[1])


if __name__ == "__main__":
    sys.exit(main())

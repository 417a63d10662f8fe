#!/usr/bin/env python3
"""Top-level checker: the reference model on the logged taps against the ring, counters and true edges."""

import bisect
import importlib.util
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import check_cmp  # noqa: E402
import hl_check  # noqa: E402
from hl_check import Report  # noqa: E402
from hl_model import capture, guard, records, stream, timing  # noqa: E402
from hl_model import herald  # noqa: E402

LINES = capture.LINES
TAPS = capture.TAPS
PERIOD_LSB = timing.PERIOD
COARSE_TOP = 1 << 46
TIME_MASK = records.TIME_MASK
COUNTER_MASK = (1 << 48) - 1

REG_BUILD_ID = 0x00000
REG_APPLY = 0x00008
REG_SOFT_RESET = 0x0000C
REG_IRQ_STATUS = 0x00014
REG_LOAD_LO = 0x00028
REG_LOAD_HI = 0x0002C
REG_LOAD = 0x00030
REG_ERROR = 0x0003C
ERROR_LOAD = 1 << 1
IRQ_LOAD_ERROR = 1 << 5
RESET_DMA = 1 << 1
REG_CHANNEL_BASE = 0x00100
REG_CHANNEL_STRIDE = 0x40
CH_CTRL = 0x00
CH_OFFSET = 0x04
CH_DEAD_TIME = 0x08
CH_DIVIDER = 0x0C
CTRL_RESET = 0x0C
CTRL_ENABLE = 1 << 0
CTRL_STREAM = 1 << 1
CTRL_RISING = 1 << 2
CTRL_FALLING = 1 << 3
CTRL_GATE_ENABLE = 1 << 4

RUN_FILES = ("line.txt", "events.txt", "ring.txt", "memory.txt")

# Samples a register change may take to reach every stage
SETTLE = 64
# Samples between traffic and a clear for counters to be comparable
COUNTER_MARGIN = 32
# Bubble window of the delay line and rounding of the average, in ps
BUBBLE_PS = 2.0
# Samples around a calibration-source selection whose taps may show source transitions
SOURCE_MARGIN = 8
# Tests that must sustain one tag per clock into the memory model
STREAM_TESTS = ("stream", "stream-analysis", "cmp-stream")
# Clocks by which a write window may exceed one per tag written: the flush timeout that the testbench sets (64)
# and 16 beats for the last burst, and up to 12 clocks without a tag at the end of the offered stream, less the
# 31 clocks in which the first burst fills before the window opens
STREAM_ALLOWANCE = 64 + 16 + 12 - 31


# Input files

def decode_line(text):
    """Tap levels of one line from its run-length form: level of tap 0, then taps after which it toggles."""
    fields = text.split(":")
    taps = np.empty(TAPS, dtype=np.uint8)
    level = int(fields[0])
    start = 0
    for flip in [int(field) for field in fields[1:]] + [TAPS - 1]:
        taps[start:flip + 1] = level
        start = flip + 1
        level ^= 1
    return taps


# Decoded lines by their text, as a run repeats few distinct lines
DECODED = {}


def decode_samples(logged, samples):
    """Tap levels of the samples, shape (samples, lines, taps); a sample that was not logged reads as zeros."""
    index = {}
    rows = []
    odd = []
    for row, sample in enumerate(samples):
        texts = logged.get(sample) if sample is not None else None
        if texts is None:
            rows.append([0] * LINES)
        elif len(texts) != LINES:
            rows.append([0] * LINES)
            odd.append((row, texts))
        else:
            rows.append([index.setdefault(text, len(index) + 1) for text in texts])

    # Decode each distinct line once and gather the rows from that table
    table = np.zeros((len(index) + 1, TAPS), dtype=np.uint8)
    for text, number in index.items():
        if text not in DECODED:
            DECODED[text] = decode_line(text)
        table[number] = DECODED[text]
    taps = table[np.array(rows, dtype=np.int64).reshape(len(rows), LINES)]
    for row, texts in odd:
        taps[row] = np.stack([decode_line(text) for text in texts])
    return taps


class LineLog:
    def __init__(self, path, channels):
        self.period_ps = None
        self.scales = []
        self.delays = defaultdict(list)
        self.edges = defaultdict(list)
        self.taps = defaultdict(dict)
        self.selects = [(-(1 << 62), 0)]
        with open(path) as stream:
            for text in stream:
                fields = text.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "T":
                    sample, channel = int(fields[1]), int(fields[2])
                    self.taps[channel][sample] = fields[3:3 + LINES]
                elif kind == "E":
                    channel, falling, time_ps = int(fields[1]), int(fields[2]), float(fields[3])
                    self.edges[(channel, falling)].append(time_ps)
                elif kind == "D":
                    sample, channel, line = int(fields[1]), int(fields[2]), int(fields[3])
                    skew = float(fields[4])
                    delay = np.array([float(field) for field in fields[5:5 + TAPS]])
                    self.delays[(channel, line)].append((sample, skew, np.cumsum(delay)))
                elif kind == "S":
                    self.scales.append((int(fields[1]), float(fields[2])))
                elif kind == "P":
                    self.period_ps = float(fields[1])
                elif kind == "L":
                    self.selects.append((int(fields[1]), int(fields[2], 16)))
        for key in self.edges:
            self.edges[key].sort()

    def scale_at(self, sample):
        value = 1.0
        for start, scale in self.scales:
            if start <= sample:
                value = scale
        return value

    def near_source(self, channel, sample, margin=SOURCE_MARGIN):
        """True when the channel's macro was on the calibration source within margin samples."""
        position = bisect.bisect_right(self.selects, (sample + margin, 1 << 62)) - 1
        while position >= 0:
            start, select = self.selects[position]
            following = self.selects[position + 1][0] if position + 1 < len(self.selects) else 1 << 62
            if following < sample - margin:
                return False
            if select >> channel & 1:
                return True
            position -= 1
        return False

    def line_at(self, channel, line, sample):
        chosen = self.delays[(channel, line)][0]
        for entry in self.delays[(channel, line)]:
            if entry[0] <= sample:
                chosen = entry
        return chosen[1], chosen[2]


class EventLog:
    def __init__(self, path):
        self.test = None
        self.writes = []
        self.responses = []
        self.notes = []
        self.counters = []
        self.globals = []
        self.rates = []
        self.segments = []
        self.end = None
        self.clocks = None
        with open(path) as stream:
            for text in stream:
                fields = text.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "W":
                    self.writes.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[4], 16)))
                elif kind == "B":
                    self.responses.append(int(fields[1]))
                elif kind == "X":
                    self.notes.append((int(fields[1]), fields[2], fields[3:]))
                elif kind == "C":
                    self.counters.append((int(fields[1]), fields[2], int(fields[3]), fields[4], int(fields[5])))
                elif kind == "G" and fields[2:3] == ["RATE"]:
                    self.rates.append(fields[3:])
                elif kind == "G":
                    self.globals.append((int(fields[1]), fields[2], fields[3]))
                elif kind == "SEG":
                    self.segments.append({"name": fields[1], "first": int(fields[2]), "last": int(fields[3]),
                                          "mode": fields[4], "epochs": (int(fields[5]), int(fields[6]))})
                elif kind == "TEST":
                    self.test = fields[1]
                elif kind == "END":
                    self.end = (int(fields[1]), int(fields[2]))
                elif kind == "CLOCKS":
                    self.clocks = int(fields[1])
        self.accesses = hl_check.read_host_log(path)

    def edges_of(self, name):
        return [edge for edge, kind, _ in self.notes if kind == name]


# Settings over time

def build_filters(events, given, report):
    """HFL_FILTERS from the BUILD_ID reads in the log, else from the command line, else None."""
    read = {herald.build_filters(item["data"]) for item in events.accesses
            if item["kind"] == "R" and item["address"] == REG_BUILD_ID and item["response"] == 0}
    if len(read) > 1:
        report.error("settings", f"BUILD_ID reads give filter counts {sorted(read)}")
    if read and given is not None and given not in read:
        report.error("settings", f"BUILD_ID gives {min(read)} filters, the command line {given}")
    return min(read) if read else given


class Settings:
    """Channel settings, coarse count and reset windows, rebuilt from the register writes."""

    def __init__(self, events, channels, report, filters=None):
        self.channels = channels
        self.report = report
        self.filters = build_filters(events, filters, report)
        self.filter_events = []
        registers = herald.FilterRegisters(self.filters or 0, channels)
        filter_writes = [edge for edge, address, _, _ in events.writes if herald.in_filter_range(address)]
        if filter_writes and self.filters is None:
            report.error("settings", f"filter register write at edge {filter_writes[0]}, and neither BUILD_ID nor "
                         "--filters gives the build's filter count")
        self.origins = sorted(events.edges_of("ORIGIN"))
        self.resets = sorted(events.edges_of("RESET"))
        self.clears = sorted(events.edges_of("CLEAR"))
        self.control = defaultdict(list)
        self.offset = defaultdict(list)
        self.loads = []
        self.refused = []

        shadow_control = [CTRL_RESET] * channels
        shadow_offset = [0] * channels
        control = [CTRL_RESET] * channels
        offset = [0] * channels
        load_value = [0, 0]
        origins = list(self.origins)
        for channel in range(channels):
            self.control[channel].append((-(1 << 62), CTRL_RESET))
            self.offset[channel].append((-(1 << 62), 0))

        # Soft reset windows from the write's acceptance to its response
        self.soft_windows = []
        responses = sorted(events.responses)
        for edge, address, data, _ in events.writes:
            if address == REG_SOFT_RESET:
                following = responses[bisect.bisect_left(responses, edge):]
                end = following[0] if following else edge
                for bit in range(5):
                    if data >> bit & 1:
                        self.soft_windows.append((bit, edge, end))

        soft_starts = {}
        for edge, kind, args in events.notes:
            if kind == "SOFT":
                soft_starts[int(args[0])] = edge
            elif kind == "SOFT_END":
                if 0 in soft_starts:
                    self.clears.append(edge)
                soft_starts = {}
        self.clears.sort()

        # A load is refused while an analysis unit is busy, which the guard tells from the host's accesses, and
        # when a channel or the stream writer holds a record, which the testbench arranges and notes after the write
        refused_notes = events.edges_of("LOAD_REFUSED")
        load_guard = guard.LoadGuard(self.origins)
        verdicts = {load.edge: load for load in load_guard.replay(events.accesses)}
        error_reads = sorted((item["edge"], item["data"]) for item in events.accesses
                             if item["kind"] == "R" and item["address"] == REG_ERROR)
        self.refused_loads = []
        self.load_verdicts = []
        error_set = False
        writes = sorted(events.writes)
        for edge, address, data, strobe in writes:
            while origins and origins[0] <= edge:
                start = origins.pop(0)
                shadow_control = [CTRL_RESET] * channels
                shadow_offset = [0] * channels
                control = [CTRL_RESET] * channels
                offset = [0] * channels
                load_value = [0, 0]
                error_set = False
                for channel in range(channels):
                    self.control[channel].append((start, CTRL_RESET))
                    self.offset[channel].append((start, 0))
                registers.reset()
                self.filter_events.append((start, "reset", None))
            if strobe != 0xF and (address in (REG_APPLY, REG_SOFT_RESET, REG_LOAD_LO, REG_LOAD_HI, REG_LOAD)
                                  or REG_CHANNEL_BASE <= address < REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * channels):
                report.error("settings", f"partial strobe write at edge {edge} is not modelled")
            if REG_CHANNEL_BASE <= address < REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * channels:
                channel = (address - REG_CHANNEL_BASE) // REG_CHANNEL_STRIDE
                register = (address - REG_CHANNEL_BASE) % REG_CHANNEL_STRIDE
                if register == CH_CTRL:
                    shadow_control[channel] = data & 0xFFFF
                    if data & CTRL_GATE_ENABLE:
                        report.error("settings", "gating is not used by these tests")
                elif register == CH_OFFSET:
                    shadow_offset[channel] = timing.signed_offset(data)
                elif register in (CH_DEAD_TIME, CH_DIVIDER) and data & 0xFFFF > 1:
                    report.error("settings", "dead time and divider are not used by these tests")
            elif herald.in_filter_range(address):
                registers.write(address, data, strobe)
            elif address == REG_SOFT_RESET and data & RESET_DMA:
                self.filter_events.append((edge, "dma", None))
            elif address == REG_APPLY and data & 1:
                self.filter_events.append((edge, "apply", registers.pending()))
                for channel in range(channels):
                    if shadow_offset[channel] != offset[channel]:
                        if control[channel] & CTRL_ENABLE:
                            self.refused.append((edge, channel))
                        else:
                            offset[channel] = shadow_offset[channel]
                            self.offset[channel].append((edge, offset[channel]))
                    if shadow_control[channel] != control[channel]:
                        control[channel] = shadow_control[channel]
                        self.control[channel].append((edge, control[channel]))
            elif address == REG_ERROR and data & ERROR_LOAD and strobe & 1:
                error_set = False
            elif address == REG_LOAD_LO:
                load_value[0] = data
            elif address == REG_LOAD_HI:
                load_value[1] = data & 0x3FFF
            elif address == REG_LOAD and data & 1:
                noted = any(note >= edge and not any(
                    edge < other <= note for other, other_address, other_data, _ in writes
                    if other_address == REG_LOAD and other_data & 1) for note in refused_notes)
                verdict = verdicts.get(edge)
                if verdict is not None:
                    load_guard.finalize(verdict, self.horizon_before)
                refused = self.load_refused(edge, verdict, noted, error_set, error_reads, report)
                if refused:
                    self.refused_loads.append(edge)
                    error_set = True
                else:
                    self.loads.append((edge + 4, (load_value[1] << 32) | load_value[0]))
                    self.filter_events.append((edge, "load", None))

        for start in origins:
            self.filter_events.append((start, "reset", None))

        # Coarse count pieces: (first sample, count at that sample, epoch at that sample)
        self.pieces = []
        starts = [(origin, 0, "origin") for origin in self.origins] + [(edge, value, "load") for edge, value in self.loads]
        for start, count, kind in sorted(starts):
            self.pieces.append((start, count, kind))

    def horizon_before(self, clock):
        """The bus horizon of a clock from the resets and the loads accepted so far."""
        sample = clock - 1
        starts = [(origin, 0) for origin in self.origins if origin <= sample]
        starts += [(start, value) for start, value in self.loads if start <= sample]
        start, value = max(starts) if starts else (0, 0)
        return timing.bus_horizon((value + sample - start) & (COARSE_TOP - 1))

    def load_refused(self, edge, verdict, noted, error_set, error_reads, report):
        """Whether a load is refused: by the analysis guard, by the record the testbench left in the stream, or,
        when the host's accesses cannot tell whether a unit was still busy, by the ERROR read after it."""
        if verdict is None or verdict.done is None:
            report.error("load", f"load at edge {edge} has no write response in the log")
            return noted
        self.load_verdicts.append((edge, verdict.verdict, verdict.reasons, verdict.settled))
        if verdict.verdict == "refused":
            proof = f" ({', '.join(verdict.settled)} proved busy after the load)" if verdict.settled else ""
            report.note(f"load at edge {edge}: refused, busy: {', '.join(verdict.reasons)}{proof}")
            return True
        if verdict.verdict == "idle":
            outcome = "refused by the record in the stream" if noted else "accepted"
            report.note(f"load at edge {edge}: analysis units idle, {outcome}")
            return noted
        if noted:
            return True
        following = [data for read_edge, data in error_reads if read_edge > verdict.done]
        if error_set or not following:
            report.error("load", f"load at edge {edge}: {', '.join(verdict.reasons)} may still be busy, and no ERROR "
                         "read tells the outcome")
            return False
        refused = bool(following[0] & ERROR_LOAD)
        report.note(f"load at edge {edge}: {', '.join(verdict.reasons)} may still be busy, "
                    f"{'refused' if refused else 'accepted'} by the read of the status register at 0x{REG_ERROR:05X} "
                    "after it")
        return refused

    @staticmethod
    def value_at(history, sample):
        value = history[0][1]
        for start, item in history:
            if start <= sample:
                value = item
            else:
                break
        return value

    def control_at(self, channel, sample):
        return self.value_at(self.control[channel], sample)

    def offset_at(self, channel, sample):
        return self.value_at(self.offset[channel], sample)

    def piece(self, sample):
        index = bisect.bisect_right([piece[0] for piece in self.pieces], sample) - 1
        return index

    def count(self, sample):
        """Unwrapped coarse count of a sample and the wraps since the reset before it."""
        index = self.piece(sample)
        if index < 0:
            return sample, 0
        start, count, _ = self.pieces[index]
        epoch = 0
        for back in range(index, -1, -1):
            piece_start, piece_count, kind = self.pieces[back]
            end = sample + 1 if back == index else self.pieces[back + 1][0]
            last = piece_count + (end - 1 - piece_start)
            epoch += last // COARSE_TOP - piece_count // COARSE_TOP
            if kind == "origin":
                break
        return count + (sample - start), epoch

    def wraps(self, final):
        """Samples at which the count reaches a multiple of 2^46, with the epoch after the wrap."""
        found = []
        for index, (start, count, _) in enumerate(self.pieces):
            end = self.pieces[index + 1][0] if index + 1 < len(self.pieces) else final
            boundary = (count // COARSE_TOP + 1) * COARSE_TOP
            while start + (boundary - count) < end:
                sample = start + (boundary - count)
                found.append((sample, boundary, self.count(sample)[1]))
                boundary += COARSE_TOP
        return found

    def reset_low(self, sample):
        for reset in self.resets:
            following = [origin for origin in self.origins if origin > reset - 1]
            if following and reset <= sample < following[0]:
                return True
        return False


# Model run

class Expected:
    def __init__(self, channel, edge, sample, count, offset, time, epoch):
        self.channel = channel
        self.edge = edge
        self.sample = sample
        self.falling = edge.falling
        self.held = edge.held
        self.count = count
        self.offset = offset
        self.unwrapped = time
        self.clamped = False
        self.epoch = epoch
        self.rank = None
        self.segment = None

    @property
    def time(self):
        return self.unwrapped & TIME_MASK

    @property
    def record(self):
        return records.tag(self.falling, self.channel, self.time)


def run_capture(line_log, settings, channel):
    """Run the model's capture stage over the logged samples of one channel."""
    logged = line_log.taps.get(channel, {})
    if not logged:
        return [], {}
    samples = sorted(logged)

    # Pack the logged samples, with three quiet samples between runs
    rows = []
    for sample in samples:
        if rows and sample - rows[-1] <= 4:
            rows.extend(range(rows[-1] + 1, sample))
        elif rows:
            rows.extend([None, None, None])
        rows.append(sample)
    rows.append(None)

    # Soft resets are left out here, and no segment holds the samples around them
    count = len(rows)
    taps = decode_samples(logged, rows)
    enable = np.zeros(count, dtype=np.int64)
    ready = np.ones(count, dtype=np.int64)
    flush = np.zeros(count, dtype=np.int64)
    for row, sample in enumerate(rows):
        if sample is None:
            continue
        control = settings.control_at(channel, sample)
        enable[row] = 1 if control & CTRL_ENABLE and not settings.reset_low(sample) else 0
    for row in range(1, count):
        if rows[row] is None:
            enable[row] = enable[row - 1]

    stimulus = capture.CaptureInput(
        taps=taps, window=np.full((count, LINES), 192), guard=np.full((count, LINES), 8),
        version=np.zeros(count, dtype=np.int64), ready=ready, token=np.ones(count, dtype=np.int64),
        pending_enable=enable, cal_enable=np.zeros(count, dtype=np.int64),
        cal_falling=np.zeros(count, dtype=np.int64), flush=flush)
    out = capture.run(stimulus)
    edges = []
    for edge in out.edges:
        sample = rows[edge.sample]
        if sample is None:
            continue
        edges.append((sample, edge))
    misses = defaultdict(int)
    for cycle, number in out.misses.items():
        sample = rows[cycle - capture.LATENCY]
        if sample is not None:
            misses[sample] += number
    return edges, misses


def window_capture(line_log, settings, channel, first, last, not_ready=None):
    """Capture over the samples first to last alone, starting with no history."""
    logged = line_log.taps.get(channel, {})
    samples = list(range(first, last + 1))
    count = len(samples)
    taps = decode_samples(logged, samples)
    enable = np.zeros(count, dtype=np.int64)
    ready = np.ones(count, dtype=np.int64)
    for row, sample in enumerate(samples):
        enable[row] = 1 if settings.control_at(channel, sample) & CTRL_ENABLE else 0
        if not_ready and not_ready[0] <= sample <= not_ready[1]:
            ready[row] = 0
    stimulus = capture.CaptureInput(
        taps=taps, window=np.full((count, LINES), 192), guard=np.full((count, LINES), 8),
        version=np.zeros(count, dtype=np.int64), ready=ready, token=np.ones(count, dtype=np.int64),
        pending_enable=enable, cal_enable=np.zeros(count, dtype=np.int64),
        cal_falling=np.zeros(count, dtype=np.int64), flush=np.zeros(count, dtype=np.int64))
    return [(samples[edge.sample], edge) for edge in capture.run(stimulus).edges]


def reset_edges(line_log, settings, channel):
    """Edges that soft resets can leave near their windows.

    A channel reset accepted at edge n discards sample n + 1 and starts capture again at n + 2
    with no history. A table reset takes no edge from its write to its response, and a channel
    may take the first sample again a few clocks ahead of the response, so every end in that
    range is tried. Edges that first showed while no edge was taken can then be accepted later.
    """
    found = []
    for bit, first, last in settings.soft_windows:
        if bit == 0:
            edges = window_capture(line_log, settings, channel, first + 2, last + 40)
        elif bit == 2:
            edges = []
            for end in range(max(first, last - 8), last + 1):
                edges += window_capture(line_log, settings, channel, first - 8, last + 40, (first, end))
        else:
            continue
        found += [(sample, edge) for sample, edge in edges if sample <= last + 12]
    return found


def predict(line_log, settings, channels, report):
    """Tags of every channel, and the other tags that edges around a soft reset can give."""
    table = timing.linear_table()
    tables = [[table] * LINES] * 2
    expected = []
    alternatives = []
    accepted = {}
    window_misses = {}
    for channel in range(channels):
        edges, misses = run_capture(line_log, settings, channel)
        accepted[channel] = edges
        window_misses[channel] = misses
        if settings.soft_windows:
            known = {(sample, edge.falling, tuple(edge.code), tuple(edge.late)) for sample, edge in edges}
            for sample, edge in reset_edges(line_log, settings, channel):
                key = (sample, edge.falling, tuple(edge.code), tuple(edge.late))
                if key not in known:
                    known.add(key)
                    count, epoch = settings.count(sample)
                    offset = settings.offset_at(channel, sample)
                    average = timing.average(timing.edge_values(edge, tables), edge.late)
                    alternatives.append(Expected(channel, edge, sample, count, offset,
                                                 count * PERIOD_LSB - average + offset, epoch))
        previous = None
        previous_clear = None
        for sample, edge in sorted(edges, key=lambda item: (item[0], item[1].held)):
            count, epoch = settings.count(sample)
            offset = settings.offset_at(channel, sample)
            average = timing.average(timing.edge_values(edge, tables), edge.late)
            entry = Expected(channel, edge, sample, count, offset, count * PERIOD_LSB - average + offset, epoch)

            # Keep the channel's own order, from its last reset or counter load on
            restarts = settings.clears + settings.origins + [edge_number for edge_number, _ in settings.loads]
            clear = max([edge_number for edge_number in restarts if edge_number <= sample], default=None)
            if clear != previous_clear:
                previous = None
                previous_clear = clear
            if previous is not None and entry.unwrapped < previous.unwrapped:
                entry.unwrapped = previous.unwrapped
                entry.clamped = True
            previous = entry

            control = settings.control_at(channel, sample)
            entry.selected = bool(control & (CTRL_FALLING if entry.falling else CTRL_RISING))
            entry.streamed = entry.selected and bool(control & CTRL_STREAM)
            expected.append(entry)
    return expected, alternatives, accepted, window_misses


# Comparison

def read_ring(path):
    ring = []
    with open(path) as stream:
        for text in stream:
            fields = text.split()
            if fields:
                ring.append((int(fields[0]), int(fields[1]), int(fields[2], 16)))
    return ring


def read_memory(path):
    writes = []
    with open(path) as stream:
        for text in stream:
            fields = text.split()
            if fields:
                writes.append((int(fields[0]), int(fields[1], 16), int(fields[2]), int(fields[3])))
    return writes


def segment_of(segments, sample):
    for index, segment in enumerate(segments):
        if segment["first"] <= sample < segment["last"]:
            return index
    return None


# Records closer than this to a filter event, in samples, may reach the heralded filters on either side of it
FILTER_MARGIN = SETTLE


def merge_chunk(items, report):
    """Stream order of (sample, held, source, unwrapped time, item) tuples of one count piece."""
    reference = min(item[3] for item in items)
    if (max(item[3] for item in items) - reference) >> (records.TIME_BITS - 1):
        report.error("order", "records between two filter events span more than the time order covers")
    sources = defaultdict(list)
    for _, _, source, unwrapped, item in sorted(items, key=lambda item: item[:2]):
        sources[source].append((unwrapped & TIME_MASK, item))
    return stream.merge(sources, reference & TIME_MASK)


def heralded_filters(events, settings, streamed, report):
    """Run the heralded filters over every predicted record; give the ids of the entries they drop and the
    segments in which a filter was enabled.

    The filters take a record some clocks after its sample. Each record is placed on the side of a filter
    event that its sample is on, which holds while the stream writer takes every record, so a record within
    FILTER_MARGIN samples of an event that changes the filters is reported as not decided.
    """
    dropped = set()
    acted = set()
    enabled = any(kind == "apply" and any(item.enable for item in payload)
                  for _, kind, payload in settings.filter_events)
    if not settings.filters or not enabled:
        return dropped, acted
    segments = events.segments
    bank = herald.HeraldFilters(settings.filters, settings.channels)
    items = [(entry.sample, entry.held, stream.source_of(entry.channel), entry.unwrapped, entry) for entry in streamed]
    for sample, boundary, _ in settings.wraps(events.end[0]):
        items.append((sample, 0, stream.ROLLOVER_SOURCE, boundary * PERIOD_LSB, {"sample": sample}))
    items.sort(key=lambda item: item[:2])
    samples = [item[0] for item in items]
    filter_events = sorted(settings.filter_events, key=lambda event: event[0])
    position = 0
    for index in range(len(filter_events) + 1):
        end = bisect.bisect_left(samples, filter_events[index][0]) if index < len(filter_events) else len(items)
        chunk = items[position:end]
        position = end

        # Records between two events, in stream order
        if chunk and bank.active:
            for item in merge_chunk(chunk, report):
                if isinstance(item, dict):
                    bank.step(herald.MARKER)
                    sample = item["sample"]
                else:
                    if not bank.step(herald.TAG, item.channel, item.time).written:
                        dropped.add(id(item))
                    sample = item.sample
                segment = segment_of(segments, sample)
                if segment is not None:
                    acted.add(segment)
        if index == len(filter_events):
            break

        # The event, and the records too close to it to place
        edge, kind, payload = filter_events[index]
        before = bank.active
        if kind == "reset":
            bank.reset()
        elif kind == "apply":
            bank.apply(payload)
        elif kind == "load":
            bank.load()
        elif kind == "dma":
            bank.dma_reset()
        if before or bank.active:
            low = bisect.bisect_left(samples, edge - FILTER_MARGIN)
            near = samples[low:bisect.bisect_left(samples, edge + FILTER_MARGIN)]
            if near:
                report.error("filters", f"{len(near)} records from samples {near[0]} to {near[-1]} lie near the "
                             f"filter {kind} at edge {edge}, which the model does not place")
    report.note(f"heralded filters: {len(dropped)} tags dropped, {settings.filters} filters, "
                f"{sum(1 for _, kind, _ in filter_events if kind == 'apply')} applies")
    return dropped, acted


def compare_filter_responses(events, settings, report):
    """Responses of the filter register accesses: OKAY in the build's blocks, SLVERR elsewhere in the range."""
    accesses = [item for item in events.accesses if herald.in_filter_range(item["address"])
                and item["response"] is not None]
    if not accesses or settings.filters is None:
        return
    registers = herald.FilterRegisters(settings.filters, settings.channels)
    for item in accesses:
        expected = herald.RESPONSE_OKAY if registers.locate(item["address"]) else herald.RESPONSE_SLVERR
        if item["response"] != expected:
            report.error("filters", f"{'write' if item['kind'] == 'W' else 'read'} of 0x{item['address']:05x} at "
                         f"edge {item['edge']} answered {item['response']}, the model gives {expected}")
    report.note(f"{len(accesses)} filter register responses compared, {settings.filters} filters in the build")


def compare_stream(events, settings, expected, alternatives, ring, memory, report):
    segments = events.segments
    streamed = [entry for entry in expected if entry.streamed]
    for entry in streamed:
        entry.segment = segment_of(segments, entry.sample)
    dropped, acted = heralded_filters(events, settings, streamed, report)
    if dropped:
        streamed = [entry for entry in streamed if id(entry) not in dropped]
    for entry in alternatives:
        if segment_of(segments, entry.sample) is not None:
            report.error("settings", f"channel {entry.channel} sample {entry.sample}: a soft reset reaches into "
                         f"segment {segments[segment_of(segments, entry.sample)]['name']}")

    # Rollover markers of each segment
    markers = []
    for sample, boundary, epoch in settings.wraps(events.end[0]):
        index = segment_of(segments, sample)
        if index is not None:
            markers.append({"sample": sample, "unwrapped": boundary * PERIOD_LSB, "epoch": epoch, "segment": index,
                            "record": records.rollover(epoch)})

    # Rank each segment in merge order, each source in its queue order
    per_segment = defaultdict(list)
    for entry in streamed:
        if entry.segment is not None:
            per_segment[entry.segment].append((entry.unwrapped, stream.source_of(entry.channel), entry.sample,
                                               entry.held, entry))
    for marker in markers:
        per_segment[marker["segment"]].append((marker["unwrapped"], stream.ROLLOVER_SOURCE, marker["sample"], 0,
                                               marker))
    for index in per_segment:
        items = per_segment[index]
        reference = min(item[0] for item in items)
        span = max(item[0] for item in items) - reference
        if span >> (records.TIME_BITS - 1):
            report.error("order", f"{segments[index]['name']}: predicted times span {span} LSB, beyond the "
                         "range the time order covers")
        sources = defaultdict(list)
        for unwrapped, source, _, _, item in sorted(items, key=lambda item: item[2:4]):
            sources[source].append((unwrapped & TIME_MASK, item))
        per_segment[index] = stream.merge(sources, reference & TIME_MASK)
        for rank, item in enumerate(per_segment[index]):
            if isinstance(item, dict):
                item["rank"] = rank
            else:
                item.rank = rank

    # Match every ring record to a predicted one
    by_key = defaultdict(list)
    for entry in streamed:
        by_key[(entry.channel, entry.falling, entry.time)].append(entry)
    for entry in alternatives:
        control = settings.control_at(entry.channel, entry.sample)
        if control & CTRL_STREAM and control & (CTRL_FALLING if entry.falling else CTRL_RISING):
            by_key[(entry.channel, entry.falling, entry.time)].append(entry)
    matched = set()
    observed = defaultdict(list)
    unmatched = 0
    for epoch, number, record in ring:
        fields = records.decode(record)
        if fields["type"] == "tag":
            candidates = [entry for entry in by_key.get((fields["channel"], fields["falling"], fields["time"]), [])
                          if id(entry) not in matched]
            inside = [entry for entry in candidates if entry.segment is not None
                      and segments[entry.segment]["epochs"][0] <= epoch <= segments[entry.segment]["epochs"][1]]
            chosen = inside[0] if inside else (candidates[0] if candidates else None)
            if chosen is None:
                unmatched += 1
                report.error("tag", f"ring epoch {epoch} record {number}: {record:016x} (channel {fields['channel']}, "
                             f"{'falling' if fields['falling'] else 'rising'}, time {fields['time']:015x}) "
                             "matches no predicted tag")
                continue
            matched.add(id(chosen))
            if chosen.segment is not None:
                observed[chosen.segment].append(("tag", chosen, epoch, number))
        elif fields["type"] == "overflow":
            observed["overflow"].append((fields["channel"], fields["count"], epoch, number))
        elif fields["type"] == "rollover":
            candidates = [marker for marker in markers if marker["epoch"] == fields["epoch"]
                          and segments[marker["segment"]]["epochs"][0] <= epoch <= segments[marker["segment"]]["epochs"][1]]
            if not candidates:
                report.error("rollover", f"ring epoch {epoch} record {number}: rollover marker of epoch "
                             f"{fields['epoch']} not predicted")
                continue
            observed[candidates[0]["segment"]].append(("marker", candidates[0], epoch, number))
        else:
            report.error("record", f"ring epoch {epoch} record {number}: reserved record {record:016x}")

    # Place overflow records in the segment of the channel's next tag in the ring
    positions = {}
    ring_order = {(epoch, number): position for position, (epoch, number, _) in enumerate(ring)}
    for index, items in observed.items():
        if index == "overflow":
            continue
        for kind, item, epoch, number in items:
            positions[(epoch, number)] = (index, item)
    written = [None] * len(ring)
    for key, (index, item) in positions.items():
        if not isinstance(item, dict):
            written[ring_order[key]] = ("tag", item.channel)
    for channel, count, epoch, number in observed["overflow"]:
        written[ring_order[(epoch, number)]] = ("overflow", channel)
    targets = stream.overflow_targets(written)
    overflow_by_segment = defaultdict(list)
    for channel, count, epoch, number in observed["overflow"]:
        position = ring_order[(epoch, number)]
        target = targets[position]
        if target is not None:
            target = positions[(ring[target][0], ring[target][1])][0]
        if target is None:
            report.error("overflow", f"overflow record of channel {channel} ({count}) outside every segment")
            continue
        overflow_by_segment[target].append((position, channel, count, epoch))

    summary = {}
    for index, segment in enumerate(segments):
        summary[index] = check_segment(index, segment, per_segment[index], observed[index],
                                       overflow_by_segment[index], ring_order, events, memory, report)

    # A loss or a stopped stream writer changes what the filters see, which the model does not follow
    for index in sorted(acted):
        if summary[index]["mode"] != "exact" or any(summary[index]["lost"].values()):
            report.error("filters", f"{segments[index]['name']}: the heralded filters acted where tags were lost "
                         "or the stream writer stopped, which the model does not decide")
    return summary


def check_segment(index, segment, predicted, observed, overflows, ring_order, events, memory, report):
    name = segment["name"]
    mode = segment["mode"]
    tags = [item for item in predicted if not isinstance(item, dict)]
    marker_count = len(predicted) - len(tags)

    # Stream order
    ranks = [item["rank"] if kind == "marker" else item.rank for kind, item, _, _ in observed]
    for position, rank, previous in stream.order_faults(ranks):
        _, _, epoch, number = observed[position]
        report.error("order", f"{name}: ring epoch {epoch} record {number} leaves out of key order "
                     f"(rank {rank} after {previous})")
    seen_ranks = set(ranks)
    seen_markers = sum(1 for kind, _, _, _ in observed if kind == "marker")
    if seen_markers != marker_count and mode == "exact":
        report.error("rollover", f"{name}: {seen_markers} rollover markers in the ring, {marker_count} predicted")

    # Ranks that may go missing without a report
    free = set()
    tag_ranks = [item.rank for item in tags]
    if mode == "prefix":
        free = stream.unwritten_after_stop(tag_ranks, seen_ranks)
    elif mode == "gap":
        epochs = segment["epochs"]
        before = [item.rank for kind, item, epoch, _ in observed if kind == "tag" and epoch == epochs[0]]
        after = [item.rank for kind, item, epoch, _ in observed if kind == "tag" and epoch == epochs[1]]
        free = stream.unwritten_across_reset(tag_ranks, before, after)

    # Loss accounting per channel
    lost_total = defaultdict(int)
    reported_total = defaultdict(int)
    dropped_samples = defaultdict(list)
    channels = sorted({item.channel for item in tags})
    sequence = sorted([(ring_order[(epoch, number)], "tag", item) for kind, item, epoch, number in observed if kind == "tag"]
                      + [(position, "overflow", (channel, count)) for position, channel, count, _ in overflows],
                      key=lambda entry: entry[0])
    for channel in channels:
        own = [item for item in tags if item.channel == channel]
        missing = [entry for entry in own if entry.rank not in seen_ranks and entry.rank not in free]
        written = [("overflow", item[1]) if kind == "overflow" else ("tag", item.rank) for _, kind, item in sequence
                   if (kind == "overflow" and item[0] == channel) or (kind == "tag" and item.channel == channel)]
        account = stream.account_loss(written, [entry.rank for entry in missing], own[-1].rank)
        for rank, before, reported in account.late:
            report.error("loss", f"{name}: channel {channel} lost {before} tags before rank {rank} "
                         f"but reported {reported}")
        reported = account.reported
        reported_total[channel] = reported
        lost_total[channel] = len(missing)

        # Drops after the channel's last tag can only be reported by a tagless entry
        if account.tail_lost:
            if not account.tail_reported and account.early and reported == len(missing):
                # A full count FIFO takes the last run into its newest entry, which an earlier tag reports
                report.note(f"{name}: channel {channel} dropped its last tags, counted in an earlier report")
            elif not account.tail_reported:
                report.error("loss", f"{name}: channel {channel} dropped its last tags and no overflow record follows "
                             "its last tag")
            else:
                report.note(f"{name}: channel {channel} reports its final drops in a tagless entry")
        dropped_samples[channel] = [entry.sample for entry in missing]
        if mode == "exact" and reported != len(missing):
            report.error("loss", f"{name}: channel {channel} lost {len(missing)} tags, overflow records report {reported}")
        if account.early:
            report.note(f"{name}: channel {channel} loss reported ahead of its tags (count FIFO full)")

    observed_tags = sum(1 for kind, _, _, _ in observed if kind == "tag")
    lost = sum(lost_total.values())
    report.note(f"segment {name} ({mode}, edges {segment['first']} to {segment['last']}): {len(tags)} tags and "
                f"{marker_count} rollover markers predicted, {observed_tags} tags in the ring, {lost} lost, "
                f"{sum(reported_total.values())} reported lost, {len(free)} unreported by rule")

    # Loss ends once the ring is released
    releases = [edge for edge, kind, _ in events.notes if kind == "RELEASE" and segment["first"] <= edge < segment["last"]]
    if releases:
        release = releases[0]
        resumed = [edge for _, _, _, edge in memory if edge > release]
        if resumed:
            first_write = min(resumed)
            late = [sample for samples in dropped_samples.values() for sample in samples if sample > first_write]
            last_drop = max([sample for samples in dropped_samples.values() for sample in samples], default=None)
            report.note(f"{name}: ring released at edge {release}, first write at {first_write}, "
                        f"last dropped tag from sample {last_drop}")
            if late:
                report.error("loss", f"{name}: {len(late)} tags lost after the stream writer resumed")
        for channel in channels:
            report.note(f"{name}: channel {channel} lost {lost_total[channel]}, reported {reported_total[channel]}")
    return {"lost": lost_total, "reported": reported_total, "mode": mode}


def compare_counters(events, settings, expected, accepted, window_misses, summary, report):
    by_channel = defaultdict(list)
    for entry in expected:
        by_channel[entry.channel].append(entry)
    for channel in by_channel:
        by_channel[channel].sort(key=lambda entry: entry.sample)
    samples = {channel: [entry.sample for entry in entries] for channel, entries in by_channel.items()}
    compared = 0
    for edge, segment_name, channel, name, value in events.counters:
        clears = [number for number in settings.clears + settings.origins if number <= edge]
        start = max(clears) if clears else 0
        own = samples.get(channel, [])
        entries = by_channel[channel][bisect.bisect_left(own, start):bisect.bisect_left(own, edge)]
        near = bisect.bisect_left(own, start + COUNTER_MARGIN) - bisect.bisect_left(own, start - COUNTER_MARGIN)
        if near:
            report.note(f"counter {name} of channel {channel} at edge {edge} not compared: edges near the clear")
            continue
        if name == "ACCEPTED":
            predicted = len(entries)
        elif name == "FILTERED":
            predicted = sum(1 for entry in entries if not entry.selected)
        elif name == "MISSING":
            predicted = sum(entry.edge.missing for entry in entries)
        elif name == "MISS":
            predicted = sum(number for sample, number in window_misses[channel].items() if start <= sample < edge)
        elif name == "LOST":
            overlapping = [index for index, segment in enumerate(events.segments)
                           if segment["last"] > start and segment["first"] < edge]
            if any(summary[index]["mode"] != "exact" for index in overlapping):
                continue
            predicted = sum(summary[index]["reported"].get(channel, 0) for index in overlapping) & COUNTER_MASK
        else:
            continue
        compared += 1
        if value != predicted:
            report.error("counter", f"channel {channel} {name} at edge {edge} ({segment_name}): read {value}, "
                         f"predicted {predicted}")
    report.note(f"{compared} counter reads compared")


def compare_load_errors(events, settings, report):
    """ERROR.LOAD and the LOAD_ERROR cause in every read against the loads the model refused.

    A refused load sets both by its write response and a write of 1 clears them by its own. A read answered
    between a change's write and its response is not compared."""
    refused = set(settings.refused_loads)
    changes = []
    for item in events.accesses:
        if item["kind"] != "W" or item["done"] is None:
            continue
        if item["address"] == REG_LOAD and item["data"] & 1 and item["edge"] in refused:
            changes.append((item["edge"], item["done"], "set", (REG_ERROR, REG_IRQ_STATUS)))
        elif item["address"] == REG_ERROR and item["data"] & ERROR_LOAD:
            changes.append((item["edge"], item["done"], "clear", (REG_ERROR,)))
        elif item["address"] == REG_IRQ_STATUS and item["data"] & IRQ_LOAD_ERROR:
            changes.append((item["edge"], item["done"], "clear", (REG_IRQ_STATUS,)))
    changes += [(origin, origin, "clear", (REG_ERROR, REG_IRQ_STATUS)) for origin in settings.origins]
    changes.sort()
    compared = 0
    for item in events.accesses:
        if item["kind"] != "R" or item["address"] not in (REG_ERROR, REG_IRQ_STATUS) or item["response"] != 0:
            continue
        address, edge = item["address"], item["edge"]
        bit = ERROR_LOAD if address == REG_ERROR else IRQ_LOAD_ERROR
        own = [change for change in changes if address in change[3] and change[0] < edge]
        if not own or own[-1][1] >= edge:
            continue
        expected = own[-1][2] == "set"
        compared += 1
        if bool(item["data"] & bit) != expected:
            name = "ERROR.LOAD" if address == REG_ERROR else "IRQ_STATUS.LOAD_ERROR"
            report.error("load", f"{name} read {int(bool(item['data'] & bit))} at edge {edge}, the model gives "
                         f"{int(expected)}")
    if settings.loads or settings.refused_loads:
        report.note(f"load: {len(settings.loads)} loads accepted, {len(settings.refused_loads)} refused, {compared} "
                    "reads of the load-refused bits (0x0003C bit 1 and its interrupt cause) compared")


# An edge of sample n reaches the analysis units in clock n + 23 + d, d being its channel's lane delay
LANE_LATENCY = 23
# Samples before a load in which a tag can still wait for the units or for the horizon
LOAD_REACH = 2000


def check_load_clearance(settings, expected, report):
    """A load is refused while a tag waits in an analysis lane or a context holds an edge the horizon has not
    passed. The guard decides a load from the host's accesses alone, so every load it lets through must be
    clear of both, with any context taking any channel: otherwise the model cannot tell the outcome."""
    for start, _ in settings.loads:
        edge = start - 4
        horizon = settings.horizon_before(edge)
        for entry in expected:
            if not entry.selected or not edge - LOAD_REACH <= entry.sample < edge:
                continue
            arrival = entry.sample + LANE_LATENCY + timing.lane_delay(entry.offset) + entry.held
            if arrival >= edge or not records.time_before(entry.time, horizon):
                report.error("load", f"load at edge {edge}: the tag of channel {entry.channel} from sample "
                             f"{entry.sample} reaches the units in clock {arrival} and is not past the horizon, "
                             "which the model does not decide")
                break


def check_stream_rate(events, report):
    """The rate over the write window, from the first burst written to the last, against one tag per clock."""
    if events.test not in STREAM_TESTS:
        return
    if len(events.rates) != 1:
        report.error("rate", f"{len(events.rates)} RATE lines in the log, one expected")
        return
    try:
        logged, tags, clocks = float(events.rates[0][0]), int(events.rates[0][1]), int(events.rates[0][2])
    except (IndexError, ValueError):
        report.error("rate", f"RATE line not read: {' '.join(events.rates[0])}")
        return
    if tags <= 0 or clocks <= 0:
        report.error("rate", f"no rate from {tags} tags in a write window of {clocks} clocks")
        return

    # Judge the counts, which the logged figure must match to its six decimals
    rate = tags / clocks
    limit = tags / (tags + STREAM_ALLOWANCE)
    report.note(f"stream rate {rate:.6f} tags per clock ({tags} tags in {clocks} clocks), at least {limit:.6f} "
                f"required ({STREAM_ALLOWANCE} clocks of start-up and drain)")
    if abs(rate - logged) > 1e-6:
        report.error("rate", f"RATE line gives {logged:.6f} tags per clock, its counts {rate:.6f}")
    if clocks > tags + STREAM_ALLOWANCE:
        report.error("rate", f"{rate:.6f} tags per clock over the write window, below {limit:.6f}")


def compare_errors(events, settings, report):
    refused = {edge for edge, _ in settings.refused}
    for edge, name, value in events.globals:
        if name == "ERROR":
            report.note(f"status register at 0x{REG_ERROR:05X} reads 0x{int(value):x} at edge {edge}, "
                        f"{len(refused)} refused offset applies")


# Accuracy against the true edges
#
# The reset table reads code c as (c + 1/2) taps of 16 ps. In the delay-line model code c of a line
# covers edge ages from skew + s * D(c) to skew + s * D(c + 1), where D(c) is the sum of the line's
# first c + 1 tap delays and s the PVT scale. A tag averages its four lines, so its error against
# the true edge lies between the four-line means of these bin edges minus the table values. The
# bound is widened by the 2 ps bubble window, which can move a transition by one tap, and by half
# an LSB of rounding. At s = 1 with +/-30% mismatch the bin edges stray from the table by the
# accumulated mismatch and the skew only. At other scales the whole age scales, so the bound grows
# with |s - 1| times the age. Tags held to the channel's previous time are not checked.

def accuracy(line_log, settings, expected, report):
    period = line_log.period_ps
    table = timing.linear_table()
    errors_by_scale = defaultdict(list)
    worst = defaultdict(float)
    checked = 0
    sourced = 0
    for entry in expected:
        if entry.clamped:
            continue
        if line_log.near_source(entry.channel, entry.sample):
            # Tags of a line on the calibration source belong to no input edge
            sourced += 1
            continue
        edge = entry.edge
        sample = entry.sample
        scale = line_log.scale_at(sample)
        low = high = 0.0
        for line in range(LINES):
            source = edge.source[line]
            code = edge.code[line]
            skew, cumulative = line_log.line_at(entry.channel, source, sample)
            value_ps = table[code] * period / PERIOD_LSB
            low += skew + scale * cumulative[code] - value_ps
            high += skew + scale * cumulative[code + 1] - value_ps
        low = low / LINES - BUBBLE_PS - 0.5 * period / PERIOD_LSB
        high = high / LINES + BUBBLE_PS + 0.5 * period / PERIOD_LSB

        # Tag time in ps on the delay line's time base
        count, _ = settings.count(sample)
        fraction = entry.unwrapped - entry.offset - count * PERIOD_LSB
        tag_ps = sample * period + fraction * period / PERIOD_LSB
        truths = line_log.edges.get((entry.channel, entry.falling), [])
        position = bisect.bisect_left(truths, tag_ps)
        nearby = [truths[index] for index in (position - 1, position) if 0 <= index < len(truths)]
        if not nearby:
            report.error("accuracy", f"channel {entry.channel} sample {sample}: no true edge near the tag")
            continue
        inside = [truth for truth in nearby if low <= tag_ps - truth <= high]
        truth = inside[0] if inside else min(nearby, key=lambda value: abs(tag_ps - value))
        error = tag_ps - truth
        checked += 1
        errors_by_scale[round(scale, 3)].append(error)
        worst[round(scale, 3)] = max(worst[round(scale, 3)], max(abs(low), abs(high)))
        if not inside:
            report.error("accuracy", f"channel {entry.channel} sample {sample} "
                         f"{'falling' if entry.falling else 'rising'}: tag {error:+.2f} ps from the true edge, "
                         f"bound {low:+.2f} to {high:+.2f} ps")
    for scale, values in sorted(errors_by_scale.items()):
        values = np.array(values)
        report.note(f"accuracy at PVT scale {scale}: {len(values)} tags, offset from the true edge mean "
                    f"{values.mean():+.2f} ps, sigma {values.std():.2f} ps, largest {np.abs(values).max():.2f} ps, "
                    f"widest bound {worst[scale]:.2f} ps")
    report.note(f"{checked} tags checked against their true edges, {sourced} near the calibration source not checked")


def unit_checkers():
    """Import every check_*.py beside this script that has handles() and check()."""
    folder = Path(__file__).resolve().parent
    modules = []
    for path in sorted(folder.glob("check_*.py")):
        if path.stem == "check_top":
            continue
        spec = importlib.util.spec_from_file_location(path.stem, path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        if hasattr(module, "handles") and hasattr(module, "check"):
            modules.append(module)
    return modules


def main(argv=None):
    args = hl_check.arguments("Check a top-level run against the reference model.", "run",
                              "output folder of the testbench run", top=True, argv=argv)
    run = Path(args.run)
    report = Report()
    if hl_check.missing("check_top", run, RUN_FILES):
        return 1

    print(f"check: reading {run}")
    line_log = LineLog(run / "line.txt", args.channels)
    events = EventLog(run / "events.txt")
    if events.end is None:
        print("FAIL check_top: the run did not finish")
        return 1
    if not events.segments:
        print("FAIL check_top: the run defines no segment to compare")
        return 1
    ring = read_ring(run / "ring.txt")
    memory = read_memory(run / "memory.txt")
    settings = Settings(events, args.channels, report, args.filters)
    print(f"check: test {events.test}, {len(ring)} ring records, {sum(len(v) for v in line_log.taps.values())} "
          f"tap samples, {len(events.segments)} segments")

    # Ring layout
    written = defaultdict(list)
    for index, record, burst, edge in memory:
        written[index].append(record)
    ring_sizes = {int(fields[0]): int(fields[2]) for _, kind, fields in events.notes if kind == "RING"}
    for epoch, number, record in ring:
        known = [size for start, size in ring_sizes.items() if start <= epoch]
        slot = stream.ring_slot(known[-1] if known else stream.RING_SIZE_RESET, number)
        if record not in written.get(slot, []):
            report.error("ring", f"ring epoch {epoch} record {number} not written at ring index {slot}")

    # A compressed ring is compared in its decoded form
    events.compression = None
    if check_cmp.compression_used(events):
        events.compression = check_cmp.check_stream(run, ring, report)
        ring = events.compression.ring

    expected, alternatives, accepted, window_misses = predict(line_log, settings, args.channels, report)
    report.note(f"model: {len(expected)} accepted edges, {sum(1 for entry in expected if entry.streamed)} streamed, "
                f"{sum(1 for entry in expected if entry.clamped)} held to the channel's previous time")
    summary = compare_stream(events, settings, expected, alternatives, ring, memory, report)
    compare_counters(events, settings, expected, accepted, window_misses, summary, report)
    check_stream_rate(events, report)
    compare_errors(events, settings, report)
    compare_filter_responses(events, settings, report)
    compare_load_errors(events, settings, report)
    check_load_clearance(settings, expected, report)
    accuracy(line_log, settings, expected, report)

    # Unit checks of the calibration, analysis and wander tests
    for module in unit_checkers():
        if module.handles(events.test):
            module.check(run, events, settings, expected, report)

    hl_check.clock_rate(run, events.clocks, args.simulator, report)
    return hl_check.finish(report, f"check_top {events.test}", events.end[1])


if __name__ == "__main__":
    sys.exit(main())

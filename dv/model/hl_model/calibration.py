"""Calibration: hits, histograms, tables, windows and offsets, with a resumable capture."""

import bisect
from dataclasses import dataclass, field

import numpy as np

from . import capture, timing

LINES = capture.LINES
TAPS = capture.TAPS
CODES = 192
PERIOD = timing.PERIOD


# Capture over a span of samples, resumable

@dataclass
class CaptureState:
    """What one sample of capture hands the next: dead time per polarity."""

    dead_until: list = field(default_factory=lambda: [-1 << 62, -1 << 62])

    def copy(self):
        return CaptureState(dead_until=list(self.dead_until))


@dataclass
class SpanOutput:
    edges: list = field(default_factory=list)
    misses: dict = field(default_factory=dict)
    cal_hits: list = field(default_factory=list)


def islands(samples, first, last, gap=4, longest=4096):
    """Runs of samples first to last that hold every listed sample, split at quiet gaps."""
    chosen = [sample for sample in samples if first <= sample <= last] if samples is not None else None
    if chosen is None:
        runs, start = [], first
        while start <= last:
            runs.append((start, min(last, start + longest - 1)))
            start += longest
        return runs
    runs = []
    for sample in chosen:
        if runs and sample - runs[-1][1] <= gap and sample - runs[-1][0] < longest:
            runs[-1][1] = sample
        else:
            runs.append([sample, sample])
    return [(start, stop) for start, stop in runs]


def capture_span(taps_of, first, last, window_of, version_of, taking_of, cal_of=None, state=None,
                 samples=None, batch=4096):
    """Run capture on samples first to last from a known state.

    taps_of(sample) gives a (lines, taps) array or None for a quiet sample, window_of(sample) the
    (W, G) pairs of the active version, version_of(sample) its number, taking_of(sample) whether
    the channel takes edges (enabled and tables ready), and cal_of(sample) None or the polarity
    under calibration. samples lists the samples that show a transition; every other sample is
    quiet and is skipped. Sample first - 1 is read as history for the guard and hit rules.
    """
    out = SpanOutput()
    state = state.copy() if state is not None else CaptureState()
    runs = islands(samples, first, last)

    # Islands are searched together: each one starts and ends on a quiet sample, so the rows of the
    # one before never reach into it
    groups, group, size = [], [], 0
    for start, stop in runs:
        rows = stop - start + 3
        if group and size + rows > batch:
            groups.append(group)
            group, size = [], 0
        group.append((start, stop))
        size += rows
    if group:
        groups.append(group)

    for group in groups:
        rows = [sample for start, stop in group for sample in range(start - 1, stop + 2)]
        count = len(rows)
        taps = np.zeros((count, LINES, TAPS), dtype=np.uint8)
        window = np.zeros((count, LINES), dtype=np.int64)
        guard = np.zeros((count, LINES), dtype=np.int64)
        for row, sample in enumerate(rows):
            sample_taps = taps_of(sample)
            if sample_taps is not None:
                taps[row] = sample_taps
            pairs = window_of(sample)
            window[row] = [pair[0] for pair in pairs]
            guard[row] = [pair[1] for pair in pairs]
        zeros = np.zeros(count, dtype=np.int64)
        stimulus = capture.CaptureInput(taps=taps, window=window, guard=guard, version=zeros, ready=zeros,
                                        token=zeros, pending_enable=zeros, cal_enable=zeros,
                                        cal_falling=zeros, flush=zeros)
        search = capture.LineSearch(stimulus)
        present = (search.candidate >= 0).any(axis=1)
        late = search.late_first.any(axis=1)
        hit = search.cal_hit.any(axis=1)
        busy = np.flatnonzero(present.any(axis=1) | late.any(axis=1) | hit.any(axis=1))
        inner = set()
        position = 0
        for start, stop in group:
            inner.update(range(position + 1, position + stop - start + 2))
            position += stop - start + 3

        for row in busy:
            if row not in inner:
                continue
            sample = rows[row]
            if sample < first or sample > last:
                continue
            accepted = []
            missed = 0
            taking = taking_of(sample)
            for polarity in (capture.RISING, capture.FALLING):
                if not taking or sample <= state.dead_until[polarity]:
                    continue
                if present[row, polarity]:
                    edge = capture.collect(search, row, polarity, version_of(sample))
                    edge.sample = sample
                    accepted.append(edge)
                    state.dead_until[polarity] = sample + 2
                elif late[row, polarity]:
                    missed += 1
            accepted.sort(key=lambda edge: (-edge.key, edge.falling))
            for order, edge in enumerate(accepted):
                edge.held = order
                edge.cycle = sample + capture.LATENCY + order
                out.edges.append(edge)
            if missed:
                out.misses[sample] = missed

            polarity = cal_of(sample) if cal_of is not None else None
            if polarity is not None and hit[row, polarity]:
                codes = [int(search.lowest[row, line, polarity]) if search.cal_hit[row, line, polarity] else -1
                         for line in range(LINES)]
                out.cal_hits.append((sample, codes))
    out.final = state
    return out


# Settings

K_MIN = 14
K_MAX = 24
M_MAX = 20
OFFSET_MIN = -32768
OFFSET_MAX = 32767
PAIR_CYCLES = 2
PAIR_DISTANCE = 2047
SOURCE_LOOKBACK = 5
CLOSE_DISTANCE = 4 * PERIOD
CLOSE_COUNT_MAX = (1 << 32) - 1
CLEAR_CLOCKS = 192

CONFIG_RESET = 0x00080E00
SETTLE_RESET = 16
OFFSET_CONFIG_RESET = 0x00000A00


def clamp_k(k):
    return min(max(k, K_MIN), K_MAX)


def clamp_m(m):
    return min(m, M_MAX)


@dataclass(frozen=True)
class Config:
    """The settings a START or OFFSET_START takes."""

    channel: int = 0
    falling: int = 0
    source: int = 0
    background: int = 0
    k: int = 14
    guard: int = 8
    settle: int = SETTLE_RESET
    limit: int = 0
    reference: int = 0
    m: int = 10
    auto_load: int = 0

    @classmethod
    def from_registers(cls, config=CONFIG_RESET, settle=SETTLE_RESET, limit=0, offset_config=OFFSET_CONFIG_RESET):
        return cls(channel=config & 0xF, falling=(config >> 4) & 1, source=(config >> 5) & 1,
                   background=(config >> 6) & 1, k=clamp_k((config >> 8) & 0x1F), guard=(config >> 16) & 0x1F,
                   settle=settle & 0xFFFF, limit=limit & 0xFFFFFFFF, reference=offset_config & 0xF,
                   m=clamp_m((offset_config >> 8) & 0x1F), auto_load=(offset_config >> 16) & 1)

    @property
    def hits(self):
        return 1 << self.k


# Tables and windows from histograms

def line_table(histogram, k, guard):
    """Bin centres of one line, v(c) = (2 S_c + h_c + 2^(K-12)) >> (K-11), and its window pair."""
    values = []
    below = 0
    for code in range(CODES):
        count = int(histogram[code])
        values.append((2 * below + count + (1 << (k - 12))) >> (k - 11))
        below += count
    used = [code for code in range(CODES) if histogram[code] > 0]
    window = min(used[-1] + 1 + guard, CODES) if used else CODES
    return values, (window, guard)


def channel_tables(histograms, k, guard):
    """Tables and window pairs of the four lines."""
    results = [line_table(histograms[line], k, guard) for line in range(LINES)]
    return [values for values, _ in results], [pair for _, pair in results]


def write_sequence(histograms, k, guard):
    """Table port writes of a finished run in order: ("table", line, code, value) then ("window", line, W, G)."""
    tables, windows = channel_tables(histograms, k, guard)
    writes = [("table", line, code, tables[line][code]) for line in range(LINES) for code in range(CODES)]
    writes += [("window", line, windows[line][0], windows[line][1]) for line in range(LINES)]
    return writes


# Counting hits

def select_held(select, first, last, source, settle):
    """Samples first to last whose cal_select bit equalled source in every cycle from k - settle to k.

    select(cycle) gives the channel's cal_select bit; it is read from first - settle on.
    """
    cycles = np.arange(first - settle, last + 1)
    values = np.array([select(int(cycle)) for cycle in cycles], dtype=np.int64)
    wrong = np.where(values != source, cycles, np.iinfo(np.int64).min)
    last_wrong = np.maximum.accumulate(wrong)
    return last_wrong[settle:] < np.arange(first, last + 1) - settle


class RunCounter:
    """Hit counting of one code-density run, fed in sample order.

    feed() takes sorted sample numbers, their hit codes (one column per line, -1 for none) and whether
    cal_select was held at SOURCE over the settle time. Lines stop at N hits, and the run ends with the
    sample that gives the last line its N-th hit.
    """

    def __init__(self, channel_number, config, begin):
        self.channel = channel_number
        self.config = config
        self.begin = begin
        self.histograms = [np.zeros(CODES, dtype=np.int64) for _ in range(LINES)]
        self.counts = [0] * LINES
        self.nth = [None] * LINES
        self.end = None

    def counting(self, sample):
        if sample < self.begin + self.config.settle:
            return False
        return not self.config.limit or sample < self.begin + self.config.limit

    def feed(self, samples, codes, select_ok=None):
        if self.end is not None:
            return
        samples = np.asarray(samples, dtype=np.int64)
        codes = np.asarray(codes, dtype=np.int64).reshape(-1, LINES)
        usable = samples >= self.begin + self.config.settle
        if self.config.limit:
            usable &= samples < self.begin + self.config.limit
        if select_ok is not None:
            usable &= np.asarray(select_ok, dtype=bool)
        n = self.config.hits
        for line in range(LINES):
            room = n - self.counts[line]
            if room <= 0:
                continue
            taken = np.flatnonzero(usable & (codes[:, line] >= 0))[:room]
            if len(taken) == 0:
                continue
            self.histograms[line] += np.bincount(codes[taken, line], minlength=CODES)[:CODES]
            self.counts[line] += len(taken)
            if self.counts[line] == n:
                self.nth[line] = int(samples[taken[-1]])
        if all(sample is not None for sample in self.nth):
            self.end = max(self.nth)

    def counts_through(self, samples, codes, select_ok, last):
        """Counts per line with the hits of samples up to last, for a register read in mid-run."""
        probe = RunCounter(self.channel, self.config, self.begin)
        keep = np.asarray(samples) <= last
        probe.feed(np.asarray(samples)[keep], np.asarray(codes)[keep],
                   None if select_ok is None else np.asarray(select_ok)[keep])
        return probe.counts

    @property
    def finished(self):
        return self.end is not None

    def timed_out(self, through):
        """True once sample through is past the limit and the run has not ended."""
        return (self.end is None and bool(self.config.limit)
                and through >= self.begin + self.config.limit - 1)

    @property
    def lines_done(self):
        return sum(1 << line for line in range(LINES) if self.counts[line] >= self.config.hits)


def background_channel(enabled, start):
    """First channel at or after start whose enable is in force, wrapping, or None."""
    count = len(enabled)
    for step in range(count):
        number = (start + step) % count
        if enabled[number]:
            return number
    return None


# Offset calibration

@dataclass
class CalTag:
    channel: int
    cycle: int
    falling: int
    time: int


def signed_time(value):
    value &= (1 << 58) - 1
    return value - (1 << 58) if value >> 57 else value


def close_tags(tags, begin, falling):
    """Tags that break the source rule: the previous or next tag of the same channel and polarity, from
    capture cycle begin on, is less than CLOSE_DISTANCE away. Returns the ids of those tags."""
    by_channel = {}
    for tag in tags:
        if tag.falling == falling and tag.cycle >= begin:
            by_channel.setdefault(tag.channel, []).append(tag)
    close = set()
    for items in by_channel.values():
        items.sort(key=lambda tag: tag.cycle)
        for index, tag in enumerate(items):
            for neighbour in (index - 1, index + 1):
                if 0 <= neighbour < len(items) and abs(signed_time(items[neighbour].time - tag.time)) < CLOSE_DISTANCE:
                    close.add(id(tag))
    return close


@dataclass
class OffsetRun:
    """Outcome of an offset run: proposals and the cycle at which each channel completed or failed."""

    proposals: dict
    completed: dict
    failed: dict
    timed_out: bool
    end: int
    pairs: dict
    left_out: dict
    close_count: int


def offset_run_detail(config, begin, participants, tags, offsets, stop=None):
    """Pairs, sums, close tags and proposals of an offset run.

    tags are CalTag items of every channel on the source; offsets maps each channel to its signed offset.
    A pair whose channel tag or reference tag is close is left out and counted while its channel has
    neither completed nor failed, and a channel fails with its 2^M-th pair left out.
    """
    pairs_needed = 1 << config.m
    mask = (1 << 58) - 1

    def usable(tag):
        if tag.falling != config.falling or tag.cycle < begin + config.settle:
            return False
        if config.limit and tag.cycle >= begin + config.limit:
            return False
        return stop is None or tag.cycle < stop

    close = close_tags(tags, begin, config.falling)
    reference = sorted([tag for tag in tags if tag.channel == config.reference and usable(tag)],
                       key=lambda tag: tag.cycle)
    reference_cycles = [tag.cycle for tag in reference]
    sums = {number: 0 for number in participants}
    pairs = {number: 0 for number in participants}
    left_out = {number: 0 for number in participants}
    completed = {}
    failed = {}
    close_count = 0
    for tag in sorted(tags, key=lambda item: item.cycle):
        number = tag.channel
        if number not in participants or number in completed or number in failed or not usable(tag):
            continue
        raw = (tag.time - offsets[number]) & mask
        low = bisect.bisect_left(reference_cycles, tag.cycle - PAIR_CYCLES)
        high = bisect.bisect_right(reference_cycles, tag.cycle + PAIR_CYCLES)
        for candidate in reference[low:high]:
            raw_reference = (candidate.time - offsets[config.reference]) & mask
            if abs(signed_time(raw - raw_reference)) > PAIR_DISTANCE:
                continue
            if id(tag) in close or id(candidate) in close:
                left_out[number] += 1
                close_count = min(close_count + 1, CLOSE_COUNT_MAX)
                if left_out[number] == pairs_needed:
                    failed[number] = tag.cycle
            else:
                sums[number] += signed_time(tag.time - candidate.time)
                pairs[number] += 1
                if pairs[number] == pairs_needed:
                    completed[number] = tag.cycle
            break

    proposals = {}
    for number in completed:
        total = sums[number]
        mean = total if config.m == 0 else (total + (1 << (config.m - 1))) >> config.m
        proposals[number] = min(max(offsets[number] - mean, OFFSET_MIN), OFFSET_MAX)
    settled = {**completed, **failed}
    end = max(settled.values()) if len(settled) == len(participants) and settled else None
    if not participants:
        end = begin
    timed_out = end is None and bool(config.limit) and (stop is None or stop >= begin + config.limit)
    return OffsetRun(proposals=proposals, completed=completed, failed=failed, timed_out=timed_out, end=end,
                     pairs=pairs, left_out=left_out, close_count=close_count)


def offset_run(config, begin, participants, tags, offsets, stop=None):
    """Returns (proposals, completed cycle per channel, timed_out, end cycle, pairs) of offset_run_detail."""
    run = offset_run_detail(config, begin, participants, tags, offsets, stop)
    return run.proposals, run.completed, run.timed_out, run.end, run.pairs


# Registers

CAL_CTRL = 0x800
CAL_CONFIG = 0x804
CAL_SETTLE = 0x808
CAL_TIME_LIMIT = 0x80C
CAL_OFFSET_CONFIG = 0x810
CAL_STATUS = 0x814
CAL_LINE_COUNT0 = 0x818
CAL_RUN_COUNT = 0x828
CAL_DONE_MASK = 0x82C
CAL_TIMEOUT_MASK = 0x830
CAL_OFFSET_MASK = 0x834
CAL_CLOSE_COUNT = 0x838
CAL_CLOSE_MASK = 0x83C
CAL_PROPOSED = 0x840

COMMAND_START = 1
COMMAND_ABORT = 2
COMMAND_OFFSET_START = 4
COMMAND_LOAD_OFFSETS = 8

SETTING_MASKS = {CAL_CONFIG: 0x001F1F7F, CAL_SETTLE: 0xFFFF, CAL_TIME_LIMIT: 0xFFFFFFFF, CAL_OFFSET_CONFIG: 0x00011F0F}
SETTING_RESETS = {CAL_CONFIG: CONFIG_RESET, CAL_SETTLE: SETTLE_RESET, CAL_TIME_LIMIT: 0,
                  CAL_OFFSET_CONFIG: OFFSET_CONFIG_RESET}


class RegisterFile:
    """The settings registers over time and the commands, from writes (cycle, address, data, strobe)."""

    def __init__(self, writes, resets=()):
        self.changes = {address: [(-(1 << 62), value)] for address, value in SETTING_RESETS.items()}
        self.commands = []
        resets = sorted(resets)
        for cycle, address, data, strobe in sorted(writes):
            while resets and resets[0] <= cycle:
                start = resets.pop(0)
                for register, value in SETTING_RESETS.items():
                    self.changes[register].append((start, value))
            if address in SETTING_MASKS:
                value = self.at(address, cycle)
                for byte in range(4):
                    if strobe >> byte & 1:
                        value = (value & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
                self.changes[address].append((cycle, value & SETTING_MASKS[address]))
            elif address == CAL_CTRL and strobe & 1 and data & 0xF:
                self.commands.append((cycle, data & 0xF))

    def at(self, address, cycle):
        value = self.changes[address][0][1]
        for start, item in self.changes[address]:
            if start <= cycle:
                value = item
        return value

    def config(self, cycle):
        return Config.from_registers(self.at(CAL_CONFIG, cycle), self.at(CAL_SETTLE, cycle),
                                     self.at(CAL_TIME_LIMIT, cycle), self.at(CAL_OFFSET_CONFIG, cycle))

    def starts(self):
        """Code-density starts; an OFFSET_START written with START is ignored, the START is not."""
        return [cycle for cycle, command in self.commands if command & COMMAND_START]

    def offset_starts(self):
        return [cycle for cycle, command in self.commands
                if command & COMMAND_OFFSET_START and not command & COMMAND_START]

    def aborts(self):
        return [cycle for cycle, command in self.commands if command & COMMAND_ABORT]

    def loads(self):
        return [cycle for cycle, command in self.commands if command & COMMAND_LOAD_OFFSETS]


STATUS_BUSY = 1 << 0
STATUS_CLEARING = 1 << 4


def start_outcome(start, busy_until, status_reads, next_command):
    """Whether a START written at edge start begins a run: "taken", "ignored", or None when the host's
    accesses cannot tell.

    busy_until is the edge before which the unit is surely busy with the run before (it counts, or clears
    its histograms for CLEAR_CLOCKS after a time-out or an abort), None when no run came before.
    status_reads are the (edge, data) of the CAL_STATUS reads since that run started. A read before the
    START that shows BUSY clear proves the unit idle, because only a start makes it busy. A read after it,
    before the next command, that shows CLEARING proves it busy, because the clear began before the START.
    """
    if busy_until is None:
        return "taken"
    if start < busy_until:
        return "ignored"
    before = [data for edge, data in status_reads if edge < start]
    if before and not before[-1] & STATUS_BUSY:
        return "taken"
    after = [data for edge, data in status_reads if start < edge < next_command]
    if after and after[0] & STATUS_CLEARING:
        return "ignored"
    return None

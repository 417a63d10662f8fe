"""Wander statistics: TE sampling, TIE, MTIE and TDEV sums."""

import bisect
from collections import deque
from dataclasses import dataclass

import numpy as np

from .records import TIME_BITS, TIME_MASK

WINDOWS = (1, 2, 5, 10, 20, 50, 100, 200, 500, 1000)
PERIOD = 4096
COUNT_MASK = (1 << 46) - 1
HALF_TIME = 1 << (TIME_BITS - 1)
TAU0_MIN = 8192
TAU0_COUNT_MASK = (1 << 24) - 1
PRESETS = {1: 480000, 2: 960000, 3: 2400000, 4: 4800000, 5: 9600000, 6: 16000000}
START_LEAD = 64
RING = 4096

TE_BITS = 48
PREFIX_BITS = 64
WIDTHS = {"samples": 40, "missing": 40, "te": 48, "tie_sum": 64, "tie_squares": 128,
          "mtie": 48, "tdev_count": 40, "tdev_sum": 160}

# Register offsets from 0x03000
BASE = 0x03000
CTRL = 0x00
TAU0 = 0x04
PERIOD_REGISTER = 0x08
SNAPSHOT = 0x0C
STATUS = 0x10
START_LO = 0x14
START_HI = 0x18
SELECT = 0x1C
SAMPLES_LO = 0x20
MISSING_LO = 0x28
TE_LO = 0x30
TIE_SUM_LO = 0x38
TIE_SQUARES_0 = 0x40
N_REGISTER = 0x50
MTIE_LO = 0x54
TDEV_COUNT_LO = 0x5C
TDEV_SUM_0 = 0x64
LAST = 0x74
TAU0_RESET = 0x01075300
STATUS_RUNNING = 1 << 0
STATUS_SNAPSHOT_BUSY = 1 << 1
STATUS_ENGINE_BUSY = 1 << 2


def mask(bits):
    return (1 << bits) - 1


def signed(value, bits):
    value &= mask(bits)
    return value - (1 << bits) if value >> (bits - 1) else value


# Settings

@dataclass(frozen=True)
class Control:
    enable: int = 0
    tested: int = 0
    tested_falling: int = 0
    reference: int = 0
    reference_falling: int = 0

    @classmethod
    def decode(cls, word):
        return cls(enable=word & 1, tested=(word >> 4) & 0xF, tested_falling=(word >> 8) & 1,
                   reference=(word >> 12) & 0xF, reference_falling=(word >> 16) & 1)

    def encode(self):
        return (self.enable | self.tested << 4 | self.tested_falling << 8 | self.reference << 12
                | self.reference_falling << 16)


CTRL_FIELDS = 0x1F1F1


def tau0_written(word):
    """WND_TAU0 as stored: a COUNT below the minimum is written as the minimum."""
    count = word & TAU0_COUNT_MASK
    return (word & (7 << 24)) | max(count, TAU0_MIN)


def tau0_clocks(word):
    preset = (word >> 24) & 7
    return PRESETS.get(preset, word & TAU0_COUNT_MASK)


def start_count(coarse_count):
    return (coarse_count + START_LEAD) & COUNT_MASK


def tick(start, tau0, index):
    return ((start + index * tau0) * PERIOD) & TIME_MASK


def at_or_after(a, b):
    return not ((a - b) & TIME_MASK) >> (TIME_BITS - 1)


# TE samples

def raw_samples(events, control, start, tau0, windows):
    """Raw TE of windows 0 .. windows-1 (None for a missing window).

    events holds (channel, falling, time) in corrected time, in any order.
    """
    origin = tick(start, tau0, 0)
    span = tau0 * PERIOD
    reference, tested = [], []
    for channel, falling, time in events:
        offset = (time - origin) & TIME_MASK
        if offset >= HALF_TIME or offset >= span * windows:
            continue
        if channel == control.reference and falling == control.reference_falling:
            reference.append(offset)
        if channel == control.tested and falling == control.tested_falling:
            tested.append(offset)
    reference.sort()
    tested.sort()

    raws = []
    for window in range(windows):
        low, high = window * span, (window + 1) * span
        first = bisect.bisect_left(reference, low)
        if first == len(reference) or reference[first] >= high:
            raws.append(None)
            continue
        begin = reference[first]
        after = bisect.bisect_left(tested, begin)
        if after == len(tested) or tested[after] >= high:
            raws.append(None)
            continue
        raws.append(tested[after] - begin)
    return raws


def raw_samples_brute(events, control, start, tau0, windows):
    """The same by the rule's words, one window at a time with the modular time order."""
    raws = []
    for window in range(windows):
        low, high = tick(start, tau0, window), tick(start, tau0, window + 1)

        def inside(time, first):
            return at_or_after(time, first) and not at_or_after(time, high)

        references = [time for channel, falling, time in events
                      if channel == control.reference and falling == control.reference_falling and inside(time, low)]
        if not references:
            raws.append(None)
            continue
        begin = min(references, key=lambda time: (time - low) & TIME_MASK)
        tests = [time for channel, falling, time in events
                 if channel == control.tested and falling == control.tested_falling and inside(time, begin)]
        if not tests:
            raws.append(None)
            continue
        end = min(tests, key=lambda time: (time - low) & TIME_MASK)
        raws.append((end - begin) & TIME_MASK)
    return raws


# Statistics as the specification builds them

class Wander:
    """Results of one run, fed one window at a time."""

    def __init__(self, period=0):
        self.period = period & mask(32)
        self.half = self.period >> 1
        self.samples = 0
        self.missing = 0
        self.te = 0
        self.previous_raw = None
        self.tie_sum = 0
        self.tie_squares = 0
        self.history = []
        self.prefix = [0] * RING
        self.maximum = {n: deque() for n in WINDOWS}
        self.minimum = {n: deque() for n in WINDOWS}
        self.mtie = {n: 0 for n in WINDOWS}
        self.tdev_count = {n: 0 for n in WINDOWS}
        self.tdev_sum = {n: 0 for n in WINDOWS}

    def step(self, raw):
        if raw is None:
            self.missing = (self.missing + 1) & mask(WIDTHS["missing"])
            return
        k = self.samples

        # Unwrap
        if k == 0:
            x = signed(raw, TE_BITS)
        else:
            step = raw - self.previous_raw
            if step < -self.half:
                step += self.period
            elif step >= self.period - self.half:
                step -= self.period
            x = signed(self.te + step, TE_BITS)
            self.tie_sum = signed(self.tie_sum + step, WIDTHS["tie_sum"])
            self.tie_squares = (self.tie_squares + step * step) & mask(WIDTHS["tie_squares"])
        self.previous_raw = raw
        self.te = x
        self.history.append(x)

        # Prefix ring: X_{k+1} at index (k + 1) mod RING
        prefix = (self.prefix[k % RING] + x) & mask(PREFIX_BITS)
        self.prefix[(k + 1) % RING] = prefix
        self.samples = (k + 1) & mask(WIDTHS["samples"])

        for n in WINDOWS:
            # Monotonic deques over x_{k-n} .. x_k
            high, low = self.maximum[n], self.minimum[n]
            while high and self.history[high[-1]] <= x:
                high.pop()
            high.append(k)
            while low and self.history[low[-1]] >= x:
                low.pop()
            low.append(k)
            while high[0] < k - n:
                high.popleft()
            while low[0] < k - n:
                low.popleft()
            if k >= n:
                spread = (self.history[high[0]] - self.history[low[0]]) & mask(TE_BITS)
                self.mtie[n] = max(self.mtie[n], spread)

            # Second difference ending at X_{k+1}
            first = k + 1 - 3 * n
            if first >= 0:
                ring = [self.prefix[(first + part * n) % RING] for part in range(4)]
                difference = signed(ring[3] - 3 * ring[2] + 3 * ring[1] - ring[0], PREFIX_BITS)
                self.tdev_sum[n] = (self.tdev_sum[n] + difference * difference) & mask(WIDTHS["tdev_sum"])
                self.tdev_count[n] = (self.tdev_count[n] + 1) & mask(WIDTHS["tdev_count"])

    def results(self):
        return Results(samples=self.samples, missing=self.missing, te=self.te if self.samples else 0,
                       tie_sum=self.tie_sum, tie_squares=self.tie_squares, mtie=dict(self.mtie),
                       tdev_count=dict(self.tdev_count), tdev_sum=dict(self.tdev_sum))


@dataclass
class Results:
    samples: int = 0
    missing: int = 0
    te: int = 0
    tie_sum: int = 0
    tie_squares: int = 0
    mtie: dict = None
    tdev_count: dict = None
    tdev_sum: dict = None

    @property
    def windows(self):
        return self.samples + self.missing

    @classmethod
    def cleared(cls):
        return cls(mtie={n: 0 for n in WINDOWS}, tdev_count={n: 0 for n in WINDOWS},
                   tdev_sum={n: 0 for n in WINDOWS})


def history(raws, period):
    """Results after each number of windows, from 0 to len(raws)."""
    engine = Wander(period)
    out = [engine.results()]
    for raw in raws:
        engine.step(raw)
        out.append(engine.results())
    return out


# Register words

def signed_words(value, bits):
    count = (bits + 31) // 32
    value = signed(value, bits) & mask(32 * count)
    return [(value >> (32 * index)) & mask(32) for index in range(count)]


def unsigned_words(value, bits):
    count = (bits + 31) // 32
    value &= mask(bits)
    return [(value >> (32 * index)) & mask(32) for index in range(count)]


def result_registers(results, select):
    """Snapshot registers (offset to word) with WND_SELECT at select."""
    out = {}

    def place(offset, values):
        for index, value in enumerate(values):
            out[offset + 4 * index] = value

    place(SAMPLES_LO, unsigned_words(results.samples, WIDTHS["samples"]))
    place(MISSING_LO, unsigned_words(results.missing, WIDTHS["missing"]))
    place(TE_LO, signed_words(results.te, WIDTHS["te"]))
    place(TIE_SUM_LO, signed_words(results.tie_sum, WIDTHS["tie_sum"]))
    place(TIE_SQUARES_0, unsigned_words(results.tie_squares, WIDTHS["tie_squares"]))
    out[N_REGISTER] = WINDOWS[select] if select < len(WINDOWS) else 0
    n = WINDOWS[select] if select < len(WINDOWS) else None
    place(MTIE_LO, unsigned_words(results.mtie[n] if n else 0, WIDTHS["mtie"]))
    place(TDEV_COUNT_LO, unsigned_words(results.tdev_count[n] if n else 0, WIDTHS["tdev_count"]))
    place(TDEV_SUM_0, unsigned_words(results.tdev_sum[n] if n else 0, WIDTHS["tdev_sum"]))
    return out


# Textbook forms, one pass over every window

def brute_mtie(samples, n):
    """Largest peak-to-peak TE over every window of n + 1 consecutive samples, or 0."""
    values = np.asarray(samples, dtype=np.int64)
    if len(values) < n + 1:
        return 0
    windows = np.lib.stride_tricks.sliding_window_view(values, n + 1)
    return int((windows.max(axis=1) - windows.min(axis=1)).max())


def brute_tdev(samples, n):
    """Sum of squared second differences of n-sample sums, and the term count."""
    values = np.asarray([int(value) for value in samples], dtype=np.int64)
    if len(values) < 3 * n:
        return 0, 0
    assert np.abs(values).max(initial=0) < (1 << 52), "window sums would overflow int64"
    sums = np.lib.stride_tricks.sliding_window_view(values, n).sum(axis=1)
    terms = len(values) - 3 * n + 1
    total = 0
    for start in range(terms):
        difference = int(sums[start]) - 2 * int(sums[start + n]) + int(sums[start + 2 * n])
        total += difference * difference
    return total, terms


def brute_unwrap(raws, period):
    """TE by the unwrap rule on exact integers, without the 48-bit wrap."""
    half = period >> 1
    out = []
    for index, raw in enumerate(raws):
        if index == 0:
            out.append(raw)
            continue
        step = raw - raws[index - 1]
        if step < -half:
            step += period
        elif step >= period - half:
            step -= period
        out.append(out[-1] + step)
    return out

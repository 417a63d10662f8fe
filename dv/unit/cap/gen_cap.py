#!/usr/bin/env python3
"""Capture unit stimulus generator."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_model import capfile, capture  # noqa: E402

LINES = 4
TAPS = 192
PERIOD_PS = 1e6 / 480.0
TAP_PS = 16.0
MISMATCH = 0.3
METASTABLE_PS = 2.0
READY_AFTER = 24
ENABLE_AT = 4
DRAIN = 24
CHUNK = 2048


class DelayLine:
    """Four lines of 192 taps with per-tap mismatch and per-line skew."""

    def __init__(self, rng, skew_ps=15.0):
        delays = TAP_PS * (1.0 + rng.uniform(-MISMATCH, MISMATCH, size=(LINES, TAPS)))
        self.reach = np.cumsum(delays, axis=1)
        self.skew = rng.uniform(-skew_ps, skew_ps, size=LINES)

    def straddle(self, cycle, scale, rng):
        """An edge time that reaches tap 0 of some lines just before sample cycle, and of others after."""
        return cycle * PERIOD_PS - np.mean(self.skew + scale * self.reach[:, 0]) + rng.uniform(-3, 3)

    def render(self, edges, first_level, samples, scale, rng):
        """Tap vectors of samples 0 .. samples-1 for an input with the given edge times in ps."""
        edges = np.asarray(sorted(edges), dtype=float)
        padded = np.concatenate(([-1e18], edges, [1e18]))
        scale = np.broadcast_to(np.asarray(scale, dtype=float), (samples,))
        taps = np.zeros((samples, LINES, TAPS), dtype=np.uint8)
        for start in range(0, samples, CHUNK):
            stop = min(start + CHUNK, samples)
            sample = np.arange(start, stop)[:, None, None]
            when = (sample * PERIOD_PS - self.skew[None, :, None]
                    - scale[start:stop, None, None] * self.reach[None, :, :])
            index = np.searchsorted(edges, when, side="right")
            level = (first_level + index) & 1
            # Taps that sample within 2 ps of a transition come out random
            near = np.minimum(when - padded[index], padded[index + 1] - when) < METASTABLE_PS
            random = rng.integers(0, 2, size=level.shape)
            taps[start:stop] = np.where(near, random, level)
        return taps


class Run:
    """One reset-to-drain stimulus for the capture unit."""

    def __init__(self, name, samples, rng):
        self.name = name
        self.rng = rng
        self.samples = samples + DRAIN
        count = self.samples
        self.taps = np.zeros((count, LINES, TAPS), dtype=np.uint8)
        self.window = np.full((count, LINES), 192)
        self.guard = np.full((count, LINES), 8)
        self.version = np.zeros(count, int)
        self.ready = np.ones(count, int)
        self.ready[:READY_AFTER] = 0
        self.token = np.zeros(count, int)
        self.enable = np.zeros(count, int)
        self.cal_enable = np.zeros(count, int)
        self.cal_falling = np.zeros(count, int)
        self.flush = np.zeros(count, int)
        self.apply(ENABLE_AT, 1)

    def apply(self, cycle, enable):
        """Send an apply token unless another is near; apply writes are far apart on the chip."""
        if self.token[max(cycle - 4, 0):cycle + 5].any() or cycle >= self.samples - DRAIN:
            return
        self.token[cycle] = 1
        self.enable[cycle] = enable

    def signal(self, line, edges, scale=1.0, first_level=0):
        """Render an input through a delay line into the whole run."""
        self.taps[:] = line.render(edges, first_level, self.samples, scale, self.rng)
        return self

    def tables(self, windows, guards, swaps):
        """Two versions of W and G, swapped at the given cycles."""
        version = 0
        for cycle in range(self.samples):
            if cycle in swaps:
                version ^= 1
            self.version[cycle] = version
            self.window[cycle] = windows[version]
            self.guard[cycle] = guards[version]

    def write(self, folder):
        controls = [capfile.pack_control(self.window[cycle], self.guard[cycle], self.version[cycle],
                                         self.ready[cycle], self.token[cycle], self.enable[cycle],
                                         self.cal_enable[cycle], self.cal_falling[cycle],
                                         self.flush[cycle])
                    for cycle in range(self.samples)]
        path = folder / f"{self.name}.hex"
        capfile.write_stimulus(path, self.taps, controls)
        return path


# Input signals

def pulse_train(rng, start_ps, stop_ps, gap_ps, width_ps):
    """Rising and falling edge times: gaps and widths are callables drawing ps."""
    edges = []
    time = start_ps
    while True:
        time += gap_ps()
        width = width_ps()
        if time + width >= stop_ps:
            return edges
        edges += [time, time + width]
        time += width


def usable(samples):
    """Edge time span that leaves quiet samples at both ends."""
    return (READY_AFTER + 8) * PERIOD_PS, (samples - 8) * PERIOD_PS


def quiet_hold(edges, first, last):
    """Drop edges that would show in samples first .. last."""
    low = (first - 3) * PERIOD_PS
    high = (last + 1) * PERIOD_PS
    kept = []
    for rise, fall in zip(edges[0::2], edges[1::2]):
        if fall < low or rise > high:
            kept += [rise, fall]
    return kept


# Scenarios

def scenario_basic(rng, samples=3000):
    run = Run("basic", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(2000, 20000), lambda: rng.uniform(2000, 12000))
    return run.signal(DelayLine(rng), edges)


def scenario_bubbles(rng, samples=3000):
    run = Run("bubbles", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(2000, 12000), lambda: rng.uniform(1000, 8000))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))

    # Flip single taps, pairs of taps and the end taps
    for _ in range(samples // 2):
        cycle = rng.integers(READY_AFTER, samples)
        line = rng.integers(LINES)
        kind = rng.integers(4)
        if kind == 0:
            run.taps[cycle, line, rng.integers(1, TAPS - 1)] ^= 1
        elif kind == 1:
            tap = rng.integers(1, TAPS - 2)
            run.taps[cycle, line, tap:tap + 2] ^= 1
        elif kind == 2:
            run.taps[cycle, line, 0] ^= 1
        else:
            run.taps[cycle, line, TAPS - 1] ^= 1
    return run


def scenario_clock_edge(rng, samples=3000):
    """Edges within 2 ps of a sampling edge, and edges at tap 0 that straddle two samples."""
    run = Run("clock_edge", samples, rng)
    start, stop = usable(samples)
    line = DelayLine(rng, skew_ps=3.0)
    scale = rng.uniform(0.75, 1.5)
    edges = []
    cycle = int(start // PERIOD_PS)
    while (cycle + 20) * PERIOD_PS < stop:
        for _ in range(2):
            cycle += int(rng.integers(3, 9))
            if rng.random() < 0.5:
                edges.append(cycle * PERIOD_PS + rng.uniform(-2, 2))
            else:
                edges.append(line.straddle(cycle, scale, rng))
    return run.signal(line, edges, scale=scale)


def scenario_narrow_pulses(rng, samples=4000):
    """High and low pulses shorter than a period, so one sample shows both edges."""
    run = Run("narrow_pulses", samples, rng)
    start, stop = usable(samples)
    edges = []
    time = start
    level_low = True
    while time < stop - 20000:
        time += rng.uniform(8000, 15000)
        width = rng.choice([rng.uniform(60, 400), rng.uniform(400, 2000)])
        if level_low:
            edges += [time, time + width]
        else:
            # Low pulse: stay high through it, then fall back low far later
            edges += [time - 7000, time, time + width, time + 7000]
        time += 7500
        level_low = not level_low
    edges = sorted(edges)
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))

    # Equal keys from both polarities in one sample, with rising expected first
    def line(first, flips):
        taps = np.zeros(TAPS, dtype=np.uint8)
        level, begin = first, 0
        for code in list(flips) + [TAPS - 1]:
            taps[begin:code + 1] = level
            begin, level = code + 1, level ^ 1
        return taps

    cycle = samples - 6
    run.taps[cycle - 4:cycle + 6] = 0
    run.taps[cycle] = [line(1, [10, 14]), line(0, [10, 14]), line(1, [20, 24]), line(0, [20, 24])]
    return run


def scenario_dead_time(rng, samples=4000):
    """Same-polarity edges one, two and three samples apart."""
    run = Run("dead_time", samples, rng)
    start, stop = usable(samples)
    edges = []
    time = start
    while time < stop - 30000:
        time += rng.uniform(8000, 12000)
        apart = int(rng.integers(1, 4))
        for _ in range(2):
            width = rng.uniform(300, 900)
            edges += [time, time + width]
            time += apart * PERIOD_PS + rng.uniform(-60, 60)
    return run.signal(DelayLine(rng), sorted(edges), scale=rng.uniform(0.75, 1.3))


def scenario_window(rng, samples=5000):
    """Narrow windows with guard, and a second edge that first shows in a dead sample."""
    run = Run("window", samples, rng)
    start, stop = usable(samples)
    edges = []
    time = start
    while time < stop - 30000:
        time += rng.uniform(9000, 14000)
        width = rng.uniform(700, 1500)
        edges += [time, time + width]
        time += rng.uniform(4400, 5200)
        edges += [time, time + width]
        time += width
    run.signal(DelayLine(rng), edges, scale=1.0)
    windows = [rng.integers(130, 146, size=LINES), np.full(LINES, 138)]
    guards = [rng.integers(4, 12, size=LINES), np.full(LINES, 8)]
    run.tables(windows, guards, swaps=set(range(samples // 3, samples, samples // 3)))
    return run


def scenario_window_raw(rng):
    """Codes at W - 1, W and in the guard region, after a young transition in a dead sample."""
    window, guard = 138, 8
    codes = (window - 2, window - 1, window, window - guard - 1, window - guard, window - guard + 3)
    rows = []
    for young in (None, 0, 5, 7, 8, 12, "falling"):
        for code in codes:
            rows += [[]] * 4
            # Accepted edge, its second appearance, then the dead sample with the young one
            rows += [[(1, 20)], [(1, 150)]]
            rows += [[] if young is None else [(0, 1, 6)] if young == "falling" else [(1, young)]]
            rows += [[(1, code)], [(1, code + 40)] if code + 40 < 191 else []]
    run = Run("window_raw", READY_AFTER + 8 + len(rows), rng)
    for index, flips in enumerate(rows):
        taps = np.zeros(TAPS, dtype=np.uint8)
        if flips:
            level, begin = flips[0][0], 0
            for code in flips[0][1:]:
                taps[begin:code + 1] = level
                begin, level = code + 1, level ^ 1
            taps[begin:] = level
        run.taps[READY_AFTER + 8 + index] = taps
    run.window[:] = window
    run.guard[:] = guard
    return run


def scenario_window_miss(rng, samples=4000):
    run = Run("window_miss", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(5000, 15000), lambda: rng.uniform(5000, 9000))
    run.signal(DelayLine(rng), edges, scale=1.0)
    windows = [rng.integers(90, 120, size=LINES), rng.integers(100, 192, size=LINES)]
    guards = [rng.integers(0, 12, size=LINES), rng.integers(0, 32, size=LINES)]
    run.tables(windows, guards, swaps={samples // 2})
    return run


def scenario_missing_lines(rng, samples=4000):
    """One, two and three lines without transitions, each pattern in turn."""
    run = Run("missing_lines", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(3000, 12000), lambda: rng.uniform(3000, 9000))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    patterns = [(0,), (1,), (2,), (3,), (0, 1), (0, 2), (1, 3), (2, 3), (0, 3), (0, 1, 2), (0, 1, 3),
                (0, 2, 3), (1, 2, 3)]
    segment = (samples - READY_AFTER) // len(patterns)
    for index, lines in enumerate(patterns):
        first = READY_AFTER + index * segment
        for line in lines:
            run.taps[first:first + segment, line, :] = 0
    # Short windows on one line make a line miss its edge too
    run.window[samples // 2:, 2] = 40
    return run


def scenario_calibration(rng, samples=12000):
    """Edges every four clocks at PVT scale 1.5 with a slowly drifting phase, then every three."""
    run = Run("calibration", samples, rng)
    start, stop = usable(samples)
    third = (stop - start) / 3
    edges = []
    time = start + rng.uniform(0, PERIOD_PS)
    while time < stop - 5 * PERIOD_PS:
        clocks = 4 if time < start + 2 * third else 3
        edges += [time, time + clocks / 2 * PERIOD_PS + rng.uniform(-30, 30)]
        time += clocks * PERIOD_PS + 4.3
    run.signal(DelayLine(rng), edges, scale=1.5)
    run.cal_enable[READY_AFTER:] = 1
    run.cal_falling[samples // 3:2 * samples // 3] = 1
    run.cal_enable[samples // 6:samples // 6 + 40] = 0
    return run


def scenario_enable(rng, samples=5000):
    """Enable off and on through apply tokens, also right after two-edge samples."""
    run = Run("enable", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(2500, 9000),
                        lambda: rng.choice([rng.uniform(100, 1500), rng.uniform(2000, 6000)]))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    cycle = READY_AFTER + 20
    enable = 1
    while cycle < samples - 80:
        cycle += int(rng.integers(4, 60))
        enable ^= 1 if rng.random() < 0.7 else 0
        run.apply(cycle, enable)
    run.apply(samples - 12, 1)
    # Tokens right after every sample that yields two edges
    out = capture.run(run_input(run))
    for edge in out.edges:
        cycle = edge.sample + 1
        if edge.held and cycle < samples - 20:
            run.apply(cycle, 1)
    return run


def scenario_flush(rng, samples=5000):
    """Channel flush with edges inside the stage and the input quiet around the flush."""
    run = Run("flush", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(1500, 6000), lambda: rng.uniform(1500, 5000))
    flushes = list(range(READY_AFTER + 60, samples - 40, 97))
    for cycle in flushes:
        edges = quiet_hold(edges, cycle - 1, cycle + 2)
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    for cycle in flushes:
        run.flush[cycle] = 1
    return run


def scenario_table_ready(rng, samples=3000):
    run = Run("table_ready", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(1500, 9000), lambda: rng.uniform(1500, 6000))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    for first in range(READY_AFTER + 200, samples - 200, 600):
        run.ready[first:first + int(rng.integers(1, 150))] = 0
    return run


def scenario_quiet_ready(rng, samples=3000):
    """Sparse pulses, so most live samples show no transition, with short not-ready gaps between them."""
    run = Run("quiet_ready", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(20000, 60000), lambda: rng.uniform(1500, 6000))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    cycle = READY_AFTER + 20
    while cycle < samples - 20:
        cycle += int(rng.integers(2, 12))
        run.ready[cycle:cycle + int(rng.integers(1, 6))] = 0
    return run


def scenario_version(rng, samples=5000):
    """Version swaps with different windows, with lines that straddle the swap."""
    run = Run("version", samples, rng)
    start, stop = usable(samples)
    line = DelayLine(rng, skew_ps=4.0)
    scale = rng.uniform(0.75, 1.5)
    edges = []
    cycle = int(start // PERIOD_PS)
    while (cycle + 20) * PERIOD_PS < stop:
        for _ in range(2):
            cycle += int(rng.integers(3, 7))
            edges.append(line.straddle(cycle, scale, rng) - rng.choice([0.0, rng.uniform(0, 1500)]))
    run.signal(line, edges, scale=scale)
    windows = [rng.integers(100, 193, size=LINES), rng.integers(100, 193, size=LINES)]
    guards = [rng.integers(0, 32, size=LINES), rng.integers(0, 32, size=LINES)]
    swaps = set(int(cycle) for cycle in rng.integers(READY_AFTER, samples, size=400))
    run.tables(windows, guards, swaps)
    return run


def swapping_tables(run, rng, swaps, window_choices, guard_choices):
    """Swap at the given cycles, each time to a newly written inactive version."""
    version = 0
    window = rng.choice(window_choices, size=LINES)
    guard = rng.choice(guard_choices, size=LINES)
    for cycle in range(run.samples):
        if cycle in swaps:
            version ^= 1
            window = rng.choice(window_choices, size=LINES)
            guard = rng.choice(guard_choices, size=LINES)
        run.version[cycle] = version
        run.window[cycle] = window
        run.guard[cycle] = guard


def scenario_window_extremes(rng, samples=5000):
    """Windows of 1, 2 and 192 codes and guards up to 31, above the window."""
    run = Run("window_extremes", samples, rng)
    start, stop = usable(samples)
    edges = pulse_train(rng, start, stop, lambda: rng.uniform(200, 9000), lambda: rng.uniform(200, 6000))
    run.signal(DelayLine(rng), edges, scale=rng.uniform(0.75, 1.5))
    swaps = set(range(READY_AFTER, samples, 97))
    swapping_tables(run, rng, swaps, [1, 2, 3, 8, 31, 32, 33, 100, 130, 190, 191, 192], [0, 1, 2, 8, 30, 31])
    return run


def scenario_raw_random(rng, samples=4000):
    """Random tap vectors: dense noise, sparse flips and random runs, for the encoders."""
    run = Run("raw_random", samples, rng)
    for cycle in range(READY_AFTER, samples):
        kind = rng.integers(4)
        if kind == 0:
            taps = rng.integers(0, 2, size=(LINES, TAPS))
        elif kind == 1:
            taps = np.full((LINES, TAPS), rng.integers(0, 2))
            taps[rng.random((LINES, TAPS)) < 0.03] ^= 1
        else:
            lengths = rng.integers(2, 40 if kind == 2 else 120, size=(LINES, TAPS))
            taps = np.zeros((LINES, TAPS), dtype=np.uint8)
            for line in range(LINES):
                level, tap = rng.integers(0, 2), 0
                for length in lengths[line]:
                    taps[line, tap:tap + length] = level
                    tap += length
                    level ^= 1
                    if tap >= TAPS:
                        break
        run.taps[cycle] = taps
    swaps = set(int(cycle) for cycle in rng.integers(READY_AFTER, samples, size=300))
    swapping_tables(run, rng, swaps, list(range(1, 193)), list(range(32)))
    for cycle in range(READY_AFTER, samples - 40, 53):
        run.apply(cycle + int(rng.integers(0, 20)), int(rng.random() < 0.8))
    run.apply(samples - 30, 1)
    run.cal_enable[READY_AFTER:samples] = rng.random(samples - READY_AFTER) < 0.7
    run.cal_falling[:] = rng.integers(0, 2, size=run.samples)
    run.ready[READY_AFTER:samples] = rng.random(samples - READY_AFTER) < 0.95
    return run


def scenario_random(rng, index, samples=6000):
    run = Run(f"random_{index}", samples, rng)
    start, stop = usable(samples)
    mean_gap = rng.uniform(1000, 12000)
    edges = pulse_train(rng, start, stop, lambda: rng.exponential(mean_gap) + 50,
                        lambda: rng.exponential(mean_gap) + 50)
    low, high = sorted(rng.uniform(0.75, 1.5, size=2))
    run.signal(DelayLine(rng), edges, scale=np.linspace(low, high, run.samples))
    windows = [rng.integers(110, 193, size=LINES), rng.integers(110, 193, size=LINES)]
    guards = [rng.integers(0, 32, size=LINES), rng.integers(0, 32, size=LINES)]
    run.tables(windows, guards, set(int(cycle) for cycle in rng.integers(READY_AFTER, samples, size=20)))
    for cycle in range(READY_AFTER, samples - 40, samples // 12):
        run.apply(cycle + int(rng.integers(0, 20)), int(rng.random() < 0.75))
    run.apply(samples - 5, 1)
    for first in rng.integers(READY_AFTER, samples, size=4):
        run.cal_enable[first:first + int(rng.integers(50, 800))] = 1
        run.cal_falling[first:] = rng.integers(0, 2)
    noise = rng.random(run.taps.shape) < 0.0005
    noise[samples:] = False
    run.taps[noise] ^= 1
    return run


def run_input(run):
    return capture.CaptureInput(taps=run.taps, window=run.window, guard=run.guard, version=run.version,
                                ready=run.ready, token=run.token, pending_enable=run.enable,
                                cal_enable=run.cal_enable, cal_falling=run.cal_falling, flush=run.flush)


DIRECTED = {
    "basic": scenario_basic,
    "bubbles": scenario_bubbles,
    "clock_edge": scenario_clock_edge,
    "narrow_pulses": scenario_narrow_pulses,
    "dead_time": scenario_dead_time,
    "window": scenario_window,
    "window_raw": scenario_window_raw,
    "window_miss": scenario_window_miss,
    "missing_lines": scenario_missing_lines,
    "calibration": scenario_calibration,
    "enable": scenario_enable,
    "flush": scenario_flush,
    "table_ready": scenario_table_ready,
    "quiet_ready": scenario_quiet_ready,
    "version": scenario_version,
    "window_extremes": scenario_window_extremes,
    "raw_random": scenario_raw_random,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/cap", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=4, help="number of random runs")
    parser.add_argument("--only", nargs="*", help="directed runs to write (default all)")
    args = parser.parse_args()

    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    names = args.only if args.only is not None else list(DIRECTED)
    listing = []
    for index, name in enumerate(names):
        rng = np.random.default_rng([args.seed, index])
        run = DIRECTED[name](rng)
        path = run.write(folder)
        listing.append((run.name, path))
        print(f"gen_cap: {run.name}: {run.samples} cycles to {path}")
    for index in range(args.random):
        rng = np.random.default_rng([args.seed, 1000 + index])
        run = scenario_random(rng, index)
        path = run.write(folder)
        listing.append((run.name, path))
        print(f"gen_cap: {run.name}: {run.samples} cycles to {path}")

    with open(folder / "runs.lst", "w") as stream:
        for name, path in listing:
            stream.write(f"{name} {path}\n")
    print(f"gen_cap: {len(listing)} runs listed in {folder / 'runs.lst'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

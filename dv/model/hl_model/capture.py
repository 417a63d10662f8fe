"""Capture stage of one channel."""

from dataclasses import dataclass, field

import numpy as np

LINES = 4
TAPS = 192
CODES = TAPS - 1
LATENCY = 7
RISING = 0
FALLING = 1


@dataclass
class CaptureInput:
    """Per-cycle inputs of one channel, sample n in row n."""

    taps: np.ndarray
    window: np.ndarray
    guard: np.ndarray
    version: np.ndarray
    ready: np.ndarray
    token: np.ndarray
    pending_enable: np.ndarray
    cal_enable: np.ndarray
    cal_falling: np.ndarray
    flush: np.ndarray

    @property
    def samples(self):
        return self.taps.shape[0]


@dataclass
class Edge:
    sample: int
    falling: int
    version: int
    code: list
    late: list
    source: list
    missing: int
    held: int = 0
    cycle: int = 0

    @property
    def key(self):
        return sum(256 * (1 - self.late[line]) + self.code[line] for line in range(LINES))


@dataclass
class CaptureOutput:
    edges: list = field(default_factory=list)
    tokens: list = field(default_factory=list)
    misses: dict = field(default_factory=dict)
    cal_hits: list = field(default_factory=list)
    accepted: int = 0
    missing: int = 0


def bubble_filter(taps):
    """Majority of each tap and its neighbours; the end taps pass."""
    taps = taps.astype(np.uint8)
    filtered = taps.copy()
    filtered[..., 1:TAPS - 1] = (taps[..., :-2] + taps[..., 1:-1] + taps[..., 2:]) >= 2
    return filtered


def transitions(filtered):
    """Rising and falling transition maps, shape (..., 2, 191)."""
    newer = filtered[..., :-1].astype(bool)
    older = filtered[..., 1:].astype(bool)
    return np.stack([newer & ~older, ~newer & older], axis=-2)


def highest_below(maps, limit):
    """Highest code of each map below limit, or -1."""
    codes = np.arange(CODES)
    masked = maps & (codes < limit[..., None])
    found = masked.any(axis=-1)
    highest = CODES - 1 - np.argmax(masked[..., ::-1], axis=-1)
    return np.where(found, highest, -1)


def lowest(maps):
    found = maps.any(axis=-1)
    return np.where(found, np.argmax(maps, axis=-1), -1)


class LineSearch:
    """Per-line results of every sample, shape (samples, lines, polarities)."""

    def __init__(self, stimulus):
        maps = transitions(bubble_filter(stimulus.taps))

        window = stimulus.window.astype(np.int64)[:, :, None]
        guard = stimulus.guard.astype(np.int64)[:, :, None]
        window = np.broadcast_to(window, maps.shape[:-1])
        guard = np.broadcast_to(guard, maps.shape[:-1])

        # Lowest and highest transition of every map, and the same of the sample before
        shown = maps.any(axis=-1)
        self.lowest = np.where(shown, np.argmax(maps, axis=-1), -1)
        highest = np.where(shown, CODES - 1 - np.argmax(maps[..., ::-1], axis=-1), -1)
        shown_before = np.zeros_like(shown)
        shown_before[1:] = shown[:-1]
        lowest_before = np.full_like(self.lowest, -1)
        lowest_before[1:] = self.lowest[:-1]

        # Narrow the window after a young transition in the previous sample
        young = shown_before & (lowest_before < guard)
        self.effective = np.where(young, np.maximum(window - guard, 0), window)

        # Search below the window only where the highest transition is not already below it
        self.candidate = highest.copy()
        outside = np.nonzero(highest >= self.effective)
        self.candidate[outside] = highest_below(maps[outside], self.effective[outside])

        # Window misses and calibration hits
        self.late_first = shown & (highest >= window) & ~shown_before
        self.cal_hit = shown & ~(shown_before & (lowest_before < self.lowest))
        self.maps = maps


def substitute(present):
    """Source line of each line: itself if present, else the first present of l^1, l^2, l^3."""
    source = []
    for line in range(LINES):
        if present[line]:
            source.append(line)
            continue
        source.append(next(line ^ step for step in (1, 2, 3) if present[line ^ step]))
    return source


def collect(search, sample, polarity, version):
    """Codes, late bits and sources of an edge accepted in this sample."""
    samples = search.candidate.shape[0]
    code, late, present = [0] * LINES, [0] * LINES, [False] * LINES
    now_codes = search.candidate[sample, :, polarity].tolist()
    after_codes = search.candidate[sample + 1, :, polarity].tolist() if sample + 1 < samples else [-1] * LINES
    for line in range(LINES):
        now = now_codes[line]
        after = after_codes[line]
        if now >= 0:
            code[line], present[line] = now, True
        elif after >= 0:
            code[line], late[line], present[line] = after, 1, True
    source = substitute(present)
    code = [code[source[line]] for line in range(LINES)]
    late = [late[source[line]] for line in range(LINES)]
    return Edge(sample=sample, falling=polarity, version=int(version), code=code, late=late,
                source=source, missing=int(not all(present)))


def run(stimulus, latency=LATENCY):
    """Predict the outputs of one channel's capture stage."""
    search = LineSearch(stimulus)
    out = CaptureOutput()
    enable = 0
    dead_until = [-1, -1]
    held_cycles = set()
    flushes = [int(cycle) for cycle in np.flatnonzero(stimulus.flush)]

    # Reduce over the lines once and leave numpy, as the loop below visits every sample
    found = (search.candidate >= 0).any(axis=1).tolist()
    late_first = search.late_first.any(axis=1).tolist()
    token = np.asarray(stimulus.token).tolist()
    pending_enable = np.asarray(stimulus.pending_enable).tolist()
    flush = np.asarray(stimulus.flush).tolist()
    ready = np.asarray(stimulus.ready).tolist()
    cal_enable = np.asarray(stimulus.cal_enable).tolist()

    for sample in range(stimulus.samples):
        if token[sample]:
            enable = int(pending_enable[sample])
            cycle = sample + latency
            # The token follows a held edge of the sample before
            out.tokens.append(cycle + 1 if cycle in held_cycles else cycle)

        if flush[sample]:
            dead_until = [-1, -1]
            continue

        taking = enable and ready[sample]
        accepted = []
        missed = 0
        for polarity in (RISING, FALLING):
            if not taking or sample <= dead_until[polarity]:
                continue
            if found[sample][polarity]:
                accepted.append(collect(search, sample, polarity, stimulus.version[sample]))
                dead_until[polarity] = sample + 2
            elif late_first[sample][polarity]:
                missed += 1

        # Older edge (larger key) first, rising first on a tie
        accepted.sort(key=lambda edge: (-edge.key, edge.falling))
        for order, edge in enumerate(accepted):
            edge.held = order
            edge.cycle = sample + latency + order
            if order:
                held_cycles.add(edge.cycle)
            out.edges.append(edge)
        if missed:
            out.misses[sample + latency] = missed

        if cal_enable[sample]:
            polarity = int(stimulus.cal_falling[sample])
            hits = search.cal_hit[sample, :, polarity]
            if hits.any():
                codes = [int(search.lowest[sample, line, polarity]) if hits[line] else 0
                         for line in range(LINES)]
                out.cal_hits.append((sample + latency, [int(hit) for hit in hits], codes))

    # Drop whatever a flush finds inside the stage
    for flush in flushes:
        out.edges = [edge for edge in out.edges if not (edge.sample <= flush < edge.cycle)]
        out.tokens = [cycle for cycle in out.tokens if not (cycle - latency <= flush < cycle)]
        out.misses = {cycle: count for cycle, count in out.misses.items()
                      if not (cycle - latency <= flush < cycle)}
        out.cal_hits = [hit for hit in out.cal_hits if not (hit[0] - latency <= flush < hit[0])]

    out.accepted = len(out.edges)
    out.missing = sum(edge.missing for edge in out.edges)
    return out

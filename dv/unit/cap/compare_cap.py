#!/usr/bin/env python3
"""Capture unit comparison against the model."""

import argparse
import sys
from collections import Counter, defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_model import capfile, capture  # noqa: E402

SHOWN = 8
LOW_CODES = 8

# A held edge and a deferred token leave two clocks after the latency, so busy is
# low once this many rows have passed without a live sample or a token
QUIET_SPAN = capture.LATENCY + 2

COVER_POINTS = [
    "two edges, rising first", "two edges, falling first", "two edges, equal keys", "late line",
    "late line across a swap", "1 missing line", "2 missing lines", "3 missing lines", "code W - 1",
    "candidate in a dead sample", "transition hidden by the guard", "hidden after a dead sample",
    "window miss", "token behind a held edge", "candidate while disabled", "candidate while not ready",
    "edge dropped by a flush", "window miss rule while disabled", "calibration hit while disabled",
    "guard of the new version after a swap", "calibration hit at code 0", "calibration hit blocked",
    "tap changed by the bubble filter", "transition on the taps while quiet",
    "live samples without a transition",
]


def by_cycle(lines):
    cycles = defaultdict(list)
    for text in lines:
        cycles[int(text.split()[1])].append(text)
    return {cycle: sorted(texts) for cycle, texts in cycles.items()}


def final_enable(stimulus):
    enable = 0
    for sample in range(stimulus.samples):
        if stimulus.token[sample]:
            enable = int(stimulus.pending_enable[sample])
    return enable


def final_busy(stimulus):
    """The last sample sits in the tap stage at the end, and busy counts it if it was taken live."""
    last = stimulus.samples - 1
    return int(final_enable(stimulus) and stimulus.ready[last] and not stimulus.flush[last])


def low_code_check(lines):
    """Calibration hits must reach every code near 0 on every line, for each polarity run."""
    problems = []
    counts = defaultdict(int)
    for text in lines:
        fields = text.split()
        if fields[0] != "H":
            continue
        valid, codes = int(fields[2], 16), int(fields[3], 16)
        for line in range(capture.LINES):
            if (valid >> line) & 1:
                counts[line, (codes >> (8 * line)) & 0xFF] += 1
    for line in range(capture.LINES):
        empty = [code for code in range(LOW_CODES) if not counts[line, code]]
        if empty:
            problems.append(f"line {line}: no calibration hit at codes {empty}")
    return problems


def cover(stimulus, out, counts):
    """Count the rule cases that a run reaches."""
    search = capture.LineSearch(stimulus)
    samples = stimulus.samples
    lines = range(capture.LINES)

    # Two-edge samples and their order
    edges = out.edges
    for first, second in zip(edges, edges[1:]):
        if second.held and second.sample == first.sample:
            counts["two edges, rising first" if not first.falling else "two edges, falling first"] += 1
            counts["two edges, equal keys"] += first.key == second.key

    for edge in edges:
        missing = sum(edge.source[line] != line for line in lines)
        if missing:
            counts[f"{missing} missing line{'s' if missing > 1 else ''}"] += 1
        if any(edge.late):
            counts["late line"] += 1
            if edge.sample + 1 < samples and stimulus.version[edge.sample + 1] != edge.version:
                counts["late line across a swap"] += 1
        for line in lines:
            if edge.source[line] == line and not edge.late[line]:
                counts["code W - 1"] += edge.code[line] == stimulus.window[edge.sample, line] - 1

    # Dead samples from the accepted edges
    dead = np.zeros((samples, 2), dtype=bool)
    for edge in edges:
        dead[edge.sample + 1:edge.sample + 3, edge.falling] = True
    candidate = (search.candidate >= 0).any(axis=1)
    counts["candidate in a dead sample"] += int((dead & candidate).sum())

    # Guard narrowing that hid a transition
    codes = np.arange(capture.CODES)
    window = np.broadcast_to(stimulus.window[:, :, None], search.effective.shape)
    hidden = (search.maps & (codes >= search.effective[..., None]) & (codes < window[..., None])).any(-1)
    counts["transition hidden by the guard"] += int(hidden.sum())
    previous_dead = np.zeros_like(dead)
    previous_dead[1:] = dead[:-1]
    counts["hidden after a dead sample"] += int((hidden.any(axis=1) & previous_dead).sum())
    counts["window miss"] += sum(out.misses.values())

    # Enable, ready, tokens and flush
    enable, disabled = 0, np.zeros(samples, dtype=bool)
    for sample in range(samples):
        if stimulus.token[sample]:
            enable = stimulus.pending_enable[sample]
            counts["token behind a held edge"] += (sample + capture.LATENCY + 1) in out.tokens
        disabled[sample] = not enable
    counts["candidate while disabled"] += int((candidate.any(axis=1) & disabled).sum())
    lost = (search.late_first.any(axis=1) & ~candidate).any(axis=1)
    counts["window miss rule while disabled"] += int((lost & disabled).sum())
    cal_samples = np.flatnonzero(stimulus.cal_enable)
    counts["calibration hit while disabled"] += int(search.cal_hit[cal_samples].any(axis=(1, 2))[
        disabled[cal_samples]].sum())

    # Guard of the sample's own version, not of the sample before, after a swap
    swapped = np.flatnonzero(stimulus.version[1:] != stimulus.version[:-1]) + 1
    if len(swapped):
        old_guard = stimulus.guard.copy()
        old_guard[swapped] = stimulus.guard[swapped - 1]
        other = capture.LineSearch(capture.CaptureInput(**{**stimulus.__dict__, "guard": old_guard}))
        counts["guard of the new version after a swap"] += int(
            (other.candidate[swapped] != search.candidate[swapped]).sum())
    counts["candidate while not ready"] += int((candidate.any(axis=1) & (stimulus.ready == 0)).sum())
    if stimulus.flush.any():
        unflushed = capture.run(capture.CaptureInput(**{**stimulus.__dict__,
                                                        "flush": np.zeros_like(stimulus.flush)}))
        for flush in np.flatnonzero(stimulus.flush):
            counts["edge dropped by a flush"] += sum(edge.sample <= flush < edge.cycle for edge in unflushed.edges)

    # Calibration hits
    for _, hits, codes_hit in out.cal_hits:
        counts["calibration hit at code 0"] += sum(hit and code == 0 for hit, code in zip(hits, codes_hit))
    polarity = stimulus.cal_falling
    shown = search.maps.any(-1)[np.arange(samples), :, polarity]
    hit = search.cal_hit[np.arange(samples), :, polarity]
    counts["calibration hit blocked"] += int((shown & ~hit & (stimulus.cal_enable[:, None] == 1)).sum())

    filtered = capture.bubble_filter(stimulus.taps)
    counts["tap changed by the bubble filter"] += int((filtered != stimulus.taps).sum())


def busy_check(out, changes):
    """Busy must be high from the clock after a sample enters until its edge or token has left."""
    low = set()
    level, since = 0, 0
    for text in changes:
        cycle, value = (int(field) for field in text.split()[1:])
        if not level:
            low.update(range(since, cycle))
        level, since = value, cycle
    end = max([edge.cycle for edge in out.edges] + out.tokens + [0]) + 1
    if not level:
        low.update(range(since, end))

    problems = []
    for edge in out.edges:
        inside = low.intersection(range(edge.sample + 1, edge.cycle + 1))
        if inside:
            problems.append(f"busy low in cycles {sorted(inside)[:4]} with the edge of sample {edge.sample} inside")
    for cycle in out.tokens:
        inside = low.intersection(range(cycle - capture.LATENCY + 1, cycle + 1))
        if inside:
            problems.append(f"busy low in cycles {sorted(inside)[:4]} with the token of cycle {cycle} inside")
    return problems[:SHOWN]


def live_rows(stimulus):
    """Rows that may be taken as live samples: enabled by the last token, and ready."""
    enable = 0
    live = np.zeros(stimulus.samples, bool)
    for sample in range(stimulus.samples):
        if stimulus.token[sample]:
            enable = int(stimulus.pending_enable[sample])
        live[sample] = bool(enable and stimulus.ready[sample])
    return live


def busy_levels(stimulus, changes):
    level = np.zeros(stimulus.samples + 1, bool)
    value, since = 0, 0
    for text in changes:
        cycle, new_value = (int(field) for field in text.split()[1:])
        level[since:cycle] = bool(value)
        value, since = new_value, cycle
    level[since:] = bool(value)
    return level


def transition_rows(stimulus):
    filtered = capture.bubble_filter(stimulus.taps)
    return (filtered.any(axis=2) & ~filtered.all(axis=2)).any(axis=1)


def quiet_check(stimulus, changes, counts):
    """Busy must be low once no live sample and no token has entered for QUIET_SPAN rows."""
    level = busy_levels(stimulus, changes)
    entering = live_rows(stimulus) | (stimulus.token == 1)
    active = transition_rows(stimulus)

    # The row on the taps in cycle c is row c - 1
    problems = []
    for cycle in range(QUIET_SPAN, stimulus.samples + 1):
        if entering[cycle - QUIET_SPAN:cycle].any():
            continue
        if active[cycle - 2:cycle].any():
            counts["transition on the taps while quiet"] += 1
        if level[cycle]:
            problems.append(f"busy high in cycle {cycle} with no live sample or token in the "
                            f"{QUIET_SPAN} rows before")
    return problems[:SHOWN]


def live_quiet_check(stimulus, changes, counts):
    """A live sample without a transition on any line keeps busy high only while it is on the taps."""
    level = busy_levels(stimulus, changes)
    live = live_rows(stimulus)
    active = transition_rows(stimulus)
    token = stimulus.token == 1

    # Skip cycles with a live row on the taps, or with a token or a live row
    # with a transition among the rows that can still be inside
    problems = []
    for cycle in range(QUIET_SPAN, stimulus.samples + 1):
        window = slice(cycle - QUIET_SPAN, cycle - 1)
        if live[cycle - 1] or token[cycle - QUIET_SPAN:cycle].any() or (live[window] & active[window]).any():
            continue
        if not live[window].any():
            continue
        counts["live samples without a transition"] += 1
        if level[cycle]:
            problems.append(f"busy high in cycle {cycle} with only live samples without a transition in the "
                            f"{QUIET_SPAN} rows before")
    return problems[:SHOWN]


def compare_run(name, stimulus_path, events_path, counts):
    stimulus = capfile.read_stimulus(stimulus_path)
    out = capture.run(stimulus)
    cover(stimulus, out, counts)
    expected = capfile.event_lines(out)
    expected_end = f"END {stimulus.samples} {final_busy(stimulus)} {final_enable(stimulus)}"

    if not events_path.exists():
        return [f"no event file {events_path}"], len(expected)
    actual = [text.strip() for text in events_path.read_text().splitlines() if text.strip()]
    if not actual or not actual[-1].startswith("END"):
        return [f"event file {events_path} has no END line (simulation stopped early)"], len(expected)
    actual_end = actual.pop()

    problems = []
    if actual_end != expected_end:
        problems.append(f"end of run: expected '{expected_end}' (cycles, busy, enable), got '{actual_end}'")
    unknown = [text for text in actual if text.startswith("X")]
    problems += [f"unknown output: {text}" for text in unknown[:SHOWN]]

    problems += busy_check(out, [text for text in actual if text.startswith("B")])
    problems += quiet_check(stimulus, [text for text in actual if text.startswith("B")], counts)
    problems += live_quiet_check(stimulus, [text for text in actual if text.startswith("B")], counts)
    expected_cycles = by_cycle(expected)
    actual_cycles = by_cycle([text for text in actual if text[0] not in "XB"])
    mismatches = [cycle for cycle in sorted(set(expected_cycles) | set(actual_cycles))
                  if expected_cycles.get(cycle, []) != actual_cycles.get(cycle, [])]
    for cycle in mismatches[:SHOWN]:
        sample = cycle - capture.LATENCY
        problems.append(f"cycle {cycle} (sample {sample} or {sample - 1} if held): "
                        f"expected {expected_cycles.get(cycle, [])} got {actual_cycles.get(cycle, [])}")
    if len(mismatches) > SHOWN:
        problems.append(f"... {len(mismatches)} mismatching cycles in all")

    if name == "calibration":
        problems += low_code_check(actual)
    return problems, len(expected)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", help="run list written by the generator")
    parser.add_argument("events", help="folder of the testbench's event files")
    args = parser.parse_args()

    runs = [text.split() for text in Path(args.runs).read_text().splitlines() if text.strip()]
    if not runs:
        print(f"compare_cap: no runs in {args.runs}")
        print("FAIL")
        return 1

    failed = []
    counts = Counter({point: 0 for point in COVER_POINTS})
    for name, stimulus_path in runs:
        problems, count = compare_run(name, stimulus_path, Path(args.events) / f"{name}.events", counts)
        if problems:
            failed.append(name)
            print(f"FAIL {name}: {count} expected events")
            for problem in problems:
                print(f"    {problem}")
        else:
            print(f"PASS {name}: {count} events match")

    # Every rule case must be reached
    print("compare_cap: cover points")
    for point in COVER_POINTS:
        print(f"    {counts[point]:8d}  {point}")
    unreached = [point for point in COVER_POINTS if not counts[point]]
    if unreached:
        failed.append("cover")
        print(f"compare_cap: cover points not reached: {', '.join(unreached)}")

    mismatched = [name for name in failed if name != "cover"]
    print(f"compare_cap: {len(runs) - len(mismatched)} of {len(runs)} runs match the model")
    if failed:
        print(f"compare_cap: failing runs: {' '.join(failed)}")
    print("PASS" if not failed else "FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Wander unit stimulus: analysis-bus events and a register program per scenario."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_model import wander  # noqa: E402

CHANNELS = 16
SETTLE = 8
SPAN_CLOCK = wander.PERIOD
LAG_MAX_CLOCKS = 55
# Clocks after the horizon passes a tick by which the window is surely closed
CLOSE_MARGIN = 128
ENGINE_CLOCKS = 6724
FIRST_EVENT = 24


class Program:
    """Register program and bus events of one simulation."""

    def __init__(self, rng, count0, lag):
        self.rng = rng
        self.count0 = count0
        self.lag = lag
        self.ops = []
        self.events = []
        self.runs = 0
        self.intended = {}

    def op(self, text):
        self.ops.append(text)

    def write(self, offset, data, strobe=0xF):
        self.op(f"W {offset:02x} {data & 0xFFFFFFFF:08x} {strobe:x}")

    def read(self, offset):
        self.op(f"R {offset:02x}")

    def wait_run(self, run, cycle):
        self.op(f"C {run} {cycle}")

    def wait_clocks(self, clocks):
        self.op(f"D {clocks}")

    def read_results(self):
        """Every result register, with every selection once."""
        for offset in range(wander.SAMPLES_LO, wander.TIE_SQUARES_0 + 16, 4):
            self.read(offset)
        for select in range(len(wander.WINDOWS)):
            self.write(wander.SELECT, select)
            for offset in range(wander.N_REGISTER, wander.LAST + 4, 4):
                self.read(offset)
        self.write(wander.SELECT, int(self.rng.integers(10, 16)))
        for offset in range(wander.N_REGISTER, wander.LAST + 4, 4):
            self.read(offset)
        self.write(wander.SELECT, 0)

    def snapshot(self, read=True):
        self.write(wander.SNAPSHOT, 1)
        self.read(wander.STATUS)
        self.op(f"I {CLOSE_MARGIN + ENGINE_CLOCKS + 64}")
        self.read(wander.STATUS)
        if read:
            self.read_results()

    def start(self, control, tau0_word, period):
        """Configure and start a run, then take its START; returns the run number."""
        self.write(wander.TAU0, tau0_word)
        self.write(wander.PERIOD_REGISTER, period)
        self.write(wander.CTRL, control.encode() & ~1)
        self.write(wander.CTRL, control.encode() | 1)
        return self.base()

    def base(self):
        run = self.runs
        self.runs += 1
        self.op(f"B {run}")
        self.read(wander.STATUS)
        return run

    # Horizon timing relative to a run's start: tick i passes at this clock
    def pass_clock(self, tau0, window):
        return wander.START_LEAD + window * tau0 + (self.lag + SPAN_CLOCK - 1) // SPAN_CLOCK

    def event(self, run, channel, falling, time, key=False):
        self.events.append([run, channel, falling, time, key])

    def place(self):
        """Give every event a clock within the bus guarantees, one per channel and clock."""
        placed = []
        for run in range(self.runs):
            for channel in range(CHANNELS):
                own = sorted((event for event in self.events if event[0] == run and event[1] == channel),
                             key=lambda event: event[3])
                cycles, kept = [], []
                for event in own:
                    # Relative to T_0: horizon(c) = (c - 64) * 4096 - lag
                    position = (event[3] + self.lag) // SPAN_CLOCK + wander.START_LEAD
                    low, high = max(position - SETTLE + 1, FIRST_EVENT), position + 1
                    if low > high:
                        if event[4]:
                            raise ValueError(f"key event of run {run} channel {channel} comes too early")
                        continue
                    draw = self.rng.random()
                    cycle = low if draw < 0.3 else high if draw < 0.6 else int(self.rng.integers(low, high + 1))
                    if cycles and cycle <= cycles[-1]:
                        cycle = cycles[-1] + 1
                    if cycle > high:
                        # Move earlier events back to make room
                        cycle = high
                        back = len(cycles) - 1
                        following = cycle
                        while back >= 0 and cycles[back] >= following:
                            cycles[back] = following - 1
                            following = cycles[back]
                            back -= 1
                        if back < -1 or any(value < item[5] for value, item in zip(cycles, kept)):
                            raise ValueError(f"events of run {run} channel {channel} do not fit on the bus")
                    cycles.append(cycle)
                    kept.append(event + [low])
                for cycle, event in zip(cycles, kept):
                    placed.append((run, cycle, channel, event[2], event[3]))
        placed.sort(key=lambda item: (item[0], item[1], item[2]))
        return placed

    def save(self, folder, name):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / f"{name}.program", "w") as stream:
            stream.write(f"H {self.count0:012x} {self.lag}\n")
            for text in self.ops:
                stream.write(text + "\n")
            stream.write("E\n")
        events = self.place()
        with open(folder / f"{name}.events", "w") as stream:
            for run, cycle, channel, falling, time in events:
                stream.write(f"{run} {cycle} {channel} {falling} {time}\n")
            stream.write("-1 0 0 0 0\n")
        with open(folder / f"{name}.intended", "w") as stream:
            for run, raws in self.intended.items():
                stream.write(f"{run} " + " ".join("-" if raw is None else str(raw) for raw in raws) + "\n")
        print(f"gen_wnd: {name}: {len(self.ops)} register steps, {len(events)} bus events, {self.runs} runs")


def raws_from_te(te, period, span, base):
    """Raw TE values that unwrap to the given TE sequence."""
    if period:
        return [base + int(value) % period for value in te]
    raws = [int(value) + base for value in te]
    assert min(raws) >= 0 and max(raws) < span
    return raws


def windows_events(program, run, control, tau0, raws, missing_kinds):
    """Reference and tested events that give each window its raw TE, with distractors."""
    rng = program.rng
    span = tau0 * SPAN_CLOCK
    ref, ref_falling = control.reference, control.reference_falling
    tested, tested_falling = control.tested, control.tested_falling
    same = ref == tested
    gap = SPAN_CLOCK if same else 0

    # Events of the window before T_0
    program.event(run, ref, ref_falling, -span + int(rng.integers(0, span // 2)))
    program.event(run, tested, tested_falling, -int(rng.integers(1, 3 * SPAN_CLOCK)))

    edge_before = False
    for window, raw in enumerate(raws):
        low = window * span
        if raw is None:
            kind = missing_kinds[window]
            if same and kind != "no_tested":
                kind = "no_reference"
            if kind == "no_reference":
                if not same:
                    program.event(run, tested, tested_falling, low + int(rng.integers(0, span)))
                program.event(run, ref, 1 - ref_falling, low + int(rng.integers(0, span)))
            elif kind == "no_tested":
                at = low + int(rng.integers(1, span - 4 * SPAN_CLOCK))
                program.event(run, ref, ref_falling, at, key=True)
                if not same:
                    program.event(run, tested, tested_falling, at - 1)
                    program.event(run, tested, 1 - tested_falling, at + int(rng.integers(1, 3 * SPAN_CLOCK)))
            else:
                # Reference in the window's last LSB, tested exactly at the next tick
                program.event(run, ref, ref_falling, low + span - 1, key=True)
                program.event(run, tested, tested_falling, low + span, key=True)
            edge_before = kind == "edge_of_window"
            continue

        # Reference at a, tested at a + raw, both inside the window
        room = span - raw - 1
        draw = rng.random()
        a = 0 if draw < 0.05 or room == 0 else room if draw < 0.1 else int(rng.integers(0, room + 1))
        if edge_before and a == 0:
            a = min(room, 1 + gap)
        edge_before = False
        begin, end = low + a, low + a + raw
        if same and ref_falling == tested_falling:
            program.event(run, ref, ref_falling, begin, key=True)
            continue
        program.event(run, ref, ref_falling, begin, key=True)
        program.event(run, tested, tested_falling, end, key=True)
        if same:
            continue

        # Distractors: tested before the reference, later references, other polarities, other channels
        if a > 2 * SPAN_CLOCK and rng.random() < 0.3:
            program.event(run, tested, tested_falling, low + int(rng.integers(0, a - SPAN_CLOCK)))
        if rng.random() < 0.3 and end + 2 * SPAN_CLOCK < low + span:
            program.event(run, tested, tested_falling, int(rng.integers(end + SPAN_CLOCK, low + span)))
        if rng.random() < 0.3 and begin + 2 * SPAN_CLOCK < low + span:
            program.event(run, ref, ref_falling, int(rng.integers(begin + SPAN_CLOCK, low + span)))
        if rng.random() < 0.3:
            program.event(run, ref, 1 - ref_falling, low + int(rng.integers(0, span)))
            program.event(run, tested, 1 - tested_falling, max(low, begin - int(rng.integers(0, 3 * SPAN_CLOCK))))
        if rng.random() < 0.2:
            other = int(rng.integers(0, CHANNELS))
            if other not in (ref, tested):
                program.event(run, other, int(rng.integers(0, 2)), low + int(rng.integers(0, span)))


def main_te(rng, count, period):
    """TE shapes for the long run: deques fill, empty and wrap, then noise and phase drift."""
    half = period >> 1
    steps = np.zeros(count, dtype=np.int64)
    steps[1:1100] = 1000 + rng.integers(0, 50, 1099)      # ramp: minimum deques fill and wrap
    steps[1100] = -4_000_000                              # below all: every minimum deque empties at once
    steps[1101:2301] = -900 - rng.integers(0, 50, 1200)   # ramp down: maximum deques fill
    steps[2301] = 6_000_000                               # above all: every maximum deque empties
    steps[2302:3000] = rng.integers(-300_000, 300_001, 698)
    spikes = rng.choice(np.arange(2302, 3000), 12, replace=False)
    steps[spikes] = rng.integers(-half, period - half, 12)
    saw = np.arange(3000, 3600)
    steps[3000:3600] = np.where((saw // 37) % 2 == 0, 20_000, -23_000) + np.where((saw // 613) % 2 == 0, 5000, -5000)
    steps[3600:3900] = period // 3                        # drift through whole periods, raw TE wraps
    steps[3900:count] = -(2 * period) // 5                # and back, the TE goes negative
    steps[3700] = -half
    steps[3701] = period - half - 1
    steps[3702] = -half
    return np.cumsum(steps) + 3_000_000


def scenario_main(out, seed):
    rng = np.random.default_rng(seed)
    # The 2^46 count wrap and the 58-bit time wrap fall inside the run
    count0 = (1 << 46) - 12_000_000 - int(rng.integers(0, 1000))
    lag = int(rng.integers(0, LAG_MAX_CLOCKS * SPAN_CLOCK))
    program = Program(rng, count0, lag)
    tau0 = wander.TAU0_MIN
    span = tau0 * SPAN_CLOCK
    period = (1 << 24) + 2 * int(rng.integers(0, 1000)) + 1
    control = wander.Control(enable=1, tested=int(rng.integers(0, 8)), tested_falling=1,
                             reference=int(rng.integers(8, 16)), reference_falling=0)

    # Windows: valid samples with missing ones in between, and one long gap
    valid = 4300
    te = main_te(rng, valid, period)
    raws_valid = raws_from_te(te, period, span, base=int(rng.integers(0, span - period)))
    raws, kinds = [], {}
    kinds_all = ("no_reference", "no_tested", "edge_of_window")
    for index, raw in enumerate(raws_valid):
        gap = 40 if index == 2500 else 1 if rng.random() < 0.03 else 0
        for _ in range(gap):
            kinds[len(raws)] = kinds_all[int(rng.integers(0, 3))]
            raws.append(None)
        raws.append(raw)
    windows = len(raws)

    # Snapshots after these window counts, one taken while a heavy sample is in the engine
    valid_at = np.cumsum([raw is not None for raw in raws])
    marks = {1, 2, 3, 4, 6, 11, 21, 51, 101, 201, 501, 1001, 1002, 1003, 3000, 3001, 3002, 4096, 4097, 4098,
             4300}
    snaps = sorted({int(np.searchsorted(valid_at, mark)) + 1 for mark in marks if mark <= valid} - {windows})
    heavy = int(np.searchsorted(valid_at, 1101)) + 1

    program.write(wander.TAU0, 100)
    program.read(wander.TAU0)
    run = program.start(control, 100, period)
    windows_events(program, run, control, tau0, raws, kinds)
    program.intended[run] = raws
    for window in sorted(snaps + [heavy]):
        if window == heavy:
            # Two requests while the engine holds the sample that empties every minimum deque
            program.wait_run(run, program.pass_clock(tau0, window) + CLOSE_MARGIN)
            program.write(wander.SNAPSHOT, 1)
            program.read(wander.STATUS)
            program.write(wander.SNAPSHOT, 1)
            program.read(wander.STATUS)
            program.op(f"I {ENGINE_CLOCKS + 64}")
            program.read(wander.STATUS)
            program.read_results()
            continue
        program.wait_run(run, program.pass_clock(tau0, window) + CLOSE_MARGIN + int(rng.integers(0, 2000)))
        program.snapshot()
        if window == 1001:
            # A start while running and new settings change nothing in the run
            other = wander.Control(enable=1, tested=control.reference, reference=control.tested)
            program.write(wander.CTRL, other.encode())
            program.write(wander.TAU0, 20000)
            program.write(wander.PERIOD_REGISTER, 12345)
            program.read(wander.CTRL)
            program.read(wander.START_LO)
            program.read(wander.START_HI)

    # Stop in the middle of the last window
    program.wait_run(run, program.pass_clock(tau0, windows) + tau0 // 2)
    program.write(wander.CTRL, control.encode() & ~1)
    program.read(wander.STATUS)
    program.wait_clocks(ENGINE_CLOCKS + CLOSE_MARGIN)
    program.read(wander.STATUS)
    program.snapshot()
    program.save(out, "main")
    return windows


def scenario_short(out, seed):
    rng = np.random.default_rng(seed + 1000)
    count0 = int(rng.integers(0, 1 << 46))
    lag = LAG_MAX_CLOCKS * SPAN_CLOCK + SPAN_CLOCK - 1
    program = Program(rng, count0, lag)
    tau0 = wander.TAU0_MIN
    span = tau0 * SPAN_CLOCK

    # Reset values, unmapped offsets, strobes and read-only writes
    for offset in range(0, wander.LAST + 4, 4):
        program.read(offset)
    for offset in (0x78, 0x7C, 0x80, 0xFC):
        program.read(offset)
        program.write(offset, 0xFFFFFFFF)
    program.write(wander.PERIOD_REGISTER, 0xAABBCCDD, 0x5)
    program.read(wander.PERIOD_REGISTER)
    program.write(wander.PERIOD_REGISTER, 0x11223344, 0xA)
    program.read(wander.PERIOD_REGISTER)
    program.write(wander.TAU0, 0x05123456)
    program.read(wander.TAU0)
    program.write(wander.TAU0, 0x000000FF, 0x1)
    program.read(wander.TAU0)
    program.write(wander.TAU0, 0x00001FFF)
    program.read(wander.TAU0)
    program.write(wander.TAU0, 0x00002001)
    program.read(wander.TAU0)
    program.write(wander.CTRL, 0xFFFFFFFE)
    program.read(wander.CTRL)
    program.write(wander.CTRL, 0x00015A50, 0x2)
    program.read(wander.CTRL)
    for select in range(16):
        program.write(wander.SELECT, select)
        program.read(wander.N_REGISTER)
    program.write(wander.SELECT, 0xFFFFFFF3, 0x1)
    program.read(wander.SELECT)
    for offset in (wander.STATUS, wander.START_LO, wander.START_HI, wander.SAMPLES_LO, wander.MTIE_LO,
                   wander.N_REGISTER, wander.TDEV_SUM_0 + 16):
        program.write(offset, 0xFFFFFFFF)
        program.read(offset)
    program.write(wander.SELECT, 0)

    # One channel, opposite polarities: a soft reset with a heavy sample in the engine, then a read at once
    control = wander.Control(enable=1, tested=9, tested_falling=1, reference=9, reference_falling=0)
    te = 6000 + 3000 * np.arange(42)
    te[41] = 4097
    raws = raws_from_te(te, 0, span, 0)
    for index in (7, 8, 30):
        raws[index] = None
    kinds = {7: "no_reference", 8: "no_tested", 30: "no_reference"}
    run = program.start(control, tau0, 0)
    windows_events(program, run, control, tau0, raws, kinds)
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(tau0, 35) + CLOSE_MARGIN)
    program.snapshot()
    # Writes without byte 0 neither take a snapshot nor stop the run
    program.write(wander.SNAPSHOT, 1, 0xE)
    program.write(wander.CTRL, 0, 0x2)
    program.read(wander.CTRL)
    program.read(wander.STATUS)
    program.wait_run(run, program.pass_clock(tau0, 42) + CLOSE_MARGIN)
    program.write(wander.SNAPSHOT, 1)
    program.op("S 1")
    program.read(wander.STATUS)
    program.read(wander.CTRL)
    for offset in (wander.STATUS, wander.START_LO, wander.START_HI, wander.TAU0, wander.PERIOD_REGISTER,
                   wander.SELECT):
        program.read(offset)
    program.read_results()

    # One channel and polarity in both roles, started in the first clock after a soft reset
    control = wander.Control(enable=1, tested=2, tested_falling=1, reference=2, reference_falling=1)
    program.write(wander.CTRL, control.encode() & ~1)
    program.op("S 0")
    program.write(wander.CTRL, control.encode() | 1)
    run = program.base()
    raws = [0] * 14
    raws[5] = None
    windows_events(program, run, control, tau0, raws, {5: "no_reference"})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(tau0, len(raws)) + CLOSE_MARGIN + 100)
    program.snapshot()
    program.op("S 0")
    program.read(wander.CTRL)
    program.snapshot()

    # A stop with a sample in the engine, a start in the next access, the old snapshot still readable
    control = wander.Control(enable=1, tested=6, tested_falling=0, reference=13, reference_falling=0)
    te = 9000 + 2500 * np.arange(32)
    te[31] = 100
    raws = raws_from_te(te, 0, span, 0)
    run = program.start(control, tau0, 0)
    windows_events(program, run, control, tau0, raws, {})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(tau0, 20) + CLOSE_MARGIN)
    program.snapshot()
    program.wait_run(run, program.pass_clock(tau0, 32) + 60)
    program.write(wander.CTRL, control.encode() & ~1)
    program.write(wander.CTRL, control.encode() | 1)
    run = program.base()
    program.read_results()
    raws = [int(value) for value in rng.integers(0, span // 2, 12)]
    windows_events(program, run, control, tau0, raws, {})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(tau0, 12) + CLOSE_MARGIN)
    program.snapshot()

    # Wide values: tau0 of 2^21 clocks, steps near the whole window, no unwrap
    control = wander.Control(enable=1, tested=15, tested_falling=1, reference=0, reference_falling=1)
    wide_tau0 = 1 << 21
    wide_span = wide_tau0 * SPAN_CLOCK
    raws = [wide_span - 5, 3, wide_span - 2, 0, wide_span - 1 - 777, 12345]
    run = program.start(control, wide_tau0, 0)
    windows_events(program, run, control, wide_tau0, raws, {})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(wide_tau0, len(raws)) + CLOSE_MARGIN)
    program.write(wander.CTRL, 0)
    program.snapshot()

    # Preset 1 ms with a large nominal period
    control = wander.Control(enable=1, tested=4, tested_falling=0, reference=11, reference_falling=1)
    preset_tau0 = wander.PRESETS[1]
    preset_span = preset_tau0 * SPAN_CLOCK
    raws = [preset_span - 10, 100, None, preset_span - 3, 5]
    run = program.start(control, (1 << 24) | 123, 0x80000001)
    windows_events(program, run, control, preset_tau0, raws, {2: "no_tested"})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(preset_tau0, len(raws)) + CLOSE_MARGIN)
    program.write(wander.CTRL, 0)
    program.snapshot()

    # The largest step of the run is the first, down from the first sample, so the
    # first sample alone sets MTIE for the shortest window
    control = wander.Control(enable=1, tested=3, tested_falling=0, reference=12, reference_falling=1)
    te = 1000 + 100 * np.arange(16)
    te[0] = 50000
    raws = raws_from_te(te, 0, span, 0)
    run = program.start(control, tau0, 0)
    windows_events(program, run, control, tau0, raws, {})
    program.intended[run] = raws
    program.wait_run(run, program.pass_clock(tau0, len(raws)) + CLOSE_MARGIN)
    program.write(wander.CTRL, 0)
    program.snapshot()
    program.save(out, "short")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the wander unit stimulus.")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenarios", default="main,short")
    args = parser.parse_args(argv)
    for name in args.scenarios.split(","):
        if name == "main":
            scenario_main(args.out, args.seed)
        elif name == "short":
            scenario_short(args.out, args.seed)
        else:
            print(f"gen_wnd: unknown scenario {name}")
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

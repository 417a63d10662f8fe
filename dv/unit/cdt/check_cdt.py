#!/usr/bin/env python3
"""Calibration unit checker: the testbench log against the reference model."""

import bisect
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import hl_check  # noqa: E402
from hl_model import calibration  # noqa: E402
from hl_model.calibration import (CAL_CLOSE_COUNT, CAL_CLOSE_MASK, CAL_CONFIG, CAL_CTRL, CAL_DONE_MASK,  # noqa: E402
                                  CAL_LINE_COUNT0, CAL_OFFSET_CONFIG, CAL_OFFSET_MASK, CAL_PROPOSED, CAL_RUN_COUNT,
                                  CAL_SETTLE, CAL_STATUS, CAL_TIME_LIMIT, CAL_TIMEOUT_MASK)

LINES = calibration.LINES
CODES = calibration.CODES

MASKS = calibration.SETTING_MASKS
RESETS = calibration.SETTING_RESETS

START = calibration.COMMAND_START
ABORT = calibration.COMMAND_ABORT
OFFSET_START = calibration.COMMAND_OFFSET_START
LOAD_OFFSETS = calibration.COMMAND_LOAD_OFFSETS

PATTERN_NONE = 0
PATTERN_RANDOM = 1
PATTERN_FIXED = 2
PATTERN_SINGLE = 3

MASK64 = (1 << 64) - 1
# Clocks a count may trail its sample's hit in a register read
COUNT_SLACK = 16
# Clocks after a host write is taken in which it reaches the channel
HOST_PASS = 3
# Clocks from a calibration swap to its CAL_DONE pulse
DONE_LAG = 1
# Clocks after the unit stops before BUSY must read 0
STOP_SLACK = 400


def mix(values):
    values = values.astype(np.uint64)
    values ^= values >> np.uint64(30)
    values *= np.uint64(0xBF58476D1CE4E5B9)
    values ^= values >> np.uint64(27)
    values *= np.uint64(0x94D049BB133111EB)
    values ^= values >> np.uint64(31)
    return values


class Steps:
    """A value over cycles from its logged changes."""

    def __init__(self, initial=0):
        self.cycles = [-(1 << 62)]
        self.values = [initial]

    def add(self, cycle, value):
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self):
        return list(zip(self.cycles[1:], self.values[1:]))

    def array(self, first, last):
        """Values of the cycles first to last as an array."""
        cycles = np.arange(first, last + 1)
        index = np.searchsorted(np.array(self.cycles[1:], dtype=np.int64), cycles, side="right")
        values = np.array(self.values, dtype=object)
        return values[index]


class Log:
    def __init__(self, path, report):
        self.enable = Steps()
        self.select = Steps()
        self.source = Steps()
        self.host_select = Steps()
        self.channel_enabled = Steps()
        self.falling = Steps()
        self.reset_busy = Steps()
        self.offsets = defaultdict(Steps)
        self.patterns = defaultdict(list)
        self.table_writes = []
        self.host_writes = []
        self.swaps = []
        self.host_swaps = []
        self.done = []
        self.timeouts = []
        self.errors = []
        self.loads = []
        self.requests = []
        self.responses = []
        self.tags = []
        self.soft = []
        self.notes = []
        self.end = None
        with open(path) as stream:
            for text in stream:
                fields = text.split()
                if not fields:
                    continue
                kind, rest = fields[0], fields[1:]
                try:
                    self.parse(kind, rest)
                except (ValueError, IndexError):
                    report.error("log", f"unparsed line: {text.strip()}")

    def parse(self, kind, rest):
        if kind == "BEGIN":
            self.seed, self.channels, self.tag_latency, self.cap_latency = (int(value) for value in rest[:4])
            self.key = int(rest[4], 16)
        elif kind in ("EN", "SEL", "SRC", "HSEL", "CHEN"):
            target = {"EN": self.enable, "SEL": self.select, "SRC": self.source, "HSEL": self.host_select,
                      "CHEN": self.channel_enabled}[kind]
            target.add(int(rest[0]), int(rest[1], 16))
        elif kind == "FA":
            self.falling.add(int(rest[0]), int(rest[1]))
        elif kind == "RB":
            self.reset_busy.add(int(rest[0]), int(rest[1]))
        elif kind == "OFS":
            self.offsets[int(rest[1])].add(int(rest[0]), int(rest[2]))
        elif kind == "PAT":
            cycle, channel, line, mode, first, second = (int(value) for value in rest)
            self.patterns[(channel, line)].append((cycle, mode, first, second))
        elif kind in ("TW", "WW"):
            cycle, channel, line, first, second = (int(value) for value in rest)
            self.table_writes.append((cycle, channel, "table" if kind == "TW" else "window", line, first, second))
        elif kind in ("HW", "HV"):
            cycle, channel, line, first, second = (int(value) for value in rest)
            self.host_writes.append((cycle, channel, "table" if kind == "HW" else "window", line, first, second))
        elif kind == "SW":
            self.swaps.append((int(rest[0]), int(rest[1], 16)))
        elif kind == "HS":
            self.host_swaps.append((int(rest[0]), int(rest[1], 16)))
        elif kind == "DONE":
            self.done.append(int(rest[0]))
        elif kind == "TO":
            self.timeouts.append(int(rest[0]))
        elif kind == "ERR":
            self.errors.append(int(rest[0]))
        elif kind == "LOAD":
            self.loads.append([int(rest[0]), int(rest[1], 16), {}])
        elif kind == "LOADV":
            self.loads[-1][2][int(rest[1])] = int(rest[2])
        elif kind == "RQ":
            self.requests.append((int(rest[0]), int(rest[1]), int(rest[2], 16), int(rest[3], 16), int(rest[4], 16)))
        elif kind == "RS":
            self.responses.append((int(rest[0]), int(rest[1]), int(rest[2], 16), int(rest[3], 16), int(rest[4]),
                                   int(rest[5])))
        elif kind == "TAG":
            cycle, channel, capture, falling, time = (int(value) for value in rest)
            self.tags.append(calibration.CalTag(channel=channel, cycle=capture, falling=falling, time=time))
        elif kind == "SOFT":
            self.soft.append(int(rest[0]))
        elif kind == "NOTE":
            self.notes.append((int(rest[0]), " ".join(rest[1:])))
        elif kind == "END":
            self.end = (int(rest[0]), int(rest[1]), int(rest[2]))
        else:
            raise ValueError(kind)


# Hits the testbench drove

def pattern_at(log, channel, line, cycle):
    chosen = (0, PATTERN_NONE, 0, 0)
    for item in log.patterns[(channel, line)]:
        if item[0] <= cycle:
            chosen = item
    return chosen


def hit_codes(log, channel, samples, cycle_of_pattern):
    """Codes of every line for samples (a numpy array), -1 where the testbench drove no hit.

    The testbench draws the hit of sample k when it drives it, seven clocks later, with the pattern in
    force at that cycle; cycle_of_pattern gives, per sample, that drive cycle.
    """
    codes = np.full((len(samples), LINES), -1, dtype=np.int64)
    drive = samples + log.cap_latency
    for line in range(LINES):
        items = log.patterns[(channel, line)]
        starts = np.array([item[0] for item in items], dtype=np.int64)
        which = np.searchsorted(starts, drive, side="right") - 1
        for index, (start, mode, first, second) in enumerate(items):
            chosen = which == index
            if not chosen.any():
                continue
            if mode == PATTERN_RANDOM:
                keys = (np.uint64(log.key) ^ (samples[chosen].astype(np.uint64) << np.uint64(8))
                        ^ np.uint64(channel * LINES + line))
                draw = mix(keys)
                valid = (draw & np.uint64(0xFF)) < np.uint64(first)
                code = ((draw >> np.uint64(8)) % np.uint64(second)) + ((draw >> np.uint64(32)) % np.uint64(second))
                code = np.minimum(code.astype(np.int64), 190)
                codes[np.flatnonzero(chosen)[valid], line] = code[valid]
            elif mode == PATTERN_FIXED:
                codes[chosen, line] = first
            elif mode == PATTERN_SINGLE:
                single = chosen & (samples == first)
                codes[single, line] = second
    return codes


# Register history

class Registers:
    def __init__(self, log):
        self.values = dict(RESETS)
        self.history = defaultdict(Steps)
        for address, value in RESETS.items():
            self.history[address] = Steps(value)
        self.commands = []
        for cycle, write, address, data, strobe in log.requests:
            if not write:
                continue
            if address in MASKS:
                old = self.history[address].at(cycle)
                new = old
                for byte in range(4):
                    if strobe >> byte & 1:
                        new = (new & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
                self.history[address].add(cycle, new & MASKS[address])
            elif address == CAL_CTRL and strobe & 1:
                self.commands.append((cycle, data & 0xF))

    def config(self, cycle):
        return calibration.Config.from_registers(self.history[CAL_CONFIG].at(cycle), self.history[CAL_SETTLE].at(cycle),
                                                 self.history[CAL_TIME_LIMIT].at(cycle),
                                                 self.history[CAL_OFFSET_CONFIG].at(cycle))


# Runs

class Run:
    def __init__(self, kind, channel, begin, config):
        self.kind = kind
        self.channel = channel
        self.begin = begin
        self.config = config
        self.counter = None
        self.outcome = None
        self.stop = None
        self.end = None
        self.writes = []
        self.swap = None
        self.proposals = {}
        self.completed = {}
        self.participants = []
        self.samples = None
        self.codes = None
        self.select_ok = None


def code_density_runs(log, registers, report):
    """Every run seen as a rising cal_enable bit, with the model's outcome."""
    runs = []
    changes = log.enable.changes()
    ends = log.end[0] if log.end else 1 << 40
    stops = sorted([cycle for cycle, command in registers.commands if command & ABORT] + log.soft)
    for index, (cycle, value) in enumerate(changes):
        previous = changes[index - 1][1] if index else 0
        rising = value & ~previous
        if not rising:
            continue
        channel = rising.bit_length() - 1
        fall = next((later for later, later_value in changes[index + 1:] if not later_value >> channel & 1), ends)
        starts = [command_cycle for command_cycle, command in registers.commands
                  if command & START and command_cycle < cycle]
        if not starts:
            report.error("run", f"cal_enable of channel {channel} rises at cycle {cycle} with no START before it")
            continue
        config = registers.config(starts[-1])
        aborted = [command_cycle for command_cycle, command in registers.commands
                   if command & ABORT and starts[-1] < command_cycle < cycle]
        if aborted:
            report.error("run", f"run of channel {channel} starts at cycle {cycle}, after the ABORT at {aborted[0]}")
        run = Run("density", channel, cycle, config)
        run.fall = fall
        run.start_write = starts[-1]
        runs.append(run)

        # Hits of samples from the start to the fall of cal_enable, with cal_select held at SOURCE
        samples = np.arange(cycle, fall, dtype=np.int64)
        codes = hit_codes(log, channel, samples, None)
        selects = log.select.array(cycle - config.settle, fall - 1)
        bits = (selects.astype(np.int64) >> channel) & 1
        wrong = np.where(bits != config.source, np.arange(cycle - config.settle, fall), -(1 << 62))
        last_wrong = np.maximum.accumulate(wrong)[config.settle:]
        select_ok = last_wrong < samples - config.settle
        run.samples, run.codes, run.select_ok = samples, codes, select_ok

        # Hits that arrive after an abort or a soft reset are not counted
        stop = next((value for value in stops if value > cycle), None)
        usable = samples < (stop - log.cap_latency if stop is not None else 1 << 62)
        counter = calibration.RunCounter(channel, config, cycle)
        counter.feed(samples[usable], codes[usable], select_ok[usable])
        run.counter = counter
        run.stop = stop
        if counter.finished:
            run.outcome = "finished"
            run.end = counter.end
            run.writes = calibration.write_sequence(counter.histograms, config.k, config.guard)
        elif config.limit and cycle + config.limit - 1 < (stop if stop is not None else fall + config.limit):
            run.outcome = "timeout"
            run.end = cycle + config.limit - 1
        else:
            run.outcome = "stopped"
        report.note(f"run of channel {channel} from cycle {cycle} (START at {run.start_write}, K {config.k}, "
                    f"settle {config.settle}, limit {config.limit}, source {config.source}): {run.outcome}"
                    f"{'' if run.end is None else f' with sample {run.end}'}, counts {counter.counts}")
    return runs


def check_background(runs, log, registers, report):
    """Channel choice of the runs of background mode."""
    previous = None
    mode_start = None
    for run in runs:
        if not run.config.background:
            previous = None
            continue
        if run.start_write != mode_start:
            mode_start = run.start_write
            expected = calibration.background_channel(
                [log.channel_enabled.at(run.begin) >> number & 1 for number in range(log.channels)], run.config.channel)
        else:
            enabled = [log.channel_enabled.at(run.begin) >> number & 1 for number in range(log.channels)]
            expected = calibration.background_channel(enabled, (previous + 1) % log.channels)
        if run.channel != expected:
            report.error("background", f"run from cycle {run.begin} takes channel {run.channel}, expected {expected}")
        previous = run.channel

        # A run whose channel is disabled before its end is abandoned
        disabled = [cycle for cycle, value in log.channel_enabled.changes()
                    if cycle > run.begin and not value >> run.channel & 1]
        if disabled and (run.end is None or disabled[0] < run.end + log.cap_latency):
            if run.outcome != "stopped" and (run.end is None or disabled[0] < run.end):
                run.outcome = "abandoned"
                run.writes = []


def check_clear_gaps(runs, log, report):
    """A run never begins inside the clear that follows a time-out or an abort."""
    ordered = sorted(runs, key=lambda run: run.begin)
    for run, following in zip(ordered, ordered[1:]):
        if run.outcome == "timeout":
            clear_from = run.end + log.cap_latency
        elif run.outcome == "stopped" and run.stop is not None and run.stop < following.begin:
            clear_from = run.stop
        else:
            continue
        if following.begin < clear_from + calibration.CLEAR_CLOCKS:
            report.error("run", f"run of channel {following.channel} begins at cycle {following.begin}, inside the "
                         f"clear that follows the run of channel {run.channel} from cycle {run.begin}")


def split_writes(log, report):
    """Channel port writes in order, split into host writes passed on and the unit's own writes."""
    host = sorted(log.host_writes)
    position = 0
    pending = []
    own = []
    passed = 0
    for item in sorted(log.table_writes):
        cycle = item[0]
        while position < len(host) and host[position][0] <= cycle:
            pending.append(host[position])
            position += 1
        if pending and pending[0][1:] == item[1:]:
            head = pending.pop(0)
            passed += 1
            if cycle - head[0] > HOST_PASS:
                report.error("host", f"host write taken at cycle {head[0]} reaches channel {head[1]} at cycle {cycle}")
            continue
        own.append(item)
    leftover = pending + host[position:]
    for item in leftover:
        report.error("host", f"host {item[2]} write to channel {item[1]} taken at cycle {item[0]} never reached it")
    report.note(f"{passed} host writes passed on, {len(own)} calibration writes")
    return own


def check_writes(runs, own, log, report):
    """The unit's writes against the finished runs, entry by entry and in order."""
    position = 0
    finished = [run for run in runs if run.outcome == "finished"]
    for run in finished:
        expected = run.writes
        got = own[position:position + len(expected)]

        # A soft reset, or a table soft reset of the busy unit, cuts the write
        # phase short: the writes up to the clock after it, and no swap
        cut = next((value for value in log.soft if value > run.begin), None)
        run.cut = False
        if cut is not None and got and got[-1][0] > cut + 1:
            got = [item for item in got if item[0] <= cut + 1]
            run.cut = True
        elif cut is not None and got and not any(got[-1][0] < cycle < cut and mask >> run.channel & 1
                                                 for cycle, mask in log.swaps):
            run.cut = True
        elif cut is not None and not got:
            following = min([other.begin for other in runs if other.begin > run.begin], default=1 << 62)
            run.cut = cut < following
        position += len(got)
        run.cut_cycle = cut if run.cut else None
        if run.cut:
            report.note(f"run of channel {run.channel} from cycle {run.begin}: write phase cut by the soft reset at "
                        f"cycle {cut} after {len(got)} of {len(expected)} writes")
            expected = expected[:len(got)]
        if len(got) < len(expected):
            report.error("table", f"run of channel {run.channel} from cycle {run.begin}: {len(got)} of "
                         f"{len(expected)} writes seen")
        mismatches = 0
        for want, item in zip(expected, got):
            cycle, channel, kind, line, first, second = item
            have = (kind, line, first, second) if kind == "table" else (kind, line, first, second)
            if channel != run.channel or have != want:
                mismatches += 1
                if mismatches <= 5:
                    report.error("table", f"run of channel {run.channel}: write at cycle {cycle} to channel {channel} "
                                 f"is {have}, model {want}")
        if mismatches:
            report.error("table", f"run of channel {run.channel} from cycle {run.begin}: {mismatches} writes differ")
        if got and got[0][0] <= run.end + log.cap_latency:
            report.error("table", f"run of channel {run.channel}: first write at cycle {got[0][0]}, before the hit of "
                         f"sample {run.end} arrived")
        run.first_write = got[0][0] if got else None
        run.last_write = got[-1][0] if got else None
    for item in own[position:]:
        report.error("table", f"calibration write at cycle {item[0]} to channel {item[1]} belongs to no finished run")
        break
    report.note(f"{len(finished)} finished runs, {sum(len(run.writes) for run in finished)} table and window "
                "writes compared")


def phase_start(run, last, log):
    """The earliest cycle known to be in the write phase: a read of WRITING or the first write."""
    first = [run.first_write - 1] if run.first_write is not None else []
    for cycle, write, address, data, error, clocks in log.responses:
        request = cycle - clocks
        if write or error or address != CAL_STATUS or not run.end <= request <= last:
            continue
        if data >> 1 & 1 and data >> 16 & 0xF == run.channel:
            first.append(request)
            break
    return min(first, default=last + 1)


def check_swaps(runs, log, report):
    """Every channel swap is a host swap passed on or the swap that ends a finished run."""
    cal_swaps = []
    host = [(cycle, channel) for cycle, mask in log.host_swaps for channel in range(log.channels) if mask >> channel & 1]
    seen = [(cycle, channel) for cycle, mask in log.swaps for channel in range(log.channels) if mask >> channel & 1]
    finished = [run for run in runs if run.outcome == "finished" and not run.cut]
    for run in finished:
        after = [cycle for cycle, channel in seen if channel == run.channel and run.last_write is not None
                 and cycle > run.last_write]
        if not after:
            report.error("swap", f"run of channel {run.channel} from cycle {run.begin}: no swap after its writes")
            continue
        run.swap = after[0]
        cal_swaps.append((after[0], run.channel))
    unexplained = list(seen)
    for item in cal_swaps:
        if item in unexplained:
            unexplained.remove(item)
    writing = [(run.first_write, run.swap, run.channel) for run in finished if run.swap is not None]

    # Host swaps of the channel being written, up to the calibration swap, are
    # held. Their parity passes on in the clock after it, where a new host swap
    # of the channel cancels it. A soft reset in the write phase drops them.
    for run in finished:
        if run.swap is None:
            continue
        first, swap, channel = phase_start(run, run.swap, log), run.swap, run.channel
        held = [item for item in host if item[1] == channel and first <= item[0] <= swap]
        fresh = [item for item in host if item == (swap + 1, channel)]
        if not held:
            continue
        for item in held + fresh:
            host.remove(item)
        if (len(held) + len(fresh)) % 2:
            if (swap + 1, channel) in unexplained:
                unexplained.remove((swap + 1, channel))
            else:
                report.error("swap", f"{len(held)} host swaps of channel {channel} held in its write phase and "
                             f"{len(fresh)} after it: no swap at cycle {swap + 1}, one clock after the calibration "
                             "swap")
        report.note(f"channel {channel}: host swaps held in the write phase {len(held)}, in the clock after the "
                    f"calibration swap at cycle {swap} {len(fresh)}")
    for run in runs:
        if run.outcome != "finished" or not run.cut:
            continue
        first = phase_start(run, run.cut_cycle, log)
        dropped = [item for item in host if item[1] == run.channel and first <= item[0] <= run.cut_cycle]
        for item in dropped:
            host.remove(item)
        if dropped:
            report.note(f"channel {run.channel}: host swaps dropped by the soft reset at cycle {run.cut_cycle} "
                        f"{len(dropped)}")

    for cycle, channel in host:
        wanted = [(cycle, channel), (cycle + 1, channel)]
        match = next((item for item in wanted if item in unexplained), None)
        if match is None:
            report.error("swap", f"host swap of channel {channel} at cycle {cycle} not passed on as specified "
                         f"(expected at cycle {cycle} or one later)")
            continue
        unexplained.remove(match)
    for cycle, channel in unexplained:
        report.error("swap", f"swap of channel {channel} at cycle {cycle} is neither a host nor a calibration swap")

    # A host write is never taken during a write phase
    for cycle, channel, kind, *_ in log.host_writes:
        for first, swap, written in writing:
            if first <= cycle < swap:
                report.error("host", f"host {kind} write to channel {channel} taken at cycle {cycle} inside the write "
                             f"phase of channel {written} ({first} to {swap})")


def check_events(runs, offsets, log, report):
    done = list(log.done)
    timeouts = list(log.timeouts)
    for run in runs:
        if run.outcome == "finished" and run.swap is not None:
            near = [cycle for cycle in done if run.swap <= cycle <= run.swap + DONE_LAG]
            if near:
                done.remove(near[0])
                run.done_event = near[0]
            else:
                report.error("event", f"run of channel {run.channel}: no CAL_DONE in the cycle of its swap {run.swap} "
                             f"(CAL_DONE at {[cycle for cycle in log.done if abs(cycle - run.swap) < 50]})")
        elif run.outcome == "timeout":
            found = [cycle for cycle in timeouts if cycle >= run.end + log.cap_latency]
            if not found or found[0] > run.end + log.cap_latency + 64:
                report.error("event", f"run of channel {run.channel} from cycle {run.begin}: no CAL_TIMEOUT after "
                             f"sample {run.end}")
            else:
                timeouts.remove(found[0])
                run.timeout_event = found[0]
    for run in offsets:
        if run.outcome == "finished":
            found = [cycle for cycle in done if cycle > run.begin]
            if not found:
                report.error("event", f"offset run from cycle {run.begin}: no CAL_DONE")
            else:
                done.remove(found[0])
                run.done_event = found[0]
        elif run.outcome == "timeout":
            found = [cycle for cycle in timeouts if cycle > run.begin]
            if not found:
                report.error("event", f"offset run from cycle {run.begin}: no CAL_TIMEOUT")
            else:
                timeouts.remove(found[0])
    for cycle in done:
        report.error("event", f"CAL_DONE at cycle {cycle} belongs to no run")

    # One CAL_ERROR per capture cycle in which channels fail, before the run's CAL_DONE
    errors = list(log.errors)
    for run in offsets:
        cycles = sorted(set(run.failed.values()))
        for cycle in cycles:
            found = [value for value in errors if cycle + log.tag_latency <= value <= cycle + log.tag_latency + 64]
            if not found:
                report.error("event", f"offset run from cycle {run.begin}: no CAL_ERROR for the failure at capture "
                             f"cycle {cycle}")
                continue
            errors.remove(found[0])
            done_event = getattr(run, "done_event", None)
            if done_event is not None and found[0] > done_event:
                report.error("event", f"offset run from cycle {run.begin}: CAL_ERROR at {found[0]} after CAL_DONE")
    for cycle in errors:
        report.error("event", f"CAL_ERROR at cycle {cycle} belongs to no failure")
    for cycle in timeouts:
        report.error("event", f"CAL_TIMEOUT at cycle {cycle} belongs to no run")


# Offset runs

def offset_runs(log, registers, report):
    runs = []
    everything = (1 << log.channels) - 1
    for command_cycle, command in registers.commands:
        if not command & OFFSET_START or command & START:
            continue
        selects = [cycle for cycle, value in log.select.changes() if cycle > command_cycle and value == everything]
        if not selects:
            continue
        begin = selects[0]
        if any(run.begin == begin for run in runs):
            continue
        config = registers.config(command_cycle)
        enabled = log.channel_enabled.at(begin)
        participants = [number for number in range(log.channels) if enabled >> number & 1 and number != config.reference]
        offsets = {number: log.offsets[number].at(begin) if number in log.offsets else 0 for number in range(log.channels)}
        stops = [cycle for cycle, command_value in registers.commands if command_value & ABORT and cycle > begin]
        stop = stops[0] - log.tag_latency if stops else None
        detail = calibration.offset_run_detail(config, begin, participants, log.tags, offsets, stop)
        completed, failed, pairs, left = detail.completed, detail.failed, detail.pairs, detail.close_count
        run = Run("offset", None, begin, config)
        run.participants = participants
        run.proposals = detail.proposals
        run.completed = completed
        run.failed = failed
        run.left = left
        run.offsets = offsets
        run.end = detail.end
        run.outcome = "finished" if detail.end is not None else "timeout" if detail.timed_out else "stopped"
        run.command = command_cycle
        runs.append(run)
        report.note(f"offset run from cycle {begin} (reference {config.reference}, M {config.m}, settle {config.settle}, "
                    f"limit {config.limit}): {len(participants)} channels, {len(completed)} completed, "
                    f"{len(failed)} failed, {left} pairs left out, {run.outcome}, pairs {dict(pairs)}")
    return runs


def check_loads(offsets, log, registers, report):
    loads = list(log.loads)
    proposals = {}
    mask = 0
    events = sorted([(run.begin, "run", run) for run in offsets]
                    + [(cycle, "command", None) for cycle, command in registers.commands if command & LOAD_OFFSETS])
    for cycle, kind, run in events:
        if kind == "run":
            proposals = dict(run.proposals)
            mask = sum(1 << number for number in run.completed)
            if run.outcome == "finished" and run.config.auto_load and not run.failed:
                expect_load(loads, run.end + log.tag_latency, mask, proposals, report, f"automatic load of the run "
                            f"from cycle {run.begin}")
        else:
            expect_load(loads, cycle, mask, proposals, report, f"LOAD_OFFSETS at cycle {cycle}")
    for cycle, load_mask, _ in loads:
        report.error("load", f"offset_load at cycle {cycle} (mask {load_mask:x}) is not expected")


def expect_load(loads, after, mask, proposals, report, what):
    found = [item for item in loads if after <= item[0] <= after + 400]
    if not found:
        report.error("load", f"{what}: no offset_load")
        return
    item = found[0]
    loads.remove(item)
    if item[1] != mask:
        report.error("load", f"{what}: mask {item[1]:x}, model {mask:x}")
    for number, value in item[2].items():
        if proposals.get(number) != value:
            report.error("load", f"{what}: channel {number} loads {value}, model {proposals.get(number)}")


# Register reads

class StartWrites:
    """Cycles of the START and OFFSET_START writes, found once for every status read"""

    def __init__(self, log):
        writes = [(cycle, strobe) for cycle, write, address, value, strobe in log.requests
                  if write and address == CAL_CTRL and value & (START | OFFSET_START)]
        self.cycles = sorted(cycle for cycle, _ in writes)
        self.strobed = sorted(cycle for cycle, strobe in writes if strobe & 1)
        self.aborts = set(registers_aborts(log))

    def before(self, cycle):
        return bool(self.strobed) and self.strobed[0] < cycle

    def after(self, first, last):
        """A write in the cycles after first, up to and including last"""
        index = bisect.bisect_right(self.cycles, first)
        return index < len(self.cycles) and self.cycles[index] <= last


def check_reads(runs, offsets, log, registers, report):
    density = sorted(runs, key=lambda run: run.begin)
    soft = sorted(log.soft)
    starts = StartWrites(log)
    compared = 0
    for cycle, write, address, data, error, clocks in log.responses:
        if write or error:
            continue
        request = cycle - clocks
        if address in MASKS:
            expected = registers.history[address].at(request)
            compared += 1
            if data != expected:
                report.error("read", f"0x{address:05x} read 0x{data:08x} at cycle {request}, expected 0x{expected:08x}")
            continue

        current = [run for run in density if run.begin <= request]
        last = current[-1] if current else None
        last_soft = max([value for value in soft if value <= request], default=None)
        cleared = last_soft is not None and (last is None or last_soft > last.begin)

        if CAL_LINE_COUNT0 <= address < CAL_LINE_COUNT0 + 16:
            line = (address - CAL_LINE_COUNT0) // 4
            if cleared or last is None:
                low = high = 0
            else:
                low, high = count_bounds(last, request, line, log)
            compared += 1
            if not low <= data <= high:
                report.error("read", f"CAL_LINE_COUNT{line} read {data} at cycle {request}, model {low} to {high} "
                             f"(run of channel {last.channel if last else None})")
        elif address == CAL_RUN_COUNT:
            low = sum(1 for run in density if run.swap is not None and run.swap < request - 1)
            high = sum(1 for run in density if run.swap is not None and run.swap <= request + 1)
            compared += 1
            if not low <= data <= high:
                report.error("read", f"CAL_RUN_COUNT read {data} at cycle {request}, model {low} to {high}")
        elif address == CAL_STATUS:
            compared += check_status(data, request, last, density, offsets, cleared, starts, log, report)
        elif address in (CAL_DONE_MASK, CAL_TIMEOUT_MASK, CAL_OFFSET_MASK, CAL_CLOSE_COUNT, CAL_CLOSE_MASK) \
                or address >= CAL_PROPOSED:
            compared += check_mask_read(address, data, request, density, offsets, log, registers, report)
    report.note(f"{compared} register reads compared")


def count_bounds(run, request, line, log):
    """Counts a read may see: hits of samples up to COUNT_SLACK clocks behind its arrival."""
    if run.outcome in ("finished", "timeout") and request > (run.end or 0) + log.cap_latency + COUNT_SLACK:
        final = run.counter.counts[line]
        return final, final
    late = request - log.cap_latency
    if run.stop is not None and request > run.stop:
        late = run.stop - log.cap_latency + 1
    early = late - COUNT_SLACK
    counts = []
    for last in (early, late):
        keep = run.samples <= last
        probe = calibration.RunCounter(run.channel, run.config, run.begin)
        probe.feed(run.samples[keep], run.codes[keep], run.select_ok[keep])
        counts.append(probe.counts[line])
    return counts[0], counts[1]


def check_status(data, request, last, density, offsets, cleared, starts, log, report):
    busy = data & 1
    timeout = data >> 3 & 1
    clearing = data >> 4 & 1
    lines_done = data >> 8 & 0xF
    channel = data >> 16 & 0xF
    checked = 0

    # BUSY covers the clear that ends every run, so CLEARING never shows
    # without it once a run has been started
    started = starts.before(request)
    if started and clearing and not busy:
        report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: CLEARING without BUSY")

    # Quiet: no run within reach of the read, and no start written since the last run began
    active_offsets = [run for run in offsets if run.begin - 8 <= request <= (run.end or run.begin) + 2000]
    starting = last is not None and starts.after(last.begin, request)
    if last is not None and not cleared and not active_offsets and not starting:
        settled = last.outcome in ("finished", "timeout") and request > last.end + log.cap_latency + STOP_SLACK
        if settled and not last.config.background:
            checked = 1
            if busy:
                report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: BUSY after the run of channel "
                             f"{last.channel} ended")
        if last.outcome == "finished" and settled:
            if lines_done != 0xF or channel != last.channel or timeout:
                report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: after the finished run of channel "
                             f"{last.channel}")
        elif last.outcome == "timeout" and settled:
            if lines_done != last.counter.lines_done or channel != last.channel or not timeout:
                report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: after the timed-out run of "
                             f"channel {last.channel} (lines done {last.counter.lines_done:x})")
        elif last.outcome in ("stopped", "abandoned") and last.stop is not None and request > last.stop + STOP_SLACK:
            if not last.config.background or last.stop in starts.aborts:
                checked = 1
                if busy:
                    report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: BUSY after the run of "
                                 f"channel {last.channel} was stopped at cycle {last.stop}")
        elif last.end is None or request < last.end:
            if request > last.begin + 8 and (last.stop is None or request < last.stop):
                checked = 1
                if not busy or channel != last.channel:
                    report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: in the run of channel "
                                 f"{last.channel}")
    elif cleared and not active_offsets:
        last_soft = max(value for value in log.soft if value <= request)
        restarted = starts.after(last_soft, request)
        if restarted:
            pass
        elif data & 0xF0F != 0 and (last is None or not last.config.background or last.begin < max(log.soft)):
            report.error("status", f"CAL_STATUS 0x{data:08x} at cycle {request}: after a soft reset")
        checked = 1
    return checked


def registers_aborts(log):
    return [cycle for cycle, write, address, data, strobe in log.requests
            if write and address == CAL_CTRL and strobe & 1 and data & ABORT] + list(log.soft)


def check_mask_read(address, data, request, density, offsets, log, registers, report):
    """Sticky masks with their clears, and the proposals."""
    clears = [(cycle, data_written) for cycle, write, written_address, data_written, _ in log.requests
              if write and written_address == address and cycle < request]
    since = {number: -(1 << 62) for number in range(log.channels)}
    for cycle, value in clears:
        for number in range(log.channels):
            if value >> number & 1:
                since[number] = cycle
    if address == CAL_DONE_MASK:
        events = [(run.swap, run.channel) for run in density if run.swap is not None]
        events += [(getattr(run, "done_event", None), None) for run in offsets]
        expected = 0
        unsure = 0
        for cycle, number in events:
            if cycle is None or number is None:
                continue
            if since[number] < cycle < request - 1:
                expected |= 1 << number
            elif abs(cycle - request) <= 1 or abs(cycle - since[number]) <= 1:
                unsure |= 1 << number
        if (data & ~unsure) != (expected & ~unsure):
            report.error("read", f"CAL_DONE_MASK 0x{data:04x} at cycle {request}, model 0x{expected:04x}")
        return 1
    if address == CAL_TIMEOUT_MASK:
        expected = 0
        unsure = 0
        for run in density:
            if run.outcome == "timeout":
                cycle = getattr(run, "timeout_event", run.end + log.cap_latency)
                if since[run.channel] < cycle < request - 1:
                    expected |= 1 << run.channel
                elif cycle - 64 <= request <= cycle + 1:
                    unsure |= 1 << run.channel
        for run in offsets:
            if run.outcome == "timeout":
                cycle = run.begin + run.config.limit - 1 + log.tag_latency
                for number in run.participants:
                    if number in run.completed or number in run.failed:
                        continue
                    if since[number] < cycle and cycle + 64 < request:
                        expected |= 1 << number
                    elif cycle - 64 <= request <= cycle + 64:
                        unsure |= 1 << number
        if (data & ~unsure) != (expected & ~unsure):
            report.error("read", f"CAL_TIMEOUT_MASK 0x{data:04x} at cycle {request}, model 0x{expected:04x}")
        return 1
    previous = [run for run in offsets if run.begin < request]
    if not previous:
        expected_mask, proposals, failed_mask, left = 0, {}, 0, 0
    else:
        run = previous[-1]
        if request < (run.end if run.end is not None else run.begin + (run.config.limit or 1 << 40)) + log.tag_latency + 64:
            return 0
        expected_mask = sum(1 << number for number in run.completed)
        proposals = run.proposals
        failed_mask = sum(1 << number for number in run.failed)
        left = run.left
    if address == CAL_CLOSE_MASK:
        if data != failed_mask:
            report.error("read", f"CAL_CLOSE_MASK 0x{data:04x} at cycle {request}, model 0x{failed_mask:04x}")
        return 1
    if address == CAL_CLOSE_COUNT:
        if data != left:
            report.error("read", f"CAL_CLOSE_COUNT {data} at cycle {request}, model {left}")
        return 1
    if address == CAL_OFFSET_MASK:
        if data != expected_mask:
            report.error("read", f"CAL_OFFSET_MASK 0x{data:04x} at cycle {request}, model 0x{expected_mask:04x}")
        return 1
    number = (address - CAL_PROPOSED) // 4
    expected = proposals.get(number, 0) & 0xFFFF
    if data & 0xFFFF != expected:
        report.error("read", f"CAL_PROPOSED of channel {number} read 0x{data & 0xFFFF:04x} at cycle {request}, "
                     f"model 0x{expected:04x}")
    return 1


def check_soft_resets(runs, log, report):
    for cycle in log.soft:
        for run in runs:
            if run.begin < cycle and run.outcome == "stopped":
                late = [item for item in log.table_writes if item[1] == run.channel and cycle + 1 < item[0] < cycle + 3000
                        and not any(host[0] >= item[0] - HOST_PASS and host[1] == run.channel for host in log.host_writes)]
                if late:
                    report.error("reset", f"channel {run.channel} written at cycle {late[0][0]} after the soft reset at "
                                 f"{cycle}")
        events = [value for value in log.done + log.timeouts if cycle < value < cycle + 200]
        if events:
            report.error("reset", f"interrupt event at cycle {events[0]} after the soft reset at {cycle}")
        busy = [value for value, level in log.reset_busy.changes() if value >= cycle and level]
        if not busy or busy[0] > cycle + 2:
            report.error("reset", f"reset_busy not raised within one clock of the soft reset at cycle {cycle}")
        selected = log.source.at(cycle + 4) if log.source.changes() else 0
        unit_select = log.select.at(cycle + 4) & ~log.host_select.at(cycle + 4)
        if unit_select:
            report.error("reset", f"the unit still selects the source (0x{unit_select:x}) after the soft reset at "
                         f"cycle {cycle}")
        del selected


def main(argv=None):
    args = hl_check.arguments("Check a calibration unit testbench log against the model.", "log", argv=argv)
    report = hl_check.Report("check_cdt", limit=10)
    path = Path(args.log)
    if hl_check.missing("check_cdt", path):
        return 1
    log = Log(path, report)
    if log.end is None:
        print("FAIL check_cdt: the testbench did not finish")
        return 1
    registers = Registers(log)
    runs = code_density_runs(log, registers, report)
    if not runs:
        report.error("run", "no code-density run seen")
    check_background(runs, log, registers, report)
    check_clear_gaps(runs, log, report)
    offsets = offset_runs(log, registers, report)
    own = split_writes(log, report)
    check_writes(runs, own, log, report)
    check_swaps(runs, log, report)
    check_events(runs, offsets, log, report)
    check_loads(offsets, log, registers, report)
    check_reads(runs, offsets, log, registers, report)
    check_soft_resets(runs, log, report)
    report.note(f"{len(runs)} code-density runs, {len(offsets)} offset runs, {log.end[0]} cycles")
    return hl_check.finish(report, "check_cdt", log.end[1])


if __name__ == "__main__":
    sys.exit(main())

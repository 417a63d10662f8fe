#!/usr/bin/env python3
"""Storage checks: the model's own count of the cases that the histogram and table storage tests are written for."""

import sys
from collections import defaultdict
from pathlib import Path

TOP = Path(__file__).resolve().parent
sys.path.insert(0, str(TOP.parent / "model"))
sys.path.insert(0, str(TOP))

import check_cal  # noqa: E402
import check_top as top  # noqa: E402
import hl_check  # noqa: E402
from hl_model import histogram, timing  # noqa: E402
from hl_model.histogram import BankSettings, BusEvent  # noqa: E402

HST_BASE = 0x02000
BANKS = 4
PERIOD = 4096
SPACINGS = (2, 3, 4, 5)
# Each phase must give its case in every bank at least once per this many clocks
CLOCKS_PER_CASE = 4
# Tags on the new table after each swap, and the loaded channel's tags during its load
NEW_TABLE_TAGS = 100
LOAD_TAGS = 500

HISTOGRAM_TESTS = ("hst-storage",)
TABLE_TESTS = ("table-load",)


def handles(test_name):
    return test_name in HISTOGRAM_TESTS


# Histogram cases

def bank_settings(events):
    """Settings of each bank from the HB_CTRL write that opened it."""
    registers = [defaultdict(int) for _ in range(BANKS)]
    found = {}
    for edge, address, data, _ in sorted(events.writes):
        if not HST_BASE <= address < HST_BASE + 0x100 * BANKS:
            continue
        bank, offset = (address - HST_BASE) >> 8, address & 0xFF
        if offset in (0x04, 0x08):
            registers[bank][offset] = data
        elif offset == 0x00 and data & 1 and bank not in found:
            found[bank] = BankSettings.from_registers(data, registers[bank][0x04], registers[bank][0x08])
    return found


def phases(events):
    """(name, first edge, last edge) of every phase the testbench noted."""
    return [(args[0], int(args[1]), int(args[2])) for _, kind, args in events.notes if kind == "STORAGE_PHASE"]


def bank_stops(expected, settings, first, last):
    """(sample, clock, result, bin) of the bank's stops from the tags of samples first to last, in bank order."""
    tags = sorted((entry for entry in expected if entry.selected and first <= entry.sample <= last),
                  key=lambda entry: (entry.sample + entry.held, entry.channel))
    samples = {}
    bus = []
    for number, entry in enumerate(tags):
        event = BusEvent(time=entry.time, channel=entry.channel, falling=entry.falling, order=number)
        samples[number] = entry.sample
        bus.append(event)
    reference = bus[0].time if bus else 0
    stops = []
    start = None
    for kind, event in histogram.bank_order(bus, settings, reference):
        if kind == "start":
            start = event.time
            continue
        if start is None:
            continue
        result, index = histogram.bin_of(start, event.time, settings.offset, settings.shift)
        clock = histogram.relative(event.time, reference) // PERIOD
        stops.append((samples[event.order], clock, result, index))
    return stops


def count_cases(stops):
    """Neighbouring bins in consecutive clocks, split by whether a word of two bins would hold both,
    and the repeats of one bin at each spacing with a hit on another bin between them."""
    same_word = 0
    other_word = 0
    repeats = defaultdict(int)
    hits = [(clock, index) for _, clock, result, index in stops if result == "hits"]
    for position in range(1, len(stops)):
        _, clock, result, index = stops[position]
        _, previous_clock, previous_result, previous_index = stops[position - 1]
        if result != "hits" or previous_result != "hits":
            continue
        if clock - previous_clock == 1 and abs(index - previous_index) == 1:
            if index >> 1 == previous_index >> 1:
                same_word += 1
            else:
                other_word += 1
    last = {}
    other_since = {}
    for clock, index in hits:
        if index in last and other_since[index] and clock - last[index] in SPACINGS:
            repeats[clock - last[index]] += 1
        for seen in other_since:
            if seen != index:
                other_since[seen] = True
        last[index] = clock
        other_since[index] = False
    return same_word, other_word, repeats


def check_histogram(events, expected, report):
    settings = bank_settings(events)
    noted = phases(events)
    if not noted:
        report.error("storage", "the run noted no phase")
        return
    if sorted(settings) != list(range(BANKS)):
        report.error("storage", f"banks {sorted(settings)} opened, every one of the {BANKS} banks expected")
        return
    first = noted[0][1] - 64
    last = noted[-1][2] + 64
    for bank in range(BANKS):
        stops = bank_stops(expected, settings[bank], first, last)
        for name, phase_first, phase_last in noted:
            own = [stop for stop in stops if phase_first <= stop[0] < phase_last]
            same_word, other_word, repeats = count_cases(own)
            wanted = (phase_last - phase_first) // CLOCKS_PER_CASE
            report.note(f"storage: bank {bank} phase {name}: {len(own)} stops, neighbouring bins in consecutive "
                        f"clocks {same_word} in one word and {other_word} across words, repeats of one bin after "
                        + ", ".join(f"{spacing} clocks {repeats[spacing]}" for spacing in SPACINGS))
            if name == "neighbours":
                for kind, count in (("in one word", same_word), ("across words", other_word)):
                    if count < wanted // 2:
                        report.error("coverage", f"bank {bank} phase {name}: {count} neighbouring bins {kind} in "
                                     f"consecutive clocks, at least {wanted // 2} expected")
            elif name.startswith("every"):
                spacing = int(name[len("every"):])
                if repeats[spacing] < wanted:
                    report.error("coverage", f"bank {bank} phase {name}: one bin hit {spacing} clocks after its "
                                 f"last hit {repeats[spacing]} times, at least {wanted} expected")
            else:
                report.error("storage", f"unknown phase {name}")


# Table cases

def edge_value(tables, edge):
    return timing.average([tables[edge.source[line]][edge.code[line]] for line in range(top.LINES)], edge.late)


def check_tables(events, predicted, channels, report):
    """Tags that the new table gave after each host swap while traffic ran, and that the old one would have
    given otherwise, and the tags of each loaded channel while its table was written."""
    settings = top.Settings(events, channels, check_cal.QuietReport())
    history = check_cal.History(events, settings, channels)
    ends = events.edges_of("TABLE_LOAD_END")
    if not ends:
        report.error("storage", "the run noted no end of its table loads")
        return
    end = ends[0]
    by_channel = defaultdict(list)
    for entry in predicted:
        by_channel[entry.channel].append(entry)

    # Tags of each loaded channel from the start of its load to the swap that follows it
    swaps = sorted(edge for edge, address, _, _ in events.writes if address == check_cal.REG_TABLE_SWAP)
    begins = [(edge, int(args[0])) for edge, kind, args in events.notes if kind == "TABLE_LOAD_BEGIN"]
    for begin, number in begins:
        following = [swap for swap in swaps if swap > begin]
        if not following:
            report.error("storage", f"the load of channel {number} from edge {begin} is never swapped in")
            continue
        during = sum(1 for entry in by_channel[number] if begin <= entry.sample < following[0])
        report.note(f"storage: channel {number} loaded from edge {begin} to the swap at edge {following[0]} "
                    f"with {during} of its edges accepted meanwhile")
        if during < LOAD_TAGS:
            report.error("coverage", f"channel {number}: {during} edges accepted while its table was written, at "
                         f"least {LOAD_TAGS} expected")

    # Tags after each swap, with the new table against the old
    swapped = 0
    for number in range(channels):
        periods = history.periods[number]
        for index in range(1, len(periods)):
            window = periods[index][4]
            if window is None or len(periods[index]) > 6:
                continue
            swapped += 1
            following = [item[4][0] for item in periods[index + 1:] if item[4] is not None]
            stop = min(following + [end])
            new_tables, old_tables = periods[index][2], periods[index - 1][2]
            tags = [entry for entry in by_channel[number]
                    if entry.streamed and not entry.clamped and window[1] < entry.sample < stop]
            changed = sum(1 for entry in tags
                          if edge_value(new_tables, entry.edge) != edge_value(old_tables, entry.edge))
            report.note(f"storage: channel {number} swap near edge {window[0]}: {len(tags)} streamed tags on the new "
                        f"table before edge {stop}, {changed} of them with another time on the old one")
            if changed < NEW_TABLE_TAGS:
                report.error("coverage", f"channel {number} swap near edge {window[0]}: {changed} tags that only the "
                             f"new table gives, at least {NEW_TABLE_TAGS} expected")
    if not swapped:
        report.error("storage", "the run made no host swap")


def check(run, events, settings, expected, report):
    if events.test in HISTOGRAM_TESTS:
        check_histogram(events, expected, report)


def main(argv=None):
    args = hl_check.arguments("Check a table load run against the reference model and count its cases.", "run",
                              top=True, argv=argv)
    run = Path(args.run)
    report = top.Report()
    if hl_check.missing("check_storage", run, top.RUN_FILES):
        return 1
    events = top.EventLog(run / "events.txt")
    if events.end is None:
        print("FAIL check_storage: the run did not finish")
        return 1
    if not events.segments:
        print("FAIL check_storage: the run defines no segment to compare")
        return 1
    if events.test not in TABLE_TESTS:
        print(f"FAIL check_storage: test {events.test} is not a table load test")
        return 1
    print(f"check: reading {run}, test {events.test}")
    predicted = check_cal.check(run, events, None, None, report, args.channels)
    check_tables(events, predicted, args.channels, report)
    hl_check.clock_rate(run, events.clocks, args.simulator, report)
    return hl_check.finish(report, f"check_storage {events.test}", events.end[1])


if __name__ == "__main__":
    sys.exit(main())

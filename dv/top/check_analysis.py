"""Analysis-unit checks of the top-level tests: histograms, coincidences and measurement contexts."""

import bisect
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hl_model import histogram, measure, timing  # noqa: E402
from hl_model.histogram import BankCounters, BankSettings, BusEvent, CounterSettings  # noqa: E402
from hl_model.records import TIME_MASK, time_before  # noqa: E402

TESTS = ("analysis", "histogram", "stream-analysis", "hst-bounds", "errors-analysis", "hst-storage", "hst-pairing")
# Tests whose banks are checked with their buffers, LOST included
BUFFERED_TESTS = ("hst-pairing",)
# Tests whose bank reads must cover every bin the model fills
WHOLE_READ_TESTS = ("histogram", "stream-analysis", "hst-storage", "hst-pairing")
PERIOD = 4096
# Clocks from the AXI4-Lite handshake of a write to the clock in which the unit acts on it
FORWARD_MIN = 0
FORWARD_MAX = 8
# A context acts on its own horizon, which lags bus_horizon by a few clocks
HORIZON_BACK = 6

REG_SOFT_RESET = 0x0000C
RESET_ANALYSIS = 1 << 4
MSR_BASE = 0x01000
HST_BASE = 0x02000
CO_BASE = 0x02800
BIN_BASE = 0x40000
COUNTER_NAMES = ["hits", "underflow", "overflow", "saturated", "lost", "no_start"]
# Bank buffers: stops per stop channel, events of the start channel
STOP_BUFFER = 8
START_BUFFER = 16
# Latest decision of an event that waits for nothing but the horizon, in clocks after it reaches the unit: the
# horizon passes it within 4, and the rest is allowed for the bank's own stages
DECIDE_LATEST = 16
# Clocks of doubt about the clock in which a buffer entry is freed against one that arrives
BUFFER_MARGIN = 1


def handles(test_name):
    return test_name in TESTS


def read_log(run):
    """Writes, reads and notes of events.txt in file order."""
    items = []
    with open(Path(run) / "events.txt") as stream:
        for text in stream:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "W":
                items.append(("W", int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
            elif fields[0] == "R":
                items.append(("R", int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[4])))
            elif fields[0] == "X":
                items.append(("X", int(fields[1]), fields[2], fields[3:]))
    return items


class Checker:
    def __init__(self, events, settings, expected, report):
        self.report = report
        self.test = events.test
        self.settings = settings
        self.compared = 0
        self.lags = defaultdict(list)

        # Bus events: the tags that pass edge select, numbered in lane order
        tags = sorted((entry for entry in expected if entry.selected),
                      key=lambda entry: (entry.sample + entry.held, entry.channel))
        self.bus = [BusEvent(time=entry.time, channel=entry.channel, falling=entry.falling, order=number)
                    for number, entry in enumerate(tags)]
        # Clock in which each bus event reaches the units, less a constant
        self.arrival = [entry.sample + entry.held + timing.lane_delay(entry.offset) for entry in tags]
        report.note(f"analysis: {len(self.bus)} tags on the analysis bus")
        self.by_time = sorted(self.bus, key=lambda event: event.time)
        self.times = [event.time for event in self.by_time]

        self.context_registers = [defaultdict(int) for _ in range(8)]
        self.context_run = [None] * 8
        self.context_done = [None] * 8
        self.sequence = [0] * 8
        self.bank_registers = [defaultdict(int) for _ in range(4)]
        self.bank_run = [None] * 4
        self.bank_done = [None] * 4
        self.bank_bins = [dict() for _ in range(4)]
        self.bank_counters = [BankCounters() for _ in range(4)]
        self.co_done = None
        self.co_registers = defaultdict(int)
        self.co_run = None
        self.co_counts = [0] * 16
        self.stops_binned = 0
        self.intake = []
        self.results = []

        # Coverage of the cases the tests are written for
        self.lossy = set()
        self.modes_run = set()
        self.contexts_with_results = set()
        self.banks_with_hits = set()
        self.cases = defaultdict(int)
        self.limit_one = 0
        self.default_periods = 0
        self.early_stops = 0
        self.host_runs = 0
        self.overrange = 0
        self.full_coincidences = 0
        self.lost_stops = 0
        self.co_lossy = False
        self.co_lost = 0
        self.bank_results = defaultdict(int)
        self.single_bin_stops = 0
        self.pairing = defaultdict(int)

    def window(self, first, last):
        """Bus events with first <= time <= last, a superset of what a rule on that span takes.
        A span across the wrap gets the whole bus."""
        if first > last:
            return self.bus
        return self.by_time[bisect.bisect_left(self.times, first):bisect.bisect_right(self.times, last)]

    def horizon(self, clock):
        count, _ = self.settings.count(clock - 1)
        return timing.bus_horizon(count)

    def in_range(self, kind, value, first_clock, last_clock, lead):
        """A time the unit derived from the horizon of an unknown clock in a range; returns that clock."""
        for clock in range(first_clock, last_clock + 1):
            if (self.horizon(clock) + lead) & TIME_MASK == value:
                self.lags[kind].append(clock - first_clock)
                return clock
        self.report.error("analysis", f"{kind} 0x{value:015x} is not the horizon of clocks {first_clock} to "
                          f"{last_clock} plus {lead}")
        return None

    def compare(self, what, observed, expected):
        self.compared += 1
        if observed != expected:
            self.report.error("analysis", f"{what}: read 0x{observed:08x}, model 0x{expected:08x}")

    # Register writes
    def write(self, edge, address, data):
        if address == REG_SOFT_RESET and data & RESET_ANALYSIS:
            self.soft_reset(edge)
        elif MSR_BASE <= address < MSR_BASE + 0x800:
            index, offset = (address - MSR_BASE) >> 8, address & 0xFF
            if offset == 0x00:
                self.context_control(index, edge, data)
            else:
                self.context_registers[index][offset] = data
        elif HST_BASE <= address < HST_BASE + 0x400:
            bank, offset = (address - HST_BASE) >> 8, address & 0xFF
            if offset == 0x00:
                self.bank_control(bank, edge, data)
            elif offset == 0x0C and data & 1 and self.bank_run[bank] is None:
                self.bank_bins[bank] = {}
                self.bank_counters[bank] = BankCounters()
                self.bank_done[bank] = None
            elif offset in (0x04, 0x08) and self.bank_run[bank] is None:
                self.bank_registers[bank][offset] = data
        elif CO_BASE <= address < CO_BASE + 0x800:
            if address == 0x02800:
                self.co_control(edge, data)
            elif address == 0x02808 and data & 1 and self.co_run is None:
                self.co_counts = [0] * 16
                self.co_done = None
            elif self.co_run is None:
                self.co_registers[address] = data

    def bank_cleared(self, bank):
        """A clear taken after the close and before the read: the interval's results are gone."""
        self.bank_run[bank] = None
        self.bank_done[bank] = None
        self.bank_bins[bank] = {}
        self.bank_counters[bank] = BankCounters()
        self.lossy.discard(bank)
        self.report.note(f"analysis: bank {bank} cleared after its close, before its results were read")

    def soft_reset(self, edge):
        self.report.note(f"analysis: analysis soft reset at edge {edge}")
        self.context_run = [None] * 8
        self.context_done = [None] * 8
        self.sequence = [0] * 8
        self.bank_run = [None] * 4
        self.bank_done = [None] * 4
        self.bank_bins = [dict() for _ in range(4)]
        self.bank_counters = [BankCounters() for _ in range(4)]
        self.co_done = None
        for bank in range(4):
            self.bank_registers[bank][0x00] &= ~1
        self.co_run = None
        self.co_counts = [0] * 16

    def context_control(self, index, edge, data):
        run = self.context_run[index]
        if data & 1 and run is None:
            registers = self.context_registers[index]
            settings = measure.ContextSettings.from_registers(
                registers[0x04], registers[0x08], registers[0x0C], registers[0x10], registers[0x14],
                registers[0x18], registers[0x1C] | (registers[0x20] << 32), registers[0x24] | (registers[0x28] << 32))
            self.context_run[index] = {"start_edge": edge, "stop_edge": None, "settings": settings}
        elif data & 2 and run is not None and run["stop_edge"] is None:
            run["stop_edge"] = edge

    def bank_control(self, bank, edge, data):
        run = self.bank_run[bank]
        if run is None:
            if data & 1:
                registers = self.bank_registers[bank]
                self.bank_run[bank] = {"open_edge": edge, "settings": BankSettings.from_registers(
                    data, registers[0x04], registers[0x08])}
            self.bank_registers[bank][0x00] = data & 0x3FFF
        elif "close_edge" in run:
            self.report.error("analysis", f"bank {bank} written at edge {edge} before its run was read back")
        elif not data & 1:
            run["close_edge"] = edge
            self.bank_registers[bank][0x00] &= ~1

    def co_control(self, edge, data):
        if self.co_run is None and data & 1:
            masks = [CounterSettings.from_register(self.co_registers.get(0x02880 + 4 * counter, 0))
                     for counter in range(16)]
            self.co_run = {"open_edge": edge, "masks": masks, "window": self.co_registers.get(0x02804, 0) & 0xFFFF}
        elif self.co_run is not None and "close_edge" not in self.co_run and not data & 1:
            self.co_run["close_edge"] = edge

    # Read-back blocks
    def context_block(self, index, reads, read_edge):
        values = {address & 0xFF: data for _, _, address, data, _ in reads}
        run = self.context_run[index]
        done = self.context_done[index]
        if run is None and done is None:
            # Nothing ran since the soft reset: every register reads 0
            for offset, value in values.items():
                self.compare(f"context {index} register 0x{offset:02x} after the soft reset", value, 0)
            return
        if run is not None:
            self.context_done[index] = run
            self.context_run[index] = None
            done = run
            self.sequence[index] += 1
            self.finish_context(index, run, values, read_edge)
        result = done["result"]
        registers = result.registers(self.sequence[index])
        status = 0x2 | (result.limit << 2) | (result.host << 3) | (int(result.lost > 0) << 4) | \
            (int(result.overrange > 0) << 5)
        expected = {0x30: status, 0x34: result.count, 0x38: 0, 0x3C: min(result.overrange, 0xFFFFFFFF)}
        expected.update(registers)
        for offset in sorted(values):
            if offset in expected:
                self.compare(f"context {index} ({measure.MODE_NAMES[done['settings'].mode]}) register "
                             f"0x{offset:02x}", values[offset], expected[offset])

    def finish_context(self, index, run, values, read_edge):
        start = values.get(0x74, 0) | (values.get(0x78, 0) << 32)
        end = values.get(0x7C, 0) | (values.get(0x80, 0) << 32)
        settings = run["settings"]
        self.in_range("context start", start, run["start_edge"] - HORIZON_BACK, run["start_edge"] + FORWARD_MAX,
                      measure.START_LEAD_CLOCKS * PERIOD)
        host = bool(values.get(0x40, 0) >> 3 & 1)
        if host:
            if run["stop_edge"] is None:
                self.report.error("analysis", f"context {index}: the run ended by the host without a STOP write")
            elif end == start and not time_before(start, self.horizon(run["stop_edge"] + FORWARD_MAX)):
                # A STOP before the start time has passed ends the run at its start time
                self.early_stops += 1
            else:
                self.in_range("context host stop", end, run["stop_edge"] - HORIZON_BACK,
                              run["stop_edge"] + FORWARD_MAX, 0)
            result = measure.run_context(self.window(start, end), settings, start, end)
        else:
            # The run ended before DONE was read, so no event past that clock's horizon counts
            latest = (self.horizon(read_edge) + 64 * PERIOD) & TIME_MASK
            result = measure.run_context(self.window(start, latest), settings, start, None)
            if result.limit and run["stop_edge"] is not None:
                latest = self.horizon(run["stop_edge"] + FORWARD_MAX)
                if (result.end - start) & TIME_MASK > (latest - start) & TIME_MASK:
                    self.report.error("analysis", f"context {index}: the run reaches N after the latest horizon of "
                                      "its STOP, so it should have ended by the host")
        if not result.limit and not result.host:
            self.report.error("analysis", f"context {index}: the model's run never ends (start 0x{start:x})")
        run["result"] = result
        self.results.extend(result.results)
        self.modes_run.add((index, settings.mode))
        if result.count:
            self.contexts_with_results.add(index)
        for case, count in result.cases.items():
            self.cases[case] += count
        self.limit_one += int(result.limit and settings.count_limit == 1)
        self.default_periods += int(settings.mode == measure.FREQUENCY and settings.periods == 0 and result.count > 0)
        self.host_runs += result.host
        self.overrange += result.overrange
        self.report.note(f"analysis: context {index} {measure.MODE_NAMES[settings.mode]} from edge "
                         f"{run['start_edge']}: {result.count} results, {result.overrange} out of range, "
                         f"ended by {'the limit' if result.limit else 'the host'}")

    def bank_block(self, bank, first, last, reads):
        values = {address: data for _, _, address, data, _ in reads}
        run = self.bank_run[bank]
        base = HST_BASE + 0x100 * bank
        if run is not None and "close_edge" in run and bank in self.lossy:
            self.lossy_block(bank, run, first, last, values)
            return
        if run is not None and "close_edge" in run:
            opened = values.get(base + 0x18, 0) | (values.get(base + 0x1C, 0) << 32)
            closed = values.get(base + 0x20, 0) | (values.get(base + 0x24, 0) << 32)
            self.in_range("bank OPEN", opened, run["open_edge"] + FORWARD_MIN, run["open_edge"] + FORWARD_MAX,
                          histogram.INTERVAL_LEAD)
            self.in_range("bank CLOSE", closed, run["close_edge"] + FORWARD_MIN, run["close_edge"] + FORWARD_MAX,
                          histogram.INTERVAL_LEAD)
            stops = [event for kind, event in histogram.bank_order(
                histogram.interval_events(self.window(opened, closed), opened, closed), run["settings"], opened)
                if kind == "stop"]
            if self.test in BUFFERED_TESTS:
                self.buffered_bank(bank, self.window(opened, closed), run["settings"], opened, closed)
            else:
                histogram.run_bank(self.window(opened, closed), run["settings"], opened, closed, self.bank_bins[bank],
                                   self.bank_counters[bank])
            run["opened"], run["closed"] = opened, closed
            self.bank_run[bank] = None
            self.bank_done[bank] = run
            if stops:
                self.stops_binned += len(stops)
                first_time, last_time = stops[0].time, stops[-1].time
                span = ((last_time - first_time) & TIME_MASK) / PERIOD
                self.report.note(f"analysis: bank {bank} binned {len(stops)} stops over {span:.0f} clocks, "
                                 f"{len(stops) / max(span, 1):.3f} per clock")
                self.intake.append((run["open_edge"], len(stops) / max(span, 1)))
            counters = self.bank_counters[bank]
            self.report.note(f"analysis: bank {bank}: " + ", ".join(
                f"{name} {getattr(counters, name)}" for name in COUNTER_NAMES))
            for name in COUNTER_NAMES:
                self.bank_results[name] += getattr(counters, name)
            if counters.hits:
                self.banks_with_hits.add(bank)
            if counters.hits > 1000 and len(self.bank_bins[bank]) == 1:
                self.single_bin_stops = max(self.single_bin_stops, counters.hits)
        done = self.bank_done[bank]
        counters = self.bank_counters[bank]
        expected = {base + 0x00: self.bank_registers[bank][0x00], base + 0x10: 0}
        if done is not None:
            expected[base + 0x18] = done["opened"] & 0xFFFFFFFF
            expected[base + 0x1C] = done["opened"] >> 32
            expected[base + 0x20] = done["closed"] & 0xFFFFFFFF
            expected[base + 0x24] = done["closed"] >> 32
        else:
            for offset in (0x18, 0x1C, 0x20, 0x24):
                expected[base + offset] = 0
        for number, name in enumerate(COUNTER_NAMES):
            value = getattr(counters, name)
            expected[base + 0x28 + 8 * number] = value & 0xFFFFFFFF
            expected[base + 0x2C + 8 * number] = value >> 32
        for index in range(first, last + 1):
            expected[BIN_BASE + 0x10000 * bank + 4 * index] = self.bank_bins[bank].get(index, 0)
        for address in sorted(values):
            if address in expected:
                self.compare(f"bank {bank} address 0x{address:05x}", values[address], expected[address])
        outside = sum(count for index, count in self.bank_bins[bank].items() if not first <= index <= last)
        if outside and self.test in WHOLE_READ_TESTS:
            self.report.error("analysis", f"bank {bank}: {outside} hits in bins not read back")
        elif outside:
            self.report.note(f"analysis: bank {bank}: {outside} hits in bins not read back")

    def buffered_bank(self, bank, events, settings, opened, closed):
        """One run interval of a bank with its buffers: the stops that find their buffer full and the starts that
        find theirs full, from the clocks in which the events reach the unit and the binning rate of one stop per
        clock. An event that fits or not depending on timing the specification leaves open is an error of the
        stimulus."""
        order = histogram.bank_order(histogram.interval_events(events, opened, closed), settings, opened)
        arrival = {event.order: self.arrival[event.order] for _, event in order}
        lost = set()
        for _ in range(4):
            results = self.bank_results_with(order, settings, lost)
            earliest, latest = {}, {}
            early = late = None
            early_hit = None
            for (kind, event), result in zip(order, results):
                early = max(arrival[event.order], early if early is not None else arrival[event.order])
                if result == "hits" and early_hit is not None:
                    early = max(early, early_hit + 1)
                if result == "hits":
                    early_hit = early
                late = max(arrival[event.order] + DECIDE_LATEST, late + 1 if late is not None else 0)
                earliest[event.order] = max(earliest.get(event.order, early), early)
                latest[event.order] = max(latest.get(event.order, late), late)
            found, limits, doubtful = self.buffer_losses(order, settings, arrival, earliest, latest)
            if found == lost:
                break
            lost = found
        else:
            self.report.error("analysis", f"bank {bank}: the buffer losses do not settle")
        for text in doubtful:
            self.report.error("analysis", f"bank {bank}: {text}")
        results = self.bank_results_with(order, settings, lost)
        counters = self.bank_counters[bank]
        bins = self.bank_bins[bank]
        start = None
        for (kind, event), result in zip(order, results):
            if kind == "start":
                if event.order not in lost:
                    start = event
                continue
            index = None
            if result == "hits":
                index = histogram.bin_of(start.time, event.time, settings.offset, settings.shift)[1]
                if bins.get(index, 0) == histogram.BIN_MAX:
                    result = "saturated"
            if result == "hits":
                bins[index] = bins.get(index, 0) + 1
                if index == 0:
                    self.pairing["a hit in bin 0"] += 1
                if index == histogram.BINS - 1:
                    self.pairing["a hit in the last bin"] += 1
            counters.add(result)
            if result == "no_start":
                self.pairing["a stop with no start"] += 1
            if result in ("underflow", "overflow"):
                self.pairing[f"a stop in {result}"] += 1
            if result not in ("hits", "underflow", "overflow"):
                continue
            difference = (event.time - start.time) & TIME_MASK
            if difference == 0 and event.channel != start.channel:
                self.pairing["a stop at the time of its start"] += 1
            if settings.is_start(event):
                self.pairing["an edge binned and then taken as the start"] += 1
            if 0 < difference < 64:
                self.pairing["a stop just after its start"] += 1
            if (event.time ^ start.time) >> 29 and difference < 1 << 26:
                self.pairing["a pair across a multiple of 2^29 LSB"] += 1
            if abs(difference - (1 << 24)) < 128:
                self.pairing["a difference within 128 LSB of 2^24"] += 1
        # Stops a little before a later start, so binned against the one before it
        stops = [event for kind, event in order if kind == "stop"]
        starts = sorted(event.time for kind, event in order if kind == "start")
        for event in stops:
            position = bisect.bisect_right(starts, event.time)
            if position < len(starts) and 0 < (starts[position] - event.time) & TIME_MASK < 64:
                self.pairing["a stop just before a start"] += 1
        for name, count in limits.items():
            self.pairing[name] += count
        self.pairing["lost stops"] += counters.lost
        self.report.note(f"analysis: bank {bank} buffers: {len(lost)} events found a full buffer, "
                         + ", ".join(f"{name} {count}" for name, count in sorted(limits.items())))

    @staticmethod
    def bank_results_with(order, settings, lost):
        """The result of every item of the decision order with the given events lost: a start that found its
        buffer full leaves every stop binned against the start kept before it in LOST."""
        results = []
        start = None
        tainted = False
        for kind, event in order:
            if kind == "start":
                if event.order in lost:
                    tainted = True
                else:
                    start, tainted = event.time, False
                results.append("start")
                continue
            if event.order in lost or tainted:
                results.append("lost")
            elif start is None:
                results.append("no_start")
            else:
                results.append(histogram.bin_of(start, event.time, settings.offset, settings.shift)[0])
        return results

    @staticmethod
    def buffer_losses(order, settings, arrival, earliest, latest):
        """Events that find their buffer full, in the order they reach the unit."""
        entries = {}
        for _, event in order:
            entries[event.order] = event
        lost = set()
        kept = defaultdict(list)
        limits = defaultdict(int)
        doubtful = []
        for number in sorted(entries, key=lambda number: (arrival[number], number)):
            event = entries[number]
            start_channel = event.channel == settings.start_channel
            buffer = "start" if start_channel else event.channel
            size = START_BUFFER if start_channel else STOP_BUFFER
            here = arrival[number]
            surely = sum(1 for other in kept[buffer] if earliest[other] > here + BUFFER_MARGIN)
            maybe = sum(1 for other in kept[buffer] if latest[other] >= here - BUFFER_MARGIN)
            if maybe < size:
                kept[buffer].append(number)
                if surely == size - 1:
                    limits[f"{'start' if start_channel else 'stop'} buffer filled to {size}"] += 1
            elif surely >= size:
                lost.add(number)
                limits[f"{'start' if start_channel else 'stop'} past a full buffer"] += 1
            else:
                doubtful.append(f"the event of channel {event.channel} at 0x{event.time:x} finds {surely} to {maybe} "
                                f"of {size} entries in its buffer, so whether it is lost is not decided")
                kept[buffer].append(number)
        return lost, limits, doubtful

    def lossy_block(self, bank, run, first, last, values):
        """A run beyond the binning rate: OPEN and CLOSE exact, LOST above 0, and the counters add up
        to the stops of the interval; the bins read must hold every hit."""
        base = HST_BASE + 0x100 * bank
        opened = values.get(base + 0x18, 0) | (values.get(base + 0x1C, 0) << 32)
        closed = values.get(base + 0x20, 0) | (values.get(base + 0x24, 0) << 32)
        self.in_range("bank OPEN", opened, run["open_edge"] + FORWARD_MIN, run["open_edge"] + FORWARD_MAX,
                      histogram.INTERVAL_LEAD)
        self.in_range("bank CLOSE", closed, run["close_edge"] + FORWARD_MIN, run["close_edge"] + FORWARD_MAX,
                      histogram.INTERVAL_LEAD)
        model = BankCounters()
        histogram.run_bank(self.window(opened, closed), run["settings"], opened, closed, {}, model)
        observed = {name: values.get(base + 0x28 + 8 * number, 0) | (values.get(base + 0x2C + 8 * number, 0) << 32)
                    for number, name in enumerate(COUNTER_NAMES)}
        bins = sum(data for address, data in values.items()
                   if BIN_BASE + 0x10000 * bank <= address < BIN_BASE + 0x10000 * (bank + 1))
        self.compared += 3
        self.report.note(f"analysis: bank {bank} beyond the binning rate: {model.total()} stops in the interval, "
                         "read " + ", ".join(f"{name} {value}" for name, value in observed.items()))
        if sum(observed.values()) != model.total():
            self.report.error("analysis", f"bank {bank}: the counters add up to {sum(observed.values())}, "
                              f"the interval holds {model.total()} stops")
        if observed["lost"] == 0:
            self.report.error("analysis", f"bank {bank}: no stop lost beyond the binning rate")
        if bins != observed["hits"]:
            self.report.error("analysis", f"bank {bank}: bins {first} to {last} hold {bins} hits, HB_HITS reads "
                              f"{observed['hits']}")
        if observed["saturated"] != 0:
            self.report.error("analysis", f"bank {bank}: {observed['saturated']} saturated stops")
        for address, expected in ((base + 0x00, self.bank_registers[bank][0x00]), (base + 0x10, 0)):
            if address in values:
                self.compare(f"bank {bank} address 0x{address:05x}", values[address], expected)
        self.lost_stops += observed["lost"]
        self.bank_bins[bank] = {index: data for index, data in
                                ((((address - BIN_BASE) & 0xFFFF) >> 2, data) for address, data in values.items()
                                 if BIN_BASE + 0x10000 * bank <= address < BIN_BASE + 0x10000 * (bank + 1))
                                if data}
        self.bank_counters[bank] = BankCounters(**observed)
        run["opened"], run["closed"] = opened, closed
        self.bank_run[bank] = None
        self.bank_done[bank] = run
        self.lossy.discard(bank)

    def co_lossy_block(self, run, values):
        """An interval beyond the counters' rate, every counter on one channel of its own: an edge is either
        counted by its channel's counter or lost, so the counts and CO_LOST add up to the edges of the interval."""
        opened = values.get(0x02810, 0) | (values.get(0x02814, 0) << 32)
        closed = values.get(0x02818, 0) | (values.get(0x0281C, 0) << 32)
        self.in_range("coincidence OPEN", opened, run["open_edge"] + FORWARD_MIN, run["open_edge"] + FORWARD_MAX,
                      histogram.INTERVAL_LEAD)
        self.in_range("coincidence CLOSE", closed, run["close_edge"] + FORWARD_MIN, run["close_edge"] + FORWARD_MAX,
                      histogram.INTERVAL_LEAD)
        events = self.window(opened, closed)
        lost = values.get(0x02820, 0) | (values.get(0x02824, 0) << 32)
        missing = 0
        edges = 0
        for counter in range(16):
            mask = run["masks"][counter]
            if mask.mask != 1 << counter or not (mask.rising and mask.falling):
                self.report.error("analysis", f"lossy coincidence run: counter {counter} does not count both edges "
                                  "of its own channel alone")
                continue
            found = histogram.count_coincidences(events, mask, run["window"], opened, closed)
            observed = values.get(0x02900 + 8 * counter, 0) | (values.get(0x02904 + 8 * counter, 0) << 32)
            edges += found
            missing += found - observed
            self.compared += 1
            if observed > found:
                self.report.error("analysis", f"coincidence counter {counter}: {observed} counted, the interval "
                                  f"holds {found} edges of its channel")
            self.co_counts[counter] = observed
        self.compared += 1
        self.report.note(f"analysis: coincidences beyond their rate: {edges} edges in the interval, "
                         f"{edges - missing} counted, CO_LOST {lost}")
        if lost != missing:
            self.report.error("analysis", f"CO_LOST reads {lost}, the counters miss {missing} edges of the interval")
        if lost == 0:
            self.report.error("analysis", "no coincidence edge lost beyond the counters' rate")
        self.co_lost += lost
        run["opened"], run["closed"] = opened, closed
        self.co_run = None
        self.co_done = run
        self.co_lossy = False
        return lost

    def co_block(self, reads):
        values = {address: data for _, _, address, data, _ in reads}
        run = self.co_run
        lost = 0
        if run is not None and "close_edge" in run and self.co_lossy:
            lost = self.co_lossy_block(run, values)
        elif run is not None and "close_edge" in run:
            opened = values.get(0x02810, 0) | (values.get(0x02814, 0) << 32)
            closed = values.get(0x02818, 0) | (values.get(0x0281C, 0) << 32)
            self.in_range("coincidence OPEN", opened, run["open_edge"] + FORWARD_MIN, run["open_edge"] + FORWARD_MAX,
                          histogram.INTERVAL_LEAD)
            self.in_range("coincidence CLOSE", closed, run["close_edge"] + FORWARD_MIN,
                          run["close_edge"] + FORWARD_MAX, histogram.INTERVAL_LEAD)
            events = self.window(opened, closed)
            for counter in range(16):
                found = histogram.count_coincidences(events, run["masks"][counter], run["window"], opened, closed)
                self.co_counts[counter] = (self.co_counts[counter] + found) & histogram.COUNTER_MASK
                mask = run["masks"][counter]
                if mask.mask == 0xFFFF and mask.rising != mask.falling:
                    self.full_coincidences += found
            run["opened"], run["closed"] = opened, closed
            self.co_run = None
            self.co_done = run
            self.report.note(f"analysis: coincidences {self.co_counts} with window {run['window']}")
        expected = {0x02820: lost & 0xFFFFFFFF, 0x02824: lost >> 32}
        done = self.co_done
        if done is not None:
            expected.update({0x02810: done["opened"] & 0xFFFFFFFF, 0x02814: done["opened"] >> 32,
                             0x02818: done["closed"] & 0xFFFFFFFF, 0x0281C: done["closed"] >> 32})
        else:
            expected.update({0x02810: 0, 0x02814: 0, 0x02818: 0, 0x0281C: 0})
        for counter in range(16):
            expected[0x02900 + 8 * counter] = self.co_counts[counter] & 0xFFFFFFFF
            expected[0x02904 + 8 * counter] = self.co_counts[counter] >> 32
        for address in sorted(values):
            if address in expected:
                self.compare(f"coincidence address 0x{address:05x}", values[address], expected[address])


def replay(checker, items, report):
    """Feed the logged writes and notes to the checker in order, with the reads of each result block after its
    marker. Returns the number of blocks."""
    markers = 0
    position = 0
    while position < len(items):
        item = items[position]
        position += 1
        if item[0] == "W":
            checker.write(item[1], item[2], item[3])
            continue
        if item[0] == "X" and item[2] == "HST_LOSSY":
            checker.lossy.add(int(item[3][0]))
            continue
        if item[0] == "X" and item[2] == "HST_CLEARED":
            checker.bank_cleared(int(item[3][0]))
            continue
        if item[0] == "X" and item[2] == "CO_LOSSY":
            checker.co_lossy = True
            continue
        if item[0] != "X" or item[2] not in ("MSR_READ", "HST_READ", "CO_READ"):
            continue

        # The reads of a block follow its marker; the ring consumer's accesses come in between
        reads = []
        while position < len(items):
            following = items[position]
            if following[0] == "X" and following[2] in ("MSR_READ", "HST_READ", "CO_READ"):
                break
            if following[0] == "W" and (following[2] >= MSR_BASE or following[2] == REG_SOFT_RESET):
                break
            if following[0] == "R" and following[2] >= MSR_BASE:
                reads.append(following)
            elif following[0] == "W":
                checker.write(following[1], following[2], following[3])
            position += 1
        for read in reads:
            if read[4] != 0:
                report.error("analysis", f"read 0x{read[2]:05x} at edge {read[1]} answered {read[4]}")
        markers += 1
        if item[2] == "MSR_READ":
            checker.context_block(int(item[3][0]), reads, item[1])
        elif item[2] == "HST_READ":
            checker.bank_block(int(item[3][0]), int(item[3][1]), int(item[3][2]), reads)
        else:
            checker.co_block(reads)
    return markers


def check(run, events, settings, expected, report):
    checker = Checker(events, settings, expected, report)
    markers = replay(checker, read_log(run), report)
    if not markers:
        report.error("analysis", "the run read back no analysis result")
    # Histogram intake of the banks opened together
    if checker.intake:
        groups = defaultdict(float)
        for edge, rate in checker.intake:
            groups[edge // 200] += rate
        report.note(f"analysis: histogram intake up to {max(groups.values()):.3f} hits per clock across the banks")
    if checker.results:
        report.note(f"analysis: {len(checker.results)} accepted results from {min(checker.results)} to "
                    f"{max(checker.results)} (the 48-bit limits are {-(1 << 47)} and {(1 << 47) - 1})")
    coverage(checker, events.test, report)
    for kind, lags in sorted(checker.lags.items()):
        report.note(f"analysis: {kind} from the horizon {min(lags)} to {max(lags)} clocks after the write's handshake")
    report.note(f"analysis: {markers} result blocks, {checker.compared} values compared against the model")


def coverage(checker, test, report):
    """Fail a run that missed a case its test is written for."""
    missing = []
    if test == "analysis":
        modes = {(index, mode) for index in range(8) for mode in range(8)}
        if not modes <= checker.modes_run:
            missing.append(f"context modes {sorted(modes - checker.modes_run)}")
        for case in ("stop while disarmed", "stop while armed", "ready while armed", "start while disarmed",
                     "ready at the time of a stop", "start at the time of its ready", "pending start at the host stop",
                     "armed or started context at the host stop", "partial group at the host stop",
                     "open gate at the host stop"):
            if not checker.cases.get(case):
                missing.append(f"context event: {case}")
        if not checker.default_periods:
            missing.append("FREQUENCY result with CTX_PERIODS = 0")
        if not checker.early_stops:
            missing.append("a STOP before the run's start time")
        if not checker.limit_one:
            missing.append("a run ended at N = 1")
        if not checker.host_runs:
            missing.append("a run ended by the host")
        if measure.RESULT_MAX not in checker.results:
            missing.append(f"the result {measure.RESULT_MAX}")
        if measure.RESULT_MIN + 1 not in checker.results:
            missing.append(f"the result {measure.RESULT_MIN + 1}, the lowest a raw result reaches")
        if not checker.overrange:
            missing.append("a result out of range")
        if not checker.full_coincidences:
            missing.append("a coincidence of all sixteen channels on one polarity")
        report.note(f"analysis: context cases {dict(sorted(checker.cases.items()))}, "
                    f"{checker.limit_one} runs ended at N = 1, {checker.host_runs} by the host, "
                    f"{checker.early_stops} before their start time, "
                    f"{checker.overrange} results out of range, {checker.full_coincidences} sixteen-channel "
                    "coincidences")
    if test == "histogram":
        for name in ("underflow", "overflow"):
            if not checker.bank_results[name]:
                missing.append(f"a stop counted in {name}")
        if not checker.single_bin_stops:
            missing.append("a bank with every hit in one bin")
        if not checker.lost_stops:
            missing.append("a lost stop")
        report.note(f"analysis: {checker.single_bin_stops} hits on a single bin, {checker.lost_stops} stops lost "
                    "beyond the binning rate")
    if test == "stream-analysis":
        for index in sorted(set(range(8)) - checker.contexts_with_results):
            missing.append(f"result on context {index}")
        for bank in sorted(set(range(4)) - checker.banks_with_hits):
            missing.append(f"hit in bank {bank}")
        if not all(checker.co_counts):
            missing.append("count on every coincidence counter")
    if test == "errors-analysis":
        if checker.host_runs < 8:
            missing.append("eight runs ended by the host")
        if not checker.early_stops:
            missing.append("a STOP before the run's start time")
        if not checker.co_lost:
            missing.append("a coincidence edge lost at a full buffer")
        report.note(f"analysis: {checker.host_runs} runs ended by the host, {checker.early_stops} before their "
                    f"start time, {checker.co_lost} coincidence edges lost")
    if test == "hst-pairing":
        for case in ("a stop with no start", "a stop at the time of its start", "a stop just before a start",
                     "a stop just after its start", "an edge binned and then taken as the start",
                     "a stop in underflow", "a stop in overflow", "a hit in bin 0", "a hit in the last bin",
                     "a pair across a multiple of 2^29 LSB", "a difference within 128 LSB of 2^24",
                     f"start buffer filled to {START_BUFFER}", f"stop buffer filled to {STOP_BUFFER}",
                     "start past a full buffer", "stop past a full buffer"):
            if not checker.pairing.get(case):
                missing.append(case)
        for bank in sorted(set(range(4)) - checker.banks_with_hits):
            missing.append(f"hit in bank {bank}")
        if not checker.co_counts[0]:
            missing.append("coincidence of all sixteen channels in window 0")
        report.note("analysis: pairing cases " + ", ".join(f"{name} {count}" for name, count in
                                                          sorted(checker.pairing.items())))
    for case in missing:
        report.error("coverage", f"{test}: the run has no {case}")

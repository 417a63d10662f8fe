"""Histogram banks and coincidence counters."""

from dataclasses import dataclass, field

from .records import TIME_MASK, time_before

BINS = 16384
BIN_MAX = (1 << 32) - 1
COUNTER_MASK = (1 << 48) - 1
CHANNELS = 16
# Lead of OPEN and CLOSE over the horizon of the request clock
INTERVAL_LEAD = 32768


@dataclass(frozen=True)
class BusEvent:
    """One tag on the analysis bus; order is its position in bus order (clock, then lane)."""

    time: int
    channel: int
    falling: int
    order: int = 0


def in_interval(time, opened, closed):
    """OPEN <= time < CLOSE on the 58-bit circle."""
    return not time_before(time, opened) and time_before(time, closed)


def relative(time, reference):
    """Distance of a time after a reference, for sorting times that lie within 2^57 of it."""
    return (time - reference) & TIME_MASK


def interval_events(events, opened, closed):
    return [event for event in events if in_interval(event.time, opened, closed)]


@dataclass
class BankSettings:
    start_channel: int = 0
    start_falling: int = 0
    stop_mask: int = 0
    stop_rising: int = 0
    stop_falling: int = 0
    shift: int = 0
    offset: int = 0

    @classmethod
    def from_registers(cls, control, stop_mask, offset):
        return cls(start_channel=(control >> 4) & 0xF, start_falling=(control >> 1) & 1,
                   stop_mask=stop_mask & 0xFFFF, stop_rising=(control >> 2) & 1,
                   stop_falling=(control >> 3) & 1, shift=(control >> 8) & 0x3F, offset=offset & 0xFFFFFFFF)

    def is_start(self, event):
        return event.channel == self.start_channel and event.falling == self.start_falling

    def is_stop(self, event):
        if not (self.stop_mask >> event.channel) & 1:
            return False
        return bool(self.stop_falling if event.falling else self.stop_rising)


@dataclass
class BankCounters:
    hits: int = 0
    underflow: int = 0
    overflow: int = 0
    saturated: int = 0
    lost: int = 0
    no_start: int = 0

    def add(self, name):
        setattr(self, name, (getattr(self, name) + 1) & COUNTER_MASK)

    def total(self):
        return self.hits + self.underflow + self.overflow + self.saturated + self.lost + self.no_start


def bin_of(start, stop, offset, shift, bins=BINS):
    """Result name and bin of one stop against its start."""
    difference = (stop - start) & TIME_MASK
    excess = difference - offset
    if excess < 0:
        return "underflow", None
    index = excess >> shift
    if index >= bins:
        return "overflow", None
    return "hits", index


def bank_order(events, settings, reference):
    """The bank's starts and stops in decision order, as (kind, event) pairs.

    Equal times put the start channel's events first, in bus order, and an edge that is both
    a stop and a start is a stop first.
    """
    keyed = []
    for event in events:
        start_channel = event.channel == settings.start_channel
        group = 0 if start_channel else 1
        base = (relative(event.time, reference), group, event.order)
        if settings.is_stop(event):
            keyed.append((base + (0,), "stop", event))
        if settings.is_start(event):
            keyed.append((base + (1,), "start", event))
    keyed.sort(key=lambda item: item[0])
    return [(kind, event) for _, kind, event in keyed]


def run_bank(events, settings, opened, closed, bins=None, counters=None, bin_count=BINS):
    """Bin the stops of one run interval; bins (dict index -> count) and counters carry over."""
    bins = {} if bins is None else bins
    counters = BankCounters() if counters is None else counters
    start = None
    for kind, event in bank_order(interval_events(events, opened, closed), settings, opened):
        if kind == "start":
            start = event.time
            continue
        if start is None:
            counters.add("no_start")
            continue
        result, index = bin_of(start, event.time, settings.offset, settings.shift, bin_count)
        if result == "hits" and bins.get(index, 0) == BIN_MAX:
            result = "saturated"
        if result == "hits":
            bins[index] = bins.get(index, 0) + 1
        counters.add(result)
    return bins, counters


@dataclass
class CounterSettings:
    mask: int = 0
    rising: int = 0
    falling: int = 0

    @classmethod
    def from_register(cls, value):
        return cls(mask=value & 0xFFFF, rising=(value >> 16) & 1, falling=(value >> 17) & 1)

    def takes(self, event):
        if not (self.mask >> event.channel) & 1:
            return False
        return bool(self.falling if event.falling else self.rising)


def coincidence_order(events, reference):
    return sorted(events, key=lambda event: (relative(event.time, reference), event.channel, event.order))


def count_coincidences(events, settings, window, opened, closed):
    """Coincidences of one counter over one run interval."""
    channels = [channel for channel in range(CHANNELS) if (settings.mask >> channel) & 1]
    if not channels:
        return 0
    count = 0
    latest = {}
    for event in coincidence_order(interval_events(events, opened, closed), opened):
        if not settings.takes(event):
            continue
        latest[event.channel] = event.time
        earliest = (event.time - window) & TIME_MASK
        if all(channel in latest and not time_before(latest[channel], earliest) for channel in channels):
            count += 1
            latest = {}
    return count & COUNTER_MASK


@dataclass
class Histograms:
    """Register-level model of the unit: banks, coincidence counters and their intervals."""

    banks: int = 4
    bins: int = BINS
    lead: int = INTERVAL_LEAD
    bank_control: list = field(default_factory=list)
    bank_mask: list = field(default_factory=list)
    bank_offset: list = field(default_factory=list)
    bank_bins: list = field(default_factory=list)
    bank_counters: list = field(default_factory=list)
    bank_open: list = field(default_factory=list)
    bank_close: list = field(default_factory=list)
    bank_settings: list = field(default_factory=list)
    co_control: int = 0
    co_window: int = 0
    co_masks: list = field(default_factory=list)
    co_counts: list = field(default_factory=list)
    co_open: int = 0
    co_close: int = 0

    def __post_init__(self):
        self.reset()

    def reset(self):
        self.bank_control = [0] * self.banks
        self.bank_mask = [0] * self.banks
        self.bank_offset = [0] * self.banks
        self.co_window = 0
        self.co_masks = [0] * CHANNELS
        self.soft_reset()

    def soft_reset(self):
        """Analysis soft reset: intervals closed, counters and bins zero, settings kept."""
        self.bank_control = [control & ~1 for control in self.bank_control]
        self.bank_bins = [{} for _ in range(self.banks)]
        self.bank_counters = [BankCounters() for _ in range(self.banks)]
        self.bank_open = [0] * self.banks
        self.bank_close = [0] * self.banks
        self.bank_settings = [None] * self.banks
        self.co_control = 0
        self.co_counts = [0] * CHANNELS
        self.co_open = 0
        self.co_close = 0
        self.co_settings = None

    def clear_bank(self, bank):
        self.bank_bins[bank] = {}
        self.bank_counters[bank] = BankCounters()
        self.bank_open[bank] = 0
        self.bank_close[bank] = 0

    def clear_counters(self):
        self.co_counts = [0] * CHANNELS
        self.co_open = 0
        self.co_close = 0

    def open_bank(self, bank, horizon):
        self.bank_open[bank] = (horizon + self.lead) & TIME_MASK
        self.bank_settings[bank] = BankSettings.from_registers(self.bank_control[bank], self.bank_mask[bank],
                                                               self.bank_offset[bank])

    def close_bank(self, bank, horizon, events):
        self.bank_close[bank] = (horizon + self.lead) & TIME_MASK
        run_bank(events, self.bank_settings[bank], self.bank_open[bank], self.bank_close[bank],
                 self.bank_bins[bank], self.bank_counters[bank], self.bins)

    def open_counters(self, horizon):
        self.co_open = (horizon + self.lead) & TIME_MASK
        self.co_settings = ([CounterSettings.from_register(mask) for mask in self.co_masks], self.co_window)

    def close_counters(self, horizon, events):
        self.co_close = (horizon + self.lead) & TIME_MASK
        masks, window = self.co_settings
        for counter in range(CHANNELS):
            found = count_coincidences(events, masks[counter], window, self.co_open, self.co_close)
            self.co_counts[counter] = (self.co_counts[counter] + found) & COUNTER_MASK

"""Heralded filters."""

from dataclasses import dataclass, field

from . import records
from .records import TIME_MASK

FILTER_BASE = 0x00C00
FILTER_STRIDE = 0x20
FILTERS_MAX = 7
HF_CTRL = 0x00
HF_HERALD_MASK = 0x04
HF_FILTERED_MASK = 0x08
HF_WIDTH = 0x0C
HF_HERALDS_LO = 0x10
HF_HERALDS_HI = 0x14
HF_DROPPED_LO = 0x18
HF_DROPPED_HI = 0x1C
CTRL_ENABLE = 1 << 0
CTRL_WINDOW = 1 << 1
CTRL_FIRST = 1 << 2
CTRL_MASK = CTRL_ENABLE | CTRL_WINDOW | CTRL_FIRST
WIDTH_MASK = (1 << 32) - 1
WORD_MASK = (1 << 32) - 1
COUNTER_MASK = (1 << 48) - 1
BUILD_FILTERS_MASK = 0x7
RESPONSE_OKAY = 0
RESPONSE_SLVERR = 2

ROLLOVER_TIME = 0
TAG = "tag"
TAGLESS = "tagless"
MARKER = "marker"


def build_filters(build_id):
    """HFL_FILTERS from a BUILD_ID value."""
    return build_id & BUILD_FILTERS_MASK


def in_filter_range(address):
    """True for an address in the blocks of the largest build, mapped or not."""
    return FILTER_BASE <= address < FILTER_BASE + FILTER_STRIDE * FILTERS_MAX


@dataclass(frozen=True)
class FilterSettings:
    """The pending set of one filter."""

    enable: int = 0
    window: int = 0
    first: int = 0
    herald_mask: int = 0
    filtered_mask: int = 0
    width: int = 0

    @classmethod
    def from_registers(cls, ctrl, herald_mask, filtered_mask, width, channels=16):
        channel_mask = (1 << channels) - 1
        return cls(enable=ctrl & 1, window=(ctrl >> 1) & 1, first=(ctrl >> 2) & 1,
                   herald_mask=herald_mask & channel_mask, filtered_mask=filtered_mask & channel_mask,
                   width=width & WIDTH_MASK)

    def herald_channel(self, channel):
        return bool(self.herald_mask >> channel & 1)

    def filtered_channel(self, channel):
        # A channel in both masks heralds
        return bool(self.filtered_mask >> channel & 1) and not self.herald_channel(channel)


@dataclass
class FilterState:
    open: bool = False
    herald_time: int = 0
    crossed: bool = False
    armed: bool = False


@dataclass
class FilterCounters:
    heralds: int = 0
    dropped: int = 0

    def add(self, name):
        setattr(self, name, (getattr(self, name) + 1) & COUNTER_MASK)


@dataclass
class Decision:
    """Outcome of one record: written or not, and the filters that dropped it or took it as a herald."""

    written: bool
    dropped_by: tuple = ()
    heralded_by: tuple = ()


class HeraldFilters:
    """The filters of one build, taking records from the merge one at a time in stream order."""

    def __init__(self, count, channels=16):
        if not 0 <= count <= FILTERS_MAX:
            raise ValueError(f"{count} filters, the build has at most {FILTERS_MAX}")
        self.count = count
        self.channels = channels
        self.reset()

    # Settings and resets

    def reset(self):
        """rst_n: every setting, state and counter."""
        self.settings = [FilterSettings() for _ in range(self.count)]
        self.state = [FilterState() for _ in range(self.count)]
        self.counters = [FilterCounters() for _ in range(self.count)]

    def restart(self, number):
        self.state[number] = FilterState()

    def apply(self, pending):
        """Take the pending set of every filter, between two records."""
        pending = list(pending)
        if len(pending) != self.count:
            raise ValueError(f"{len(pending)} pending filter settings for {self.count} filters")
        for number, new in enumerate(pending):
            # A disabled filter keeps no state, and any change starts an enabled one again
            if not new.enable or new != self.settings[number]:
                self.restart(number)
            self.settings[number] = new

    def load(self):
        """Accepted counter load."""
        for number in range(self.count):
            self.restart(number)

    def dma_reset(self):
        """DMA soft reset; the caller discards the records inside the filters with their counts."""
        for number in range(self.count):
            self.restart(number)
            self.counters[number] = FilterCounters()

    def channel_reset(self):
        """Channel soft reset: records inside the filters, state and counters are kept."""

    @property
    def active(self):
        return any(settings.enable for settings in self.settings)

    # Records

    def step(self, kind, channel=None, time=0):
        """Close, decide and update every enabled filter for one record; say whether it is written."""
        if kind == MARKER:
            time = ROLLOVER_TIME
        elif kind not in (TAG, TAGLESS):
            raise ValueError(f"the filters take no record of kind {kind}")
        time &= TIME_MASK
        dropped_by = []
        heralded_by = []
        for number in range(self.count):
            settings = self.settings[number]
            state = self.state[number]
            if not settings.enable:
                continue

            # Close
            if state.open:
                if state.crossed:
                    distance = time + TIME_MASK + 1 - state.herald_time
                else:
                    distance = (time - state.herald_time) & TIME_MASK
                if kind == MARKER and state.crossed:
                    state.open = False
                elif distance >= settings.width:
                    state.open = False
                elif kind == MARKER:
                    state.crossed = True
            if kind != TAG:
                continue

            # Decide and update
            if settings.filtered_channel(channel):
                passes = (state.open or not settings.window) and (state.armed or not settings.first)
                if passes:
                    state.armed = False
                else:
                    dropped_by.append(number)
            elif settings.herald_channel(channel):
                state.herald_time = time
                state.open = True
                state.armed = True
                state.crossed = False
                heralded_by.append(number)
                self.counters[number].add("heralds")

        written = not dropped_by or bool(heralded_by)
        if not written:
            for number in dropped_by:
                self.counters[number].add("dropped")
        return Decision(written=written, dropped_by=tuple(dropped_by), heralded_by=tuple(heralded_by))

    def take(self, entry):
        """One merged entry, as stream.stream_records takes it, or a rollover marker as {"record": ...}.

        Gives the entry to write, a tagless loss entry in place of a dropped flagged tag, or None.
        """
        fields = records.decode(entry["record"])
        if fields["type"] == "rollover":
            self.step(MARKER)
            return entry
        if fields["type"] != "tag":
            raise ValueError(f"the filters take no {fields['type']} record")
        channel = entry.get("channel", fields["channel"])
        kind = TAGLESS if entry.get("tagless") else TAG
        if self.step(kind, channel, fields["time"]).written:
            return entry
        if entry.get("loss"):
            return dict(entry, tagless=1)
        return None

    def run(self, entries):
        """Entries in stream order to the entries that go on to the stream writer."""
        out = []
        for entry in entries:
            kept = self.take(entry)
            if kept is not None:
                out.append(kept)
        return out


@dataclass
class FilterShadow:
    ctrl: int = 0
    herald_mask: int = 0
    filtered_mask: int = 0
    width: int = 0


@dataclass
class FilterRegisters:
    """The filter register blocks as the host sees them, shadows and counter reads."""

    count: int
    channels: int = 16
    shadows: list = field(default_factory=list)

    def __post_init__(self):
        self.reset()

    def reset(self):
        self.shadows = [FilterShadow() for _ in range(self.count)]

    def locate(self, address):
        """(filter, offset) of a mapped address, else None."""
        if address & 3:
            raise ValueError(f"unaligned register address 0x{address:05x} is not modelled")
        if not FILTER_BASE <= address < FILTER_BASE + FILTER_STRIDE * self.count:
            return None
        return (address - FILTER_BASE) // FILTER_STRIDE, (address - FILTER_BASE) % FILTER_STRIDE

    def write(self, address, data, strobe=0xF):
        """Give the response; only a mapped shadow register changes."""
        place = self.locate(address)
        if place is None:
            return RESPONSE_SLVERR
        number, offset = place
        names = {HF_CTRL: "ctrl", HF_HERALD_MASK: "herald_mask", HF_FILTERED_MASK: "filtered_mask",
                 HF_WIDTH: "width"}
        if offset not in names:
            return RESPONSE_OKAY
        shadow = self.shadows[number]
        old = getattr(shadow, names[offset])
        byte_mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                byte_mask |= 0xFF << (8 * byte)
        value = (old & ~byte_mask | data & byte_mask) & WORD_MASK
        field_mask = {HF_CTRL: CTRL_MASK, HF_WIDTH: WIDTH_MASK}.get(offset, (1 << self.channels) - 1)
        setattr(shadow, names[offset], value & field_mask)
        return RESPONSE_OKAY

    def read(self, address, counters):
        """(response, data, high word for the snapshot register or None) with the filters' counters."""
        place = self.locate(address)
        if place is None:
            return RESPONSE_SLVERR, 0, None
        number, offset = place
        shadow = self.shadows[number]
        values = {HF_CTRL: shadow.ctrl, HF_HERALD_MASK: shadow.herald_mask,
                  HF_FILTERED_MASK: shadow.filtered_mask, HF_WIDTH: shadow.width}
        if offset in values:
            return RESPONSE_OKAY, values[offset], None
        counter = counters[number].heralds if offset in (HF_HERALDS_LO, HF_HERALDS_HI) else counters[number].dropped
        if offset in (HF_HERALDS_LO, HF_DROPPED_LO):
            return RESPONSE_OKAY, counter & WORD_MASK, counter >> 32
        # A high word reads the shared snapshot, which the caller keeps
        return RESPONSE_OKAY, None, None

    def pending(self):
        return [FilterSettings.from_registers(shadow.ctrl, shadow.herald_mask, shadow.filtered_mask, shadow.width,
                                              self.channels) for shadow in self.shadows]


"""Channel filters, queue and loss reporting."""

from collections import deque
from dataclasses import dataclass, field, replace

from .records import LOSS_COUNT_MAX, time_before

COUNTER_MASK = (1 << 48) - 1


@dataclass
class Tag:
    channel: int
    falling: int
    time: int
    cycle: int
    missing: int = 0


@dataclass(frozen=True)
class Settings:
    """The pending set of one channel as an apply token carries it."""

    enable: int = 0
    stream: int = 0
    rising: int = 1
    falling: int = 1
    gate_enable: int = 0
    gate_level: int = 0
    gate: int = 0
    dead_time: int = 0
    divider: int = 0

    @classmethod
    def from_registers(cls, ctrl, dead_time=0, divider=0):
        return cls(enable=ctrl & 1, stream=(ctrl >> 1) & 1, rising=(ctrl >> 2) & 1, falling=(ctrl >> 3) & 1,
                   gate_enable=(ctrl >> 4) & 1, gate_level=(ctrl >> 5) & 1, gate=(ctrl >> 8) & 0xF,
                   dead_time=dead_time & 0xFFFF, divider=divider & 0xFFFF)


@dataclass
class Counters:
    accepted: int = 0
    filtered: int = 0
    lost: int = 0
    miss: int = 0
    missing: int = 0

    def add(self, name, amount=1):
        setattr(self, name, (getattr(self, name) + amount) & COUNTER_MASK)


def in_order(tags):
    """Per-channel order: a tag before the previous one takes the previous time."""
    ordered = []
    for tag in tags:
        if ordered and time_before(tag.time, ordered[-1].time):
            tag = replace(tag, time=ordered[-1].time)
        ordered.append(tag)
    return ordered


class Timeline:
    """Settings of one channel by filter-stage clock: the token reaches the filters at that clock."""

    def __init__(self, changes):
        self.changes = sorted(changes, key=lambda change: change[0])

    def at(self, cycle):
        current = Settings()
        for start, settings in self.changes:
            if start > cycle:
                break
            current = settings
        return current

    def divider_restarts(self):
        """Clocks at which an apply changed the divider."""
        restarts, previous = [], Settings().divider
        for start, settings in self.changes:
            if settings.divider != previous:
                restarts.append(start)
            previous = settings.divider
        return restarts


def gate_levels(tags_by_channel, resets=()):
    """Gate level of each channel as a function of the clock, from its accepted edges."""
    events = {}
    for channel, tags in tags_by_channel.items():
        changes = [(tag.cycle, 1 - tag.falling) for tag in tags]
        changes += [(cycle, 0) for cycle in resets]
        events[channel] = sorted(changes)

    def level(channel, cycle):
        value = 0
        for when, new in events.get(channel, []):
            if when >= cycle:
                break
            value = new
        return value

    return level


def filter_channel(tags, timeline, level, resets=()):
    """Run one channel's edges through the filters; return passing tags and counters."""
    counters = Counters()
    passed = []
    last_pass = None
    count = 0
    restarts = sorted(timeline.divider_restarts() + list(resets))

    for tag in tags:
        settings = timeline.at(tag.cycle)
        counters.add("accepted")
        counters.add("missing", tag.missing)
        while restarts and restarts[0] <= tag.cycle:
            restarts.pop(0)
            count = 0

        # Edge select
        if not (settings.falling if tag.falling else settings.rising):
            counters.add("filtered")
            continue

        # Gate
        if settings.gate_enable and level(settings.gate, tag.cycle) != settings.gate_level:
            counters.add("filtered")
            continue

        # Dead time
        if settings.dead_time and last_pass is not None and tag.cycle - last_pass <= settings.dead_time:
            counters.add("filtered")
            continue
        last_pass = tag.cycle

        # Divider
        divider = settings.divider if settings.divider > 1 else 1
        first = count == 0
        count = (count + 1) % divider
        if not first:
            counters.add("filtered")
            continue
        passed.append((tag, settings.stream))
    return passed, counters


@dataclass
class Entry:
    tag: Tag
    loss: int = 0
    tagless: int = 0
    count: int = 0


@dataclass
class ChannelQueue:
    """Queue with loss runs, the four-entry count FIFO and tagless loss entries."""

    depth: int = 1024
    entries: deque = field(default_factory=deque)
    counts: deque = field(default_factory=deque)
    run_count: int = 0
    run_last: Tag = None
    lost: int = 0

    count_depth = 4

    def pending(self):
        return bool(self.run_count or self.counts)

    def _report(self, tag, tagless):
        # A full count FIFO takes the run into its newest entry, and no entry is flagged
        if len(self.counts) == self.count_depth:
            self.counts[-1] = min(self.counts[-1] + self.run_count, LOSS_COUNT_MAX)
            flagged = False
        else:
            self.counts.append(min(self.run_count, LOSS_COUNT_MAX))
            flagged = True
        self.run_count = 0
        if flagged or not tagless:
            self.entries.append(Entry(tag=tag, loss=int(flagged), tagless=int(tagless and flagged)))

    def push(self, tag):
        """A tag that passed the filters with STREAM set."""
        if len(self.entries) >= self.depth:
            self.run_count = min(self.run_count + 1, LOSS_COUNT_MAX)
            self.run_last = tag
            self.lost = (self.lost + 1) & COUNTER_MASK
            return False
        if self.run_count:
            self._report(tag, tagless=False)
        else:
            self.entries.append(Entry(tag=tag))
        return True

    def settle(self):
        """After the clock's pop: a run with no tag is reported once the queue is half empty."""
        if self.run_count and len(self.entries) <= self.depth // 2:
            self._report(self.run_last, tagless=True)

    def pop(self):
        entry = self.entries.popleft()
        if entry.loss:
            entry.count = self.counts.popleft()
        return entry

"""Measurement contexts."""

import heapq
from dataclasses import dataclass, field

from .histogram import relative
from .records import TIME_MASK, time_before

CONTEXTS = 8
LIMIT_MAX = 1 << 24
RESULT_MIN = -(1 << 47)
RESULT_MAX = (1 << 47) - 1
COUNT_MAX = (1 << 48) - 1
# Lead of a run's start time over the horizon at the START write, in clocks
START_LEAD_CLOCKS = 21

INTERVAL = 0
ARMED_INTERVAL = 1
PULSE_WIDTH = 2
PERIOD = 3
FREQUENCY = 4
TOTALIZE_LEVEL = 5
TOTALIZE_WINDOW = 6
RESERVED = 7

MODE_NAMES = {INTERVAL: "INTERVAL", ARMED_INTERVAL: "ARMED_INTERVAL", PULSE_WIDTH: "PULSE_WIDTH",
              PERIOD: "PERIOD", FREQUENCY: "FREQUENCY", TOTALIZE_LEVEL: "TOTALIZE_LEVEL",
              TOTALIZE_WINDOW: "TOTALIZE_WINDOW", RESERVED: "reserved"}

# Classes of events at equal times, taken in this order
WINDOW_END = 0
CONTROL = 1
STOP = 2
READY = 3
START = 4


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Source:
    channel: int = 0
    falling: int = 0

    @classmethod
    def from_register(cls, value):
        return cls(channel=value & 0xF, falling=(value >> 8) & 1)

    def takes(self, event):
        return event.channel == self.channel and event.falling == self.falling


@dataclass
class ContextSettings:
    mode: int = INTERVAL
    start: Source = Source()
    stop: Source = Source()
    ready: Source = Source()
    limit: int = 0
    periods: int = 0
    window: int = 0
    offset: int = 0

    @classmethod
    def from_registers(cls, mode, start, stop, ready, limit, periods, window, offset):
        """Register values; window and offset as 48-bit register contents."""
        return cls(mode=mode & 7, start=Source.from_register(start), stop=Source.from_register(stop),
                   ready=Source.from_register(ready), limit=limit & 0x1FFFFFF, periods=periods & 0xFFFFFF,
                   window=window & ((1 << 48) - 1), offset=signed(offset, 48))

    @property
    def count_limit(self):
        return LIMIT_MAX if self.limit == 0 or self.limit > LIMIT_MAX else self.limit

    @property
    def group_periods(self):
        return self.periods if self.periods else 1

    @property
    def window_length(self):
        return self.window if self.window else 1


@dataclass
class RunResult:
    """What a run leaves in the snapshot registers."""

    count: int = 0
    total: int = 0
    squares: int = 0
    minimum: int = RESULT_MAX
    maximum: int = RESULT_MIN
    overrange: int = 0
    lost: int = 0
    start: int = 0
    end: int = 0
    limit: int = 0
    host: int = 0
    results: list = field(default_factory=list)
    raw: list = field(default_factory=list)
    # How often each rule case occurred, for coverage
    cases: dict = field(default_factory=dict)

    def count_case(self, case):
        self.cases[case] = self.cases.get(case, 0) + 1

    def accept(self, value):
        self.count += 1
        self.total += value
        self.squares += value * value
        self.minimum = min(self.minimum, value)
        self.maximum = max(self.maximum, value)
        self.results.append(value)

    @property
    def status(self):
        return (self.limit << 2) | (self.host << 3) | (int(self.lost > 0) << 4) | (int(self.overrange > 0) << 5)

    def registers(self, sequence=0):
        """Snapshot register values by offset."""
        total = self.total & ((1 << 72) - 1)
        sum_top = signed(total >> 64, 8) & 0xFFFFFFFF
        minimum = self.minimum & ((1 << 48) - 1)
        maximum = self.maximum & ((1 << 48) - 1)
        return {
            0x40: self.status | ((sequence & 0xFFFF) << 16),
            0x44: self.count,
            0x48: total & 0xFFFFFFFF,
            0x4C: (total >> 32) & 0xFFFFFFFF,
            0x50: sum_top,
            0x54: self.squares & 0xFFFFFFFF,
            0x58: (self.squares >> 32) & 0xFFFFFFFF,
            0x5C: (self.squares >> 64) & 0xFFFFFFFF,
            0x60: (self.squares >> 96) & 0xFFFFFF,
            0x64: minimum & 0xFFFFFFFF,
            0x68: signed(minimum >> 32, 16) & 0xFFFFFFFF,
            0x6C: maximum & 0xFFFFFFFF,
            0x70: signed(maximum >> 32, 16) & 0xFFFFFFFF,
            0x74: self.start & 0xFFFFFFFF,
            0x78: (self.start >> 32) & 0x3FFFFFF,
            0x7C: self.end & 0xFFFFFFFF,
            0x80: (self.end >> 32) & 0x3FFFFFF,
            0x84: self.lost,
            0x88: self.overrange,
        }


def role_events(events, settings):
    """(class, event, role detail) of every event the mode uses."""
    mode = settings.mode
    out = []
    for event in events:
        if mode in (INTERVAL, ARMED_INTERVAL) and settings.stop.takes(event):
            out.append((STOP, event, None))
        if mode == PULSE_WIDTH and event.channel == settings.start.channel and \
                event.falling != settings.start.falling:
            out.append((STOP, event, None))
        if mode == ARMED_INTERVAL and settings.ready.takes(event):
            out.append((READY, event, None))
        if mode == TOTALIZE_LEVEL and event.channel == settings.ready.channel:
            out.append((READY, event, "open" if event.falling == settings.ready.falling else "close"))
        if mode == TOTALIZE_WINDOW and settings.ready.takes(event):
            out.append((READY, event, None))
        if mode != RESERVED and settings.start.takes(event):
            out.append((START, event, None))
    return out


def run_context(events, settings, start_time, end_time=None):
    """One run from its start time; end_time is the host stop, or None for a run that ends only at N.

    events are BusEvent records of the whole bus. The run takes those at or after start_time in
    the context's order, and control events (window ends, the host stop) go first at equal times.
    The returned RunResult has end set, and limit or host, once the run has ended.
    """
    run = RunResult(start=start_time)
    limit = settings.count_limit
    mode = settings.mode

    queue = [(relative(event.time, start_time), kind, event.order, event.time, detail)
             for kind, event, detail in role_events(events, settings)
             if not time_before(event.time, start_time)]
    if end_time is not None:
        queue.append((relative(end_time, start_time), CONTROL, -1, end_time, None))
    heapq.heapify(queue)

    pending = None
    armed = "disarmed"
    previous = None
    group_start = None
    group_count = 0
    gate_open = False
    window_open = False
    count = 0

    def finish(value):
        """Take one raw result; True when it is the N-th accepted one."""
        run.raw.append(value)
        result = value - settings.offset
        if RESULT_MIN <= result <= RESULT_MAX:
            run.accept(result)
            return run.count == limit
        run.overrange += 1
        return False

    last = None
    while queue:
        position, kind, _, time, detail = heapq.heappop(queue)
        ended = False
        if kind == CONTROL:
            held = {"pending start": pending is not None and mode != ARMED_INTERVAL,
                    "armed or started context": mode == ARMED_INTERVAL and armed != "disarmed",
                    "partial group": group_count > 0, "open gate": gate_open, "open window": window_open}
            for name, present in held.items():
                if present:
                    run.count_case(f"{name} at the host stop")
            run.end = end_time
            run.host = 1
            return run
        if mode == ARMED_INTERVAL and last is not None and last[1] == time and (last[0], kind) in ((STOP, READY),
                                                                                                   (READY, START)):
            run.count_case("ready at the time of a stop" if kind == READY else "start at the time of its ready")
        last = (kind, time)
        if kind == WINDOW_END:
            window_open = False
            ended = finish(count)
        elif mode in (INTERVAL, PULSE_WIDTH):
            if kind == STOP and pending is not None:
                value = (time - pending) & TIME_MASK
                pending = None
                ended = finish(value)
            elif kind == START:
                pending = time
        elif mode == ARMED_INTERVAL:
            if kind == READY and armed == "disarmed":
                armed = "armed"
            elif kind == START and armed != "disarmed":
                pending = time
                armed = "started"
            elif kind == STOP and armed == "started":
                value = (time - pending) & TIME_MASK
                pending = None
                armed = "disarmed"
                ended = finish(value)
            elif kind == READY:
                run.count_case("ready while armed")
            elif kind == START:
                run.count_case("start while disarmed")
            elif kind == STOP:
                run.count_case("stop while " + armed)
        elif mode == PERIOD:
            if previous is not None:
                ended = finish((time - previous) & TIME_MASK)
            previous = time
        elif mode == FREQUENCY:
            if group_start is None:
                group_start = time
                group_count = 0
            else:
                group_count += 1
                if group_count == settings.group_periods:
                    value = (time - group_start) & TIME_MASK
                    group_start = time
                    group_count = 0
                    ended = finish(value)
        elif mode == TOTALIZE_LEVEL:
            if kind == READY and detail == "open" and not gate_open:
                gate_open = True
                count = 0
            elif kind == READY and detail == "close" and gate_open:
                gate_open = False
                ended = finish(count)
            elif kind == START and gate_open:
                count = min(count + 1, COUNT_MAX)
        elif mode == TOTALIZE_WINDOW:
            if kind == READY and not window_open:
                window_open = True
                count = 0
                end = position + settings.window_length
                heapq.heappush(queue, (end, WINDOW_END, -1, (start_time + end) & TIME_MASK, None))
            elif kind == START and window_open:
                count = min(count + 1, COUNT_MAX)
        if ended:
            run.end = time
            run.limit = 1
            return run
    return run

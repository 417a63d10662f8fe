"""Table lookups and the time equation."""

from .channel import Tag, in_order
from .records import TIME_MASK

PERIOD = 4096
CODES = 192
TABLE_MAX = (1 << 13) - 1

LINEAR_HALF_STEP = 1030792
LINEAR_ROUND = 32768
LINEAR_SHIFT = 16


# The bus horizon lags the coarse count by this many clocks
HORIZON_LAG = 32


def bus_horizon(count):
    """The bus horizon while the coarse count of the sample is count."""
    return ((count - HORIZON_LAG) * PERIOD + 1) & TIME_MASK


def linear_value(code):
    return ((2 * code + 1) * LINEAR_HALF_STEP + LINEAR_ROUND) >> LINEAR_SHIFT


def linear_table():
    return [linear_value(code) for code in range(CODES)]


def signed_offset(value):
    """Interpret a 16-bit register value as a signed offset."""
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def line_sum(values, late):
    return sum(values) - PERIOD * sum(late)


def average(values, late):
    """Rounded average A = floor((S + 2) / 4), half up."""
    return (line_sum(values, late) + 2) // 4


def period_choice(average_value):
    """Return (periods before C, fraction) for an average, with half-open ranges."""
    if average_value <= 0:
        return 0, -average_value
    if average_value <= PERIOD:
        return 1, PERIOD - average_value
    return 2, 2 * PERIOD - average_value


def edge_time(count, average_value, offset=0):
    return (count * PERIOD - average_value + offset) & TIME_MASK


def edge_values(edge, tables):
    """Table values of an edge: tables[version][line][code], read through each line's source."""
    return [tables[edge.version][edge.source[line]][edge.code[line]] for line in range(4)]


def tag_time(edge, count, tables, offset=0):
    return edge_time(count, average(edge_values(edge, tables), edge.late), offset)


def apply_offset(current, requested, idle):
    """Offset after an apply, and whether the apply refused a change on a live channel."""
    if requested == current or idle:
        return requested, False
    return current, True


def lane_delay(offset):
    """Analysis lane delay in clocks: the whole-clock part of the offset above the lowest one."""
    return (signed_offset(offset) + 32768) >> 12


class CoarseCounter:
    """Coarse count of each sample, with loads and wraps."""

    COUNT_MASK = (1 << 46) - 1
    LOAD_SAMPLE = 4

    def __init__(self):
        self.loads = []

    def load(self, edge, value):
        """A load accepted at edge n gives sample n + 4 the count value."""
        self.loads.append((edge + self.LOAD_SAMPLE, value & self.COUNT_MASK))
        self.loads.sort()

    def count(self, sample):
        start, value = 0, 0
        for first, loaded in self.loads:
            if first > sample:
                break
            start, value = first, loaded
        return (value + sample - start) & self.COUNT_MASK

    def rollovers(self, first, last):
        """Samples in first .. last at which the count wraps to 0, with the epoch after each."""
        loaded = {start for start, _ in self.loads}
        epoch = 0
        out = []
        for sample in range(1, last + 1):
            if sample not in loaded and self.count(sample) == 0:
                epoch += 1
                if sample >= first:
                    out.append((sample, epoch))
        return out


def channel_tags(edges, tables, counter, offset=0, channel=0, latency=15):
    """Tags of one channel's capture edges, in filter-stage order and clamped to per-channel order.

    tables is either tables[version][line][code] or a function of the edge that returns it.
    latency is the clock count from a non-held edge's sample to the filter stage.
    """
    tags = []
    for edge in edges:
        table_set = tables(edge) if callable(tables) else tables
        time = tag_time(edge, counter.count(edge.sample), table_set, signed_offset(offset))
        tags.append(Tag(channel=channel, falling=edge.falling, time=time,
                        cycle=edge.sample + latency + edge.held, missing=edge.missing))
    return in_order(tags)

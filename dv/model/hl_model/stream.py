"""Merge order, stream records and the host ring."""

from dataclasses import dataclass

from . import records
from .records import TIME_MASK

BEAT_BYTES = 16
RECORD_BYTES = 8
BLOCK_BYTES = 256
BLOCK_RECORDS = BLOCK_BYTES // RECORD_BYTES
ROLLOVER_SOURCE = 0


def source_of(channel):
    return channel + 1


def merge_key(time, source, reference):
    """Sort key of {time, source}; reference is a time no later than any merged record."""
    return ((time - reference) & TIME_MASK, source)


def merge(sources, reference=0):
    """Merge per-source lists of (time, item) in key order; a source keeps its own order."""
    keyed = []
    for source, items in sources.items():
        for position, (time, item) in enumerate(items):
            keyed.append((merge_key(time, source, reference), position, item))
    keyed.sort(key=lambda entry: (entry[0], entry[1]))
    return [item for _, _, item in keyed]


def stream_records(entries):
    """Records the stream writer writes for merged queue entries, with overflow records ahead."""
    out = []
    for entry in entries:
        if entry.get("loss"):
            out.append(records.overflow(entry["channel"], entry["count"]))
        if not entry.get("tagless"):
            out.append(entry["record"])
    return out


def ring_records(ring_size):
    return (1 << ring_size) // RECORD_BYTES


def record_address(base, ring_size, index):
    return base + RECORD_BYTES * (index % ring_records(ring_size))


@dataclass
class Burst:
    first: int
    count: int
    address: int
    beats: int
    strobes: list

    @property
    def awlen(self):
        return self.beats - 1


def make_burst(base, ring_size, first, count):
    """One burst over records first .. first + count - 1, which lie inside one 256-byte block."""
    size = ring_records(ring_size)
    start = first % size
    assert start // BLOCK_RECORDS == (start + count - 1) // BLOCK_RECORDS, "burst crosses a block"
    first_beat, last_beat = start // 2, (start + count - 1) // 2
    strobes = []
    for beat in range(first_beat, last_beat + 1):
        low = 2 * beat >= start
        high = 2 * beat + 1 <= start + count - 1
        strobes.append((0x00FF if low else 0) | (0xFF00 if high else 0))
    return Burst(first=first, count=count, address=base + BEAT_BYTES * first_beat,
                 beats=len(strobes), strobes=strobes)


def bursts(base, ring_size, total, cuts=()):
    """Split records 0 .. total-1 at block ends and at the given flush points (record numbers)."""
    bounds = sorted(set(cut for cut in cuts if 0 < cut < total))
    out = []
    first = 0
    for stop in bounds + [total]:
        while first < stop:
            block_end = (first // BLOCK_RECORDS + 1) * BLOCK_RECORDS
            end = min(stop, block_end)
            out.append(make_burst(base, ring_size, first, end - first))
            first = end
    return out


def fits(first, count, tail, ring_size):
    """A burst may go only when every record i of it has i - tail < R."""
    last = first + count - 1
    return ((last - tail) & 0xFFFFFFFF) < ring_records(ring_size)


def ring_image(base, ring_size, stream):
    """Byte address to record of the ring after the stream has been written."""
    return {record_address(base, ring_size, index): record for index, record in enumerate(stream)}

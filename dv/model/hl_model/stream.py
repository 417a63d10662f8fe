"""Merge order, stream records, loss accounting and the host ring."""

from bisect import bisect_left
from dataclasses import dataclass, field

from . import records
from .records import LOSS_COUNT_MAX, TIME_MASK

BEAT_BYTES = 16
RECORD_BYTES = 8
BLOCK_BYTES = 256
BLOCK_RECORDS = BLOCK_BYTES // RECORD_BYTES
ROLLOVER_SOURCE = 0
ROLLOVER_TIME = 0
RING_SIZE_RESET = 13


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


def order_faults(ranks):
    """Records written out of merge order, as (index, rank, rank of the record before)."""
    faults = []
    previous = -1
    for index, rank in enumerate(ranks):
        if rank <= previous:
            faults.append((index, rank, previous))
        previous = rank
    return faults


def stream_records(entries):
    """Records the stream writer writes for merged queue entries, with overflow records ahead."""
    out = []
    for entry in entries:
        if entry.get("loss"):
            out.append(records.overflow(entry["channel"], entry["count"]))
        if not entry.get("tagless"):
            out.append(entry["record"])
    return out


# Loss accounting

def overflow_targets(written):
    """Index of the tag each overflow record reports for, or None when its channel has no tag.

    written lists the stream in order as (kind, channel) with kind "tag" or "overflow", and None for
    records that belong to no channel. An overflow record goes just ahead of its flagged tag, so it
    belongs to the channel's next tag. A tagless entry has no tag after it, so its overflow record
    falls back to the channel's tag before it.
    """
    following = {}
    targets = {}
    for index in range(len(written) - 1, -1, -1):
        item = written[index]
        if item is None:
            continue
        kind, channel = item
        if kind == "tag":
            following[channel] = index
        elif kind == "overflow":
            targets[index] = following.get(channel)
    preceding = {}
    for index, item in enumerate(written):
        if item is None:
            continue
        kind, channel = item
        if kind == "tag":
            preceding[channel] = index
        elif kind == "overflow" and targets[index] is None:
            targets[index] = preceding.get(channel)
    return targets


@dataclass
class LossAccount:
    reported: int = 0
    late: list = field(default_factory=list)
    early: bool = False
    tail_lost: bool = False
    tail_reported: bool = False
    saturated: int = 0


def account_loss(written, lost, last=None):
    """Check one channel's overflow records against the queue positions of its lost tags.

    written lists the channel's records in stream order as ("tag", position) and
    ("overflow", count). Every tag must follow overflow records that add up to at least the tags
    lost before it. A report that comes late is listed as (position, lost, reported) and the count
    is taken as caught up from there. More than the loss so far is allowed, because a full count
    FIFO adds a run to a report already queued. When the tag at position last was lost, only a
    tagless entry can report it, so the channel's last record must be an overflow record.

    A count of 2^48 - 1 is saturated and stands for that many losses or more, so it covers every
    loss up to the channel's next tag, or up to the end when no tag follows it. lost may be a range,
    which stands for more losses than a list can hold.
    """
    account = LossAccount()
    lost = lost if isinstance(lost, range) else sorted(lost)
    covering = False
    for kind, value in written:
        if kind == "overflow":
            account.reported += value
            if value >= LOSS_COUNT_MAX:
                account.saturated += 1
                covering = True
            continue
        before = bisect_left(lost, value)
        if account.reported < before and covering:
            account.reported = before
        elif account.reported < before:
            account.late.append((value, before, account.reported))
            account.reported = before
        elif account.reported > before:
            account.early = True
        covering = False
    if covering:
        account.reported = max(account.reported, len(lost))
    account.tail_lost = last is not None and bool(lost) and lost[-1] == last
    account.tail_reported = bool(written) and written[-1][0] == "overflow"
    return account


def unwritten_after_stop(positions, written):
    """Positions a stopped stream writer never writes: every one after the last written."""
    last = max(written, default=-1)
    return {position for position in positions if position > last}


def unwritten_across_reset(positions, before, after):
    """Positions a DMA reset discards: those between the last written before it and the first after."""
    low = max(before, default=-1)
    high = min(after, default=None)
    return {position for position in positions if position > low and (high is None or position < high)}


def ring_records(ring_size):
    return (1 << ring_size) // RECORD_BYTES


def ring_slot(ring_size, index):
    return index % ring_records(ring_size)


def record_address(base, ring_size, index):
    return base + RECORD_BYTES * ring_slot(ring_size, index)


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

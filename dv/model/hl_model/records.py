"""Stream records."""

TIME_BITS = 58
TIME_MASK = (1 << TIME_BITS) - 1
COUNT_BITS = 46
FRACTION_BITS = 12
RECORD_MASK = (1 << 64) - 1
LOSS_COUNT_MAX = (1 << 48) - 1

KIND_ROLLOVER = 1
KIND_OVERFLOW = 2


def time_before(a, b):
    """True when time a is before time b (sign of the 58-bit difference)."""
    return bool(((a - b) & TIME_MASK) >> (TIME_BITS - 1))


def tag(falling, channel, time):
    return (int(falling) << 62) | ((channel & 0xF) << 58) | (time & TIME_MASK)


def rollover(epoch):
    return (1 << 63) | (KIND_ROLLOVER << 60) | (epoch & 0xFFFFFFFF)


def overflow(channel, count):
    return (1 << 63) | (KIND_OVERFLOW << 60) | ((channel & 0xF) << 56) | min(count, LOSS_COUNT_MAX)


def decode(record):
    """Split a record into a dictionary of its fields."""
    record &= RECORD_MASK
    if not record >> 63:
        return {"type": "tag", "falling": (record >> 62) & 1, "channel": (record >> 58) & 0xF,
                "time": record & TIME_MASK}
    kind = (record >> 60) & 7
    if kind == KIND_ROLLOVER:
        return {"type": "rollover", "epoch": record & 0xFFFFFFFF}
    if kind == KIND_OVERFLOW:
        return {"type": "overflow", "channel": (record >> 56) & 0xF, "count": record & LOSS_COUNT_MAX}
    return {"type": "reserved", "kind": kind}

"""Stream compression: the encoder of the specification and a separate host decoder."""

from dataclasses import dataclass, field

from . import records

KIND_TRIPLE = 3
KIND_PAIR = 4
KIND_SINGLE = 5
CODED_KINDS = (KIND_TRIPLE, KIND_PAIR, KIND_SINGLE)

SHORT_BITS = 14
LONG_BITS = 24
TRIPLE_ENTRY_BITS = 20
PAIR_ENTRY_BITS = 30
CHANNEL_BITS = 5
BLOCK_RECORDS = 32

SHORT = "short"
LONG = "long"
WIDE = "wide"


def delta_class(delta):
    if delta < 1 << SHORT_BITS:
        return SHORT
    if delta < 1 << LONG_BITS:
        return LONG
    return WIDE


def is_tag(record):
    return not record >> 63


def kind_of(record):
    return (record >> 60) & 7 if record >> 63 else None


def is_coded(record):
    return kind_of(record) in CODED_KINDS


# Record layouts

def entry(falling, channel, delta, width):
    delta_bits = width - 1 - CHANNEL_BITS
    assert 0 <= delta < 1 << delta_bits, f"delta {delta} does not fit {delta_bits} bits"
    return (int(falling) << (width - 1)) | ((channel & 0x1F) << delta_bits) | delta


def split_entry(value, width):
    delta_bits = width - 1 - CHANNEL_BITS
    return (value >> (width - 1)) & 1, (value >> delta_bits) & 0x1F, value & ((1 << delta_bits) - 1)


def triple(tags):
    value = (1 << 63) | (KIND_TRIPLE << 60)
    for index, (falling, channel, delta) in enumerate(tags):
        value |= entry(falling, channel, delta, TRIPLE_ENTRY_BITS) << (TRIPLE_ENTRY_BITS * index)
    return value


def pair(tags):
    value = (1 << 63) | (KIND_PAIR << 60)
    for index, (falling, channel, delta) in enumerate(tags):
        value |= entry(falling, channel, delta, PAIR_ENTRY_BITS) << (PAIR_ENTRY_BITS * index)
    return value


def single(tag):
    falling, channel, delta = tag
    return (1 << 63) | (KIND_SINGLE << 60) | entry(falling, channel, delta, PAIR_ENTRY_BITS)


def entries(record):
    """The (falling, channel, delta) entries of a coded record, earliest first."""
    kind = kind_of(record)
    if kind == KIND_TRIPLE:
        return [split_entry(record >> (TRIPLE_ENTRY_BITS * index), TRIPLE_ENTRY_BITS) for index in range(3)]
    if kind == KIND_PAIR:
        return [split_entry(record >> (PAIR_ENTRY_BITS * index), PAIR_ENTRY_BITS) for index in range(2)]
    if kind == KIND_SINGLE:
        return [split_entry(record, PAIR_ENTRY_BITS)]
    return []


def tags_in(record):
    """Tags a record carries: one for a tag record, the entries of a coded record, none otherwise."""
    if is_tag(record):
        return 1
    return len(entries(record))


# Encoder

@dataclass
class Held:
    falling: int
    channel: int
    delta: int
    time: int

    @property
    def fields(self):
        return self.falling, self.channel, self.delta


@dataclass
class Output:
    record: int
    number: int
    cause: str
    tags: int = 0


@dataclass
class Encoder:
    """The coding procedure of the specification, one record at a time.

    time_bits is 58 in the block and smaller in the proof. Every written record goes to out with
    the ring number it takes and the rule that wrote it. deltas keeps (delta, crossed the wrap) for
    every tag coded in compressed mode, and releases keeps (cause, tags held) for every release.
    """

    time_bits: int = records.TIME_BITS
    compress: bool = False
    held: list = field(default_factory=list)
    number: int = 0
    flag: bool = True
    reference: int = 0
    out: list = field(default_factory=list)
    deltas: list = field(default_factory=list)
    releases: list = field(default_factory=list)

    @property
    def time_mask(self):
        return (1 << self.time_bits) - 1

    def split_tag(self, record):
        time = record & self.time_mask
        return (record >> 62) & 1, (record >> 58) & 0xF, time

    def full(self, falling, channel, time):
        return (int(falling) << 62) | ((channel & 0xF) << 58) | (time & self.time_mask)

    # Write one record into the slot of the record number
    def write(self, record, cause, full_tag=False, tags=0):
        self.out.append(Output(record, self.number, cause, tags))
        self.number += 1
        if full_tag:
            self.flag = False
        if self.number % BLOCK_RECORDS == 0:
            self.flag = True
        if self.flag and self.held:
            oldest = self.held.pop(0)
            self.write(self.full(oldest.falling, oldest.channel, oldest.time), "anchor", True, 1)

    # Release the held tags as a single or a pair
    def release(self, cause):
        self.releases.append((cause, len(self.held)))
        if len(self.held) == 1:
            tag = self.held.pop(0)
            self.write(single(tag.fields), f"single-{cause}", tags=1)
        elif len(self.held) == 2:
            first, second = self.held
            self.held = []
            self.write(pair([first.fields, second.fields]), f"pair-{cause}", tags=2)

    def clear(self):
        self.held = []
        self.number = 0
        self.flag = True

    def set_mode(self, compress):
        compress = bool(compress)
        if compress == self.compress:
            return
        if compress:
            self.flag = True
        else:
            self.release("mode")
        self.compress = compress

    def take(self, record):
        if not self.compress:
            if is_tag(record):
                self.reference = self.split_tag(record)[2]
                self.write(record, "plain", True, 1)
            else:
                self.write(record, "plain")
            return
        if not is_tag(record):
            self.release("special")
            self.write(record, "special")
            return

        falling, channel, time = self.split_tag(record)
        delta = (time - self.reference) & self.time_mask
        self.deltas.append((delta, time < self.reference))
        self.reference = time
        tag = Held(falling, channel, delta, time)
        kind = delta_class(delta)

        # Rules 1 to 7, the first that applies
        if self.flag:
            self.write(record, "anchor", True, 1)
        elif kind == WIDE:
            self.release("wide")
            self.write(record, "wide", True, 1)
        elif not self.held:
            self.held.append(tag)
        elif len(self.held) == 1 and kind == SHORT and delta_class(self.held[0].delta) == SHORT:
            self.held.append(tag)
        elif len(self.held) == 1:
            first = self.held.pop(0)
            self.write(pair([first.fields, tag.fields]), "pair", tags=2)
        elif kind == SHORT:
            first, second = self.held
            self.held = []
            self.write(triple([first.fields, second.fields, tag.fields]), "triple", tags=3)
        else:
            # The new tag is held before the pair goes out, so a pair into a block's last slot sends it full
            first, second = self.held
            self.held = [tag]
            self.write(pair([first.fields, second.fields]), "pair-hold", tags=2)

    def records(self):
        return [item.record for item in self.out]


def encode(stream, compress=True, time_bits=records.TIME_BITS):
    """Encode a list of plain records from a DMA reset, then flush."""
    encoder = Encoder(time_bits=time_bits)
    encoder.set_mode(compress)
    for record in stream:
        encoder.take(record)
    encoder.release("flush")
    return encoder


# Clock replay of the unit's inputs

@dataclass
class Clock:
    """One logged clock of hl_cmp: its controls, the records it took and the records it wrote."""

    clock: int
    clear: int
    compress: int
    release: int
    taken: list
    written: list
    held: int = 0


def replay(clocks, time_bits=records.TIME_BITS):
    """Run the encoder over logged clocks, one epoch per clear.

    The records the unit writes in a clock belong to the epoch before that clock's clear. The
    clear comes next, then a mode change, then the records taken in that clock in order, then the
    release of a flush. The release comes last because a record at the unit's input has already
    entered the stream writer, and the partial burst of a flush covers every such record. The
    checker logs no record taken in a clock of clear, since the unit drops them. Returns the
    epochs, each a (encoder, written) pair where written lists the records the unit wrote in that
    epoch. The tags an encoder still holds at the end of its epoch were dropped by the clear.
    """
    epochs = []
    encoder = Encoder(time_bits=time_bits)
    written = []
    for item in clocks:
        written.extend(item.written)
        if item.clear:
            epochs.append((encoder, written))
            encoder = Encoder(time_bits=time_bits, compress=encoder.compress)
            written = []
        encoder.set_mode(item.compress)
        for record in item.taken:
            encoder.take(record)
        if item.release:
            encoder.release("flush")
    epochs.append((encoder, written))
    return epochs


def read_clock_log(path):
    """The checker's log: C clock clear compress release held, then I record and O record lines."""
    clocks = []
    with open(path) as stream:
        for text in stream:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "C":
                clocks.append(Clock(int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]), [], [],
                                    int(fields[5]) if len(fields) > 5 else 0))
            elif fields[0] == "I":
                clocks[-1].taken.append(int(fields[1], 16))
            elif fields[0] == "O":
                clocks[-1].written.append(int(fields[1], 16))
    return clocks


# Decoder

@dataclass
class Decoded:
    records: list = field(default_factory=list)
    origins: list = field(default_factory=list)
    skipped: int = 0
    unknown: list = field(default_factory=list)
    reference: int = None


def decode(stream, reference=None, time_bits=records.TIME_BITS):
    """Decode records as the host does, giving plain records.

    origins lists for each output record the index of the ring record it came from. A coded record
    met while the reference is unknown is listed in unknown and its tags are lost.
    """
    mask = (1 << time_bits) - 1
    out = Decoded(reference=reference)
    for index, record in enumerate(stream):
        if is_tag(record):
            out.records.append(record)
            out.origins.append(index)
            out.reference = record & mask
            continue
        kind = kind_of(record)
        if kind in CODED_KINDS:
            if out.reference is None:
                out.unknown.append(index)
                continue
            for falling, channel, delta in entries(record):
                time = (out.reference + delta) & mask
                out.records.append((falling << 62) | ((channel & 0xF) << 58) | time)
                out.origins.append(index)
                out.reference = time
        elif kind in (records.KIND_ROLLOVER, records.KIND_OVERFLOW):
            out.records.append(record)
            out.origins.append(index)
        else:
            out.skipped += 1
    return out


def anchor_faults(stream, first_number=0):
    """Blocks whose first tag-carrying record is not a tag record, as (record number, record)."""
    faults = []
    anchored = False
    for offset, record in enumerate(stream):
        number = first_number + offset
        if number % BLOCK_RECORDS == 0:
            anchored = False
        if anchored:
            continue
        if is_tag(record):
            anchored = True
        elif is_coded(record):
            faults.append((number, record))
            anchored = True
    return faults


def block_decode_faults(stream, first_number=0, time_bits=records.TIME_BITS):
    """Block starts whose own decode, from an unknown reference, differs from the whole decode."""
    whole = decode(stream, time_bits=time_bits)
    by_origin = {}
    for record, origin in zip(whole.records, whole.origins):
        by_origin.setdefault(origin, []).append(record)
    starts = [offset for offset in range(len(stream)) if (first_number + offset) % BLOCK_RECORDS == 0]
    faults = []
    for start in starts:
        end = min(len(stream), start + BLOCK_RECORDS)
        part = decode(stream[start:end], time_bits=time_bits)
        expected = [record for offset in range(start, end) for record in by_origin.get(offset, [])]
        if part.unknown or part.records != expected:
            faults.append(first_number + start)
    return faults

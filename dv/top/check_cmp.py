#!/usr/bin/env python3
"""Stream compression checks: the ring decoded as the host does it and the unit's log replayed on the model."""

import sys
from collections import Counter, defaultdict
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hl_model import compress, records  # noqa: E402

REG_STREAM_CTRL = 0x00070
STREAM_CTRL_COMPRESS = 1 << 0
CMP_LOG = "cmp.txt"
RATIO_REQUIRED = 2.5

KIND_NAMES = {compress.KIND_TRIPLE: "triple", compress.KIND_PAIR: "pair", compress.KIND_SINGLE: "single",
              records.KIND_ROLLOVER: "rollover", records.KIND_OVERFLOW: "overflow"}


@dataclass
class Compression:
    ring: list = field(default_factory=list)
    epochs: list = field(default_factory=list)
    matched: dict = field(default_factory=dict)
    kinds: Counter = field(default_factory=Counter)
    tags: int = 0
    records: int = 0
    blocks: int = 0

    @property
    def ratio(self):
        return self.tags / self.records if self.records else 0.0

    def ring_epochs(self):
        """The model encoders of the ring epochs, in ring order."""
        return [self.epochs[index][0] for _, index in sorted(self.matched.items())]


def compression_used(events):
    return any(address == REG_STREAM_CTRL and data & STREAM_CTRL_COMPRESS and strobe & 1
               for _, address, data, strobe in events.writes)


def by_epoch(ring):
    epochs = defaultdict(list)
    for epoch, number, record in ring:
        epochs[epoch].append((number, record))
    return epochs


def decode_ring(ring, result, report):
    """Decode each ring epoch from an unknown reference, as a host that starts at the epoch's first record.

    Records of a coded record take the numbers n.0, n.1 and n.2 in the plain ring, so that every
    decoded record keeps a place of its own.
    """
    plain = []
    for epoch, items in sorted(by_epoch(ring).items()):
        numbers = [number for number, _ in items]
        stream = [record for _, record in items]
        if numbers != list(range(numbers[0], numbers[0] + len(numbers))):
            report.error("cmp-decode", f"ring epoch {epoch}: record numbers are not consecutive")
        result.records += len(stream)
        for record in stream:
            result.tags += compress.tags_in(record)
            kind = compress.kind_of(record)
            result.kinds["full" if kind is None else KIND_NAMES.get(kind, "reserved")] += 1

        decoded = compress.decode(stream)
        for index in decoded.unknown:
            report.error("cmp-decode", f"ring epoch {epoch} record {numbers[index]}: coded record "
                         f"{stream[index]:016x} before any full tag")
        for number, record in compress.anchor_faults(stream, numbers[0]):
            report.error("cmp-anchor", f"ring epoch {epoch} record {number}: the first tag of its block is coded "
                         f"({record:016x})")
        result.blocks += sum(1 for number in numbers if number % compress.BLOCK_RECORDS == 0)
        for number in compress.block_decode_faults(stream, numbers[0]):
            report.error("cmp-block", f"ring epoch {epoch}: a decode from block start {number} differs from the "
                         "decode from the epoch's start")

        entry = 0
        previous = None
        for record, origin in zip(decoded.records, decoded.origins):
            entry = entry + 1 if origin == previous else 0
            previous = origin
            number = numbers[origin]
            if compress.is_coded(stream[origin]):
                number = f"{number}.{entry}"
            plain.append((epoch, number, record))
    return plain


def replay(run, ring, result, report):
    """The unit's output against the model's encoder on the unit's logged inputs, and the ring against both."""
    clocks = compress.read_clock_log(run / CMP_LOG)
    result.epochs = compress.replay(clocks)
    written_total = 0
    for index, (encoder, written) in enumerate(result.epochs):
        model = encoder.records()
        written_total += len(written)
        for position, (seen, predicted) in enumerate(zip(written, model)):
            if seen != predicted:
                report.error("cmp-replay", f"unit epoch {index} record {position}: the unit wrote {seen:016x}, the "
                             f"model's encoder {predicted:016x} ({encoder.out[position].cause})")
                break
        if len(written) > len(model):
            report.error("cmp-replay", f"unit epoch {index}: the unit wrote {len(written)} records, the model "
                         f"{len(model)}")
    if result.epochs:
        encoder, written = result.epochs[-1]
        if len(written) != len(encoder.out):
            report.error("cmp-replay", f"the unit wrote {len(written)} records after its last clear, the model "
                         f"{len(encoder.out)}")
    report.note(f"compression: {len(clocks)} logged clocks of the unit in {len(result.epochs)} epochs, "
                f"{written_total} records written, replayed on the model's encoder")

    # Each ring epoch is the start of one epoch of the unit, in order
    start = 0
    for epoch, items in sorted(by_epoch(ring).items()):
        stream = [record for _, record in items]
        found = None
        for index in range(start, len(result.epochs)):
            model = result.epochs[index][0].records()
            if model[:len(stream)] == stream:
                found = index
                break
        if found is None:
            report.error("cmp-ring", f"ring epoch {epoch} ({len(stream)} records) is the start of no epoch of the "
                         "model's encoder")
            continue
        result.matched[epoch] = found
        start = found + 1


def check_stream(run, ring, report):
    """Decode a compressed run's ring and replay the unit's log. Returns the result, whose ring is plain."""
    result = Compression()
    if not (run / CMP_LOG).exists():
        report.error("cmp-replay", f"{run / CMP_LOG} is missing: the run turned compression on without +CMP_LOG")
    else:
        replay(run, ring, result, report)
    result.ring = decode_ring(ring, result, report)
    kinds = ", ".join(f"{count} {name}" for name, count in sorted(result.kinds.items()))
    report.note(f"compression: {result.tags} tags in {result.records} ring records ({kinds}), "
                f"{result.ratio:.3f} tags per record, decoded from each of {result.blocks} block starts")
    return result


# Cases that each test must show

def causes_of(encoder):
    return [item.cause for item in encoder.out]


def check_held(result, report, events):
    """Two rounds each of a host flush and of the timeout, with one and then two tags held and no later traffic."""
    expected = ["anchor", "single-flush", "wide", "pair-flush", "wide", "single-flush", "wide", "pair-flush"]
    encoders = [encoder for encoder in result.ring_epochs() if encoder.out]
    if not encoders:
        report.error("cmp-case", "held: no epoch of the ring has records")
        return
    causes = causes_of(encoders[0])
    if causes != expected:
        report.error("cmp-case", f"held: the model wrote {causes}, the test needs {expected}")
    flushes = [count for cause, count in encoders[0].releases if cause == "flush" and count]
    report.note(f"held: flushes released {flushes} held tags")
    if flushes != [1, 2, 1, 2]:
        report.error("cmp-case", f"held: flushes released {flushes} tags, the test needs [1, 2, 1, 2]")


def find_anchor_cases(encoder):
    """Count the block-boundary cases of the specification in one epoch of the model's encoder."""
    found = Counter()
    out = encoder.out
    for index, item in enumerate(out):
        if item.number % compress.BLOCK_RECORDS or item.cause != "special":
            continue
        kind = compress.kind_of(item.record)
        name = "rollover" if kind == records.KIND_ROLLOVER else "overflow"
        found[f"{name} in a first slot"] += 1
        before = out[index - 1].cause if index else None
        after = out[index + 1] if index + 1 < len(out) else None
        if before == "single-special" and after is not None and after.cause == "anchor":
            found[f"{name} in a first slot after a single"] += 1
        if name == "overflow" and before == "pair-special" and after is not None and after.cause == "anchor" \
                and (after.record >> 58) & 0xF == (item.record >> 56) & 0xF:
            found["flagged tag at a block start with two tags held"] += 1
    return found


def check_anchors(result, report, events):
    found = Counter()
    for encoder in result.ring_epochs():
        found.update(find_anchor_cases(encoder))
    report.note("anchors: " + ", ".join(f"{count} {name}" for name, count in sorted(found.items())))
    for name in ("rollover in a first slot after a single", "overflow in a first slot",
                 "flagged tag at a block start with two tags held"):
        if not found[name]:
            report.error("cmp-case", f"anchors: no {name}")


def check_deltas(result, report, events):
    deltas = [item for encoder in result.ring_epochs() for item in encoder.deltas]
    values = {delta for delta, _ in deltas}
    bounds = [0, (1 << 14) - 1, 1 << 14, (1 << 24) - 1, 1 << 24]
    for bound in bounds:
        report.note(f"deltas: {sum(1 for delta, _ in deltas if delta == bound)} tags with a delta of exactly {bound}")
        if bound not in values:
            report.error("cmp-case", f"deltas: no tag with a delta of {bound}")
    far = max(values, default=0)
    report.note(f"deltas: largest 0x{far:x}")
    if far < 1 << 40:
        report.error("cmp-case", "deltas: no delta of 2^40 or more")
    wrapped = [delta for delta, crossed in deltas if crossed and delta < 1 << 24]
    report.note(f"deltas: {len(wrapped)} coded deltas across the 58-bit wrap")
    if not wrapped:
        report.error("cmp-case", "deltas: no coded delta across the 58-bit wrap")


def check_modes(result, report, events):
    mode_releases = [count for encoder, _ in result.epochs for cause, count in encoder.releases
                     if cause == "mode" and count]
    dropped = [len(encoder.held) for encoder, _ in result.epochs[:-1] if encoder.held]
    anchors = sum(1 for encoder, _ in result.epochs for item in encoder.out if item.cause == "anchor")
    report.note(f"modes: {len(mode_releases)} mode changes released held tags, {len(dropped)} clears dropped held "
                f"tags, {anchors} anchor tags")
    for segment in events.segments:
        if segment["name"] == "cmp_error" and segment["epochs"][0] in result.matched:
            encoder = result.epochs[result.matched[segment["epochs"][0]]][0]
            report.note(f"modes: the DMA reset after the error stop dropped {len(encoder.held)} held tags")
    if not mode_releases:
        report.error("cmp-case", "modes: no change to plain mode released a held tag")
    if not dropped:
        report.error("cmp-case", "modes: no DMA reset found a held tag")


def check_ratio(result, report, events):
    report.note(f"stream: compression ratio {result.ratio:.3f} tags per record ({result.tags} tags in "
                f"{result.records} records)")
    if result.ratio < RATIO_REQUIRED:
        report.error("cmp-case", f"stream: compression ratio {result.ratio:.3f} below {RATIO_REQUIRED}")
    if result.kinds["overflow"]:
        report.error("cmp-case", f"stream: {result.kinds['overflow']} overflow records")


def check_held_full(result, report, events):
    report.note(f"held-full: {result.kinds['triple']} triples and {result.kinds['overflow']} overflow records")
    if not result.kinds["triple"]:
        report.error("cmp-case", "held-full: no triple record in the ring")
    if result.kinds["overflow"] < 4:
        report.error("cmp-case", f"held-full: {result.kinds['overflow']} overflow records, at least 4 wanted")


def check_kinds(result, report, events):
    for name in ("full", "triple", "pair", "single"):
        if not result.kinds[name]:
            report.error("cmp-case", f"no {name} record in the ring")
    flushes = Counter(count for encoder in result.ring_epochs() for cause, count in encoder.releases
                      if cause == "flush")
    report.note(f"random: flushes found {dict(sorted(flushes.items()))} tags held")
    if not flushes[1] and not flushes[2]:
        report.error("cmp-case", "random: no flush found a held tag")


CASES = {
    "cmp-random": [check_kinds],
    "cmp-held": [check_held],
    "cmp-anchors": [check_anchors],
    "cmp-deltas": [check_deltas],
    "cmp-modes": [check_modes],
    "cmp-held-full": [check_held_full],
    "cmp-stream": [check_ratio],
}


def handles(test):
    return test in CASES


def check(run, events, settings, expected, report):
    result = getattr(events, "compression", None)
    if result is None:
        report.error("cmp-case", f"{events.test}: compression was never turned on")
        return
    for case in CASES[events.test]:
        case(result, report, events)

"""Capture stimulus and event files."""

import numpy as np

from .capture import LINES, TAPS, CaptureInput

# Control word fields of a stimulus line
WINDOW_LSB = 0
GUARD_LSB = 32
VERSION_BIT = 52
READY_BIT = 53
TOKEN_BIT = 54
ENABLE_BIT = 55
CAL_ENABLE_BIT = 56
CAL_FALLING_BIT = 57
FLUSH_BIT = 58

TAP_DIGITS = LINES * TAPS // 4


def pack_control(window, guard, version, ready, token, enable, cal_enable, cal_falling, flush):
    word = 0
    for line in range(LINES):
        word |= (int(window[line]) & 0xFF) << (WINDOW_LSB + 8 * line)
        word |= (int(guard[line]) & 0x1F) << (GUARD_LSB + 5 * line)
    for bit, value in ((VERSION_BIT, version), (READY_BIT, ready), (TOKEN_BIT, token),
                       (ENABLE_BIT, enable), (CAL_ENABLE_BIT, cal_enable),
                       (CAL_FALLING_BIT, cal_falling), (FLUSH_BIT, flush)):
        word |= (int(value) & 1) << bit
    return word


def taps_to_hex(taps):
    """Tap array (lines, taps) to hex, bit line * 192 + tap, most significant digit first."""
    bits = np.asarray(taps, dtype=np.uint8).reshape(LINES * TAPS)[::-1]
    return np.packbits(bits).tobytes().hex()


def taps_from_hex(text):
    raw = np.frombuffer(bytes.fromhex(text), dtype=np.uint8)
    return np.unpackbits(raw)[::-1].reshape(LINES, TAPS)


def write_stimulus(path, taps, controls):
    """Write one line per cycle: the control word, then the tap vector."""
    with open(path, "w") as stream:
        for cycle in range(len(controls)):
            stream.write(f"{controls[cycle]:016x} {taps_to_hex(taps[cycle])}\n")


def read_stimulus(path):
    controls, tap_lines = [], []
    with open(path) as stream:
        for text in stream:
            fields = text.split()
            if not fields:
                continue
            controls.append(int(fields[0], 16))
            tap_lines.append(fields[1])
    samples = len(controls)
    raw = np.frombuffer(bytes.fromhex("".join(tap_lines)), dtype=np.uint8).reshape(samples, -1)
    taps = np.unpackbits(raw, axis=1)[:, ::-1].reshape(samples, LINES, TAPS)
    control = np.array(controls, dtype=np.uint64)

    def bit(position):
        return ((control >> np.uint64(position)) & np.uint64(1)).astype(np.int64)

    def fields_of(lsb, width):
        return np.stack([((control >> np.uint64(lsb + width * line)) & np.uint64((1 << width) - 1))
                         .astype(np.int64) for line in range(LINES)], axis=1)

    return CaptureInput(taps=taps, window=fields_of(WINDOW_LSB, 8), guard=fields_of(GUARD_LSB, 5),
                        version=bit(VERSION_BIT), ready=bit(READY_BIT), token=bit(TOKEN_BIT),
                        pending_enable=bit(ENABLE_BIT), cal_enable=bit(CAL_ENABLE_BIT),
                        cal_falling=bit(CAL_FALLING_BIT), flush=bit(FLUSH_BIT))


def pack_lines(values, width):
    word = 0
    for line, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * line)
    return word


def event_lines(out):
    """Events in the text form the testbench writes, ordered by cycle."""
    lines = []
    for edge in out.edges:
        lines.append((edge.cycle, 0, f"E {edge.cycle} {edge.falling} {edge.held} {edge.version} "
                      f"{pack_lines(edge.code, 8):08x} {pack_lines(edge.late, 1):x} "
                      f"{pack_lines(edge.source, 2):02x} {edge.missing}"))
    for cycle in out.tokens:
        lines.append((cycle, 1, f"T {cycle}"))
    for cycle, count in out.misses.items():
        lines.append((cycle, 2, f"M {cycle} {count}"))
    for cycle, hits, codes in out.cal_hits:
        lines.append((cycle, 3, f"H {cycle} {pack_lines(hits, 1):x} {pack_lines(codes, 8):08x}"))
    return [text for _, _, text in sorted(lines)]

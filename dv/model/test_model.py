#!/usr/bin/env python3
"""Model self-tests."""

import sys
import traceback
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from hl_model import capfile, capture, channel, records, stream, timing  # noqa: E402

LINES = capture.LINES
TAPS = capture.TAPS


def line(first, flips):
    """One line's taps: level first at tap 0, toggling after each code in flips."""
    taps = np.zeros(TAPS, dtype=np.uint8)
    level = first
    start = 0
    for code in sorted(flips) + [TAPS - 1]:
        taps[start:code + 1] = level
        start = code + 1
        level ^= 1
    return taps


def rising(*codes):
    """Lines with one rising transition each; None leaves the line low."""
    return [line(1, [code]) if code is not None else line(0, []) for code in codes]


def falling(*codes):
    return [line(0, [code]) if code is not None else line(1, []) for code in codes]


def quiet(level=0):
    return [line(level, [])] * LINES


def stimulus(samples, window=192, guard=8, enable_at=0, **rows):
    """Stimulus from a list of per-sample line lists, with the channel enabled and ready."""
    count = len(samples)
    columns = {
        "window": np.full((count, LINES), window), "guard": np.full((count, LINES), guard),
        "version": np.zeros(count, int), "ready": np.ones(count, int), "token": np.zeros(count, int),
        "pending_enable": np.zeros(count, int), "cal_enable": np.zeros(count, int),
        "cal_falling": np.zeros(count, int), "flush": np.zeros(count, int),
    }
    columns["token"][enable_at] = 1
    columns["pending_enable"][enable_at] = 1
    for name, values in rows.items():
        columns[name] = np.asarray(values)
    taps = np.array([np.stack(sample) for sample in samples], dtype=np.uint8)
    return capture.CaptureInput(taps=taps, **columns)


def edges(out):
    return [(edge.sample, edge.falling, edge.held, edge.code, edge.late, edge.source) for edge in out.edges]


# Time equation

def test_linear_table():
    table = timing.linear_table()
    assert table[0] == 16 and table[191] == 6024, (table[0], table[191])
    assert all(later >= earlier for earlier, later in zip(table, table[1:]))
    assert max(table) <= timing.TABLE_MAX


def test_straddling_lines():
    # Two lines at code 0 (16, 15) and two late (4081, 4080) average to 0, so the count is C
    values, late = [16, 15, 4081, 4080], [0, 0, 1, 1]
    assert timing.line_sum(values, late) == 0
    assert timing.average(values, late) == 0
    assert timing.period_choice(0) == (0, 0)
    count = 12345
    assert timing.edge_time(count, 0) == count * 4096
    assert timing.edge_time(count, 0, offset=-5) == count * 4096 - 5


def test_rounding_half_up():
    for total, expected in ((0, 0), (1, 0), (2, 1), (5, 1), (6, 2), (-1, 0), (-2, 0), (-3, -1),
                            (-6, -1), (-7, -2), (32764, 8191), (-12288, -3072)):
        assert timing.average([total, 0, 0, 0], [0] * 4) == expected, (total, expected)


def test_period_choice():
    cases = {-3072: (0, 3072), 0: (0, 0), 1: (1, 4095), 4095: (1, 1), 4096: (1, 0),
             4097: (2, 4095), 8191: (2, 1)}
    count = 1000
    for average_value, expected in cases.items():
        assert timing.period_choice(average_value) == expected, average_value
        back, fraction = expected
        assert 0 <= fraction < 4096
        assert timing.edge_time(count, average_value) == (count - back) * 4096 + fraction


def test_time_wrap():
    last = (1 << 46) - 1
    time = timing.edge_time(last, -100, offset=4000)
    assert time == ((last * 4096 + 4100) & records.TIME_MASK) == 4
    assert records.time_before(timing.edge_time(last, 100), time)
    assert not records.time_before(time, timing.edge_time(last, 100))
    assert timing.signed_offset(0x8000) == -32768 and timing.signed_offset(0x7FFF) == 32767


def test_records():
    word = records.tag(1, 5, 0x123456789ABCDEF)
    assert records.decode(word) == {"type": "tag", "falling": 1, "channel": 5, "time": 0x123456789ABCDEF}
    assert records.decode(records.rollover(7))["epoch"] == 7
    overflow = records.decode(records.overflow(3, 1 << 50))
    assert overflow["channel"] == 3 and overflow["count"] == (1 << 48) - 1


def test_offset_rule_and_lane_delay():
    assert timing.apply_offset(100, 100, idle=False) == (100, False)
    assert timing.apply_offset(100, 200, idle=False) == (100, True)
    assert timing.apply_offset(100, 200, idle=True) == (200, False)
    assert timing.lane_delay(0x8000) == 0 and timing.lane_delay(0) == 8 and timing.lane_delay(0x7FFF) == 15
    assert timing.lane_delay(0xFFFF) == 7


def test_coarse_counter():
    counter = timing.CoarseCounter()
    assert counter.count(1000) == 1000
    last = (1 << 46) - 1
    counter.load(100, last - 2)
    assert counter.count(103) == 103 and counter.count(104) == last - 2
    assert counter.count(106) == last and counter.count(107) == 0
    assert counter.rollovers(0, 200) == [(107, 1)]
    # A load to 0 is not a wrap
    counter.load(300, 0)
    assert counter.rollovers(0, 400) == [(107, 1)]


# Capture rules

def test_bubble_filter():
    taps = line(1, [40])
    taps[20] ^= 1
    taps[100] ^= 1
    maps = capture.transitions(capture.bubble_filter(taps))
    assert list(np.flatnonzero(maps[0])) == [40] and not maps[1].any()

    # End taps pass unfiltered
    taps = line(0, [])
    taps[0] = 1
    maps = capture.transitions(capture.bubble_filter(taps))
    assert list(np.flatnonzero(maps[0])) == [0]
    taps = line(0, [])
    taps[191] = 1
    maps = capture.transitions(capture.bubble_filter(taps))
    assert list(np.flatnonzero(maps[1])) == [190]


def test_single_edge_and_late_lines():
    samples = [quiet(), rising(3, 5, None, None), rising(90, 92, 2, 1), quiet(), quiet(), quiet()]
    out = capture.run(stimulus(samples))
    assert edges(out) == [(1, 0, 0, [3, 5, 2, 1], [0, 0, 1, 1], [0, 1, 2, 3])], edges(out)
    assert out.edges[0].cycle == 1 + capture.LATENCY


def test_missing_line_substitution():
    cases = [
        ((None, 7, 8, 9), [7, 7, 8, 9], [1, 1, 2, 3]),
        ((None, None, 8, 9), [8, 9, 8, 9], [2, 3, 2, 3]),
        ((None, None, None, 9), [9, 9, 9, 9], [3, 3, 3, 3]),
        ((4, None, None, None), [4, 4, 4, 4], [0, 0, 0, 0]),
        ((4, 5, None, 6), [4, 5, 6, 6], [0, 1, 3, 3]),
    ]
    for lines, codes, sources in cases:
        samples = [quiet(), rising(*lines), quiet(1), quiet(1), quiet(1)]
        out = capture.run(stimulus(samples))
        assert len(out.edges) == 1, lines
        edge = out.edges[0]
        assert (edge.code, edge.source, edge.missing) == (codes, sources, 1), (lines, edge)
    assert out.missing == 1


def test_dead_time():
    for gap, expected in ((1, 1), (2, 1), (3, 2)):
        samples = [quiet()] * 12
        samples[2] = rising(10, 10, 10, 10)
        samples[2 + gap] = rising(10, 10, 10, 10)
        out = capture.run(stimulus(samples))
        assert len(out.edges) == expected, (gap, edges(out))

    # The other polarity is independent
    samples = [quiet()] * 8
    samples[2] = rising(10, 10, 10, 10)
    samples[3] = [line(0, [10, 30])] * LINES
    out = capture.run(stimulus(samples))
    assert [(edge.sample, edge.falling) for edge in out.edges] == [(2, 0), (3, 1)], edges(out)


def test_window_and_guard():
    # A candidate must lie below W
    for code, expected in ((137, 1), (138, 0)):
        samples = [quiet(), quiet(), rising(code, code, code, code), quiet(1), quiet(1)]
        assert len(capture.run(stimulus(samples, window=138)).edges) == expected, code

    # After a young transition the window is W - G, also when that sample was dead
    for young, expected in ((5, [(1, 3)]), (8, [(1, 3), (4, 134)])):
        samples = [quiet()] * 10
        samples[1] = rising(3, 3, 3, 3)
        samples[2] = rising(133, 133, 133, 133)
        samples[3] = rising(young, young, young, young)
        samples[4] = rising(134, 134, 134, 134)
        out = capture.run(stimulus(samples, window=138, guard=8))
        assert [(edge.sample, edge.code[0]) for edge in out.edges] == expected, (young, edges(out))

    # Guard region: a transition at W - G or above is dropped only after a young one
    samples = [quiet(), rising(4, 4, 4, 4), [line(1, [131])] * LINES, quiet(1), quiet(1)]
    out = capture.run(stimulus(samples, window=138, guard=8, enable_at=2))
    assert not out.edges
    samples[1] = rising(8, 8, 8, 8)
    out = capture.run(stimulus(samples, window=138, guard=8, enable_at=2))
    assert [edge.code[0] for edge in out.edges] == [131]


def test_window_miss():
    samples = [quiet(), quiet(), rising(150, None, None, None), quiet(1), quiet(1)]
    out = capture.run(stimulus(samples, window=140))
    assert not out.edges and out.misses == {2 + capture.LATENCY: 1}

    # No miss when the line showed a transition in the sample before
    samples = [quiet(), rising(60, None, None, None), rising(150, None, None, None), quiet(1)]
    out = capture.run(stimulus(samples, window=140, enable_at=2))
    assert not out.edges and not out.misses

    # No miss when another line gives an edge
    samples = [quiet(), quiet(), rising(150, 10, None, None), quiet(1), quiet(1)]
    out = capture.run(stimulus(samples, window=140))
    assert len(out.edges) == 1 and not out.misses


def test_two_edges_in_one_sample():
    # Pulse high between codes 10 and 30: the falling edge is newer, so the rising edge leaves first
    samples = [quiet(), [line(0, [10, 30])] * LINES, quiet(), quiet(), quiet(), quiet()]
    out = capture.run(stimulus(samples))
    assert [(edge.falling, edge.held, edge.cycle) for edge in out.edges] == [(0, 0, 8), (1, 1, 9)]

    # Low pulse: the falling edge is older and leaves first
    samples = [quiet(1), [line(1, [10, 30])] * LINES, quiet(1), quiet(1), quiet(1), quiet(1)]
    out = capture.run(stimulus(samples))
    assert [(edge.falling, edge.held) for edge in out.edges] == [(1, 0), (0, 1)]

    # Equal keys: rising first
    mixed = [line(1, [10, 14]), line(0, [10, 14]), line(1, [20, 24]), line(0, [20, 24])]
    samples = [quiet(), mixed, quiet(), quiet(), quiet()]
    out = capture.run(stimulus(samples))
    assert out.edges[0].key == out.edges[1].key
    assert [(edge.falling, edge.held) for edge in out.edges] == [(0, 0), (1, 1)]


def test_token_after_held_edge():
    samples = [quiet(), [line(0, [10, 30])] * LINES] + [quiet()] * 12
    token = np.zeros(len(samples), int)
    enable = np.zeros(len(samples), int)
    token[[0, 2]] = 1
    enable[[0, 2]] = 1
    out = capture.run(stimulus(samples, token=token, pending_enable=enable))
    assert out.tokens == [7, 10], out.tokens


def test_enable_and_ready():
    samples = [quiet()] * 12
    samples[2] = rising(10, 10, 10, 10)
    samples[6] = rising(10, 10, 10, 10)
    ready = np.ones(12, int)
    ready[:4] = 0
    out = capture.run(stimulus(samples, ready=ready))
    assert [edge.sample for edge in out.edges] == [6]
    out = capture.run(stimulus(samples, enable_at=4))
    assert [edge.sample for edge in out.edges] == [6]


def test_version_latch():
    samples = [quiet(), rising(5, 5, None, None), rising(90, 90, 4, 4), quiet(), quiet()]
    version = np.array([0, 0, 1, 1, 1])
    out = capture.run(stimulus(samples, version=version))
    assert out.edges[0].version == 0 and out.edges[0].late == [0, 0, 1, 1]


def test_calibration_hits():
    cal = np.ones(8, int)
    samples = [quiet()] * 8
    # New edge at code 2 while an older one sits at code 100: a hit at 2
    samples[1] = [line(1, [2, 50, 100])] * LINES
    # Same edge one sample older: the previous sample had a lower code, no hit
    samples[2] = [line(1, [90, 140, 190])] * LINES
    # A transition that moved in from below code 0
    samples[4] = [line(1, [0])] * LINES
    samples[5] = [line(1, [93])] * LINES
    out = capture.run(stimulus(samples, cal_enable=cal))
    assert [(cycle - capture.LATENCY, codes[0]) for cycle, _, codes in out.cal_hits] == [(1, 2), (4, 0)]


def test_flush():
    samples = [quiet()] * 20
    for sample in (1, 4, 7, 10, 13):
        samples[sample] = rising(10, 10, 10, 10)
    flush = np.zeros(20, int)
    flush[9] = 1
    out = capture.run(stimulus(samples, flush=flush))
    # Sample 1 leaves at cycle 8, samples 4 and 7 are inside at the flush, sample 10 is new
    assert [edge.sample for edge in out.edges] == [1, 10, 13], edges(out)


def test_stimulus_file(tmp):
    rng = np.random.default_rng(3)
    taps = rng.integers(0, 2, size=(5, LINES, TAPS), dtype=np.uint8)
    controls = [capfile.pack_control([192, 100, 7, 1], [8, 0, 31, 3], cycle & 1, 1, cycle == 0, 1, 0, 1, 0)
                for cycle in range(5)]
    path = tmp / "stimulus.hex"
    capfile.write_stimulus(path, taps, controls)
    back = capfile.read_stimulus(path)
    assert (back.taps == taps).all()
    assert back.window[3].tolist() == [192, 100, 7, 1] and back.guard[0].tolist() == [8, 0, 31, 3]
    assert back.version.tolist() == [0, 1, 0, 1, 0] and back.token.tolist() == [1, 0, 0, 0, 0]
    assert back.cal_falling.all() and not back.cal_enable.any()
    # Bit (line * 192 + tap) of the vector is tap (line, tap)
    vector = int(capfile.taps_to_hex(taps[0]), 16)
    assert all(((vector >> (l * TAPS + t)) & 1) == taps[0, l, t] for l in range(LINES) for t in range(TAPS))


def test_channel_tags_straddling():
    # Lines 0 and 1 at code 0 in sample 5, lines 2 and 3 only in sample 6 at code 1
    samples = [quiet()] * 5 + [rising(0, 0, None, None), rising(128, 128, 1, 1)] + [quiet(1)] * 4
    out = capture.run(stimulus(samples))
    edge = out.edges[0]
    assert (edge.sample, edge.code, edge.late) == (5, [0, 0, 1, 1], [0, 0, 1, 1])
    table = [[16] * 192, [15] * 192, [4081] * 192, [4080] * 192]
    counter = timing.CoarseCounter()
    counter.load(0, 1000)
    tags = timing.channel_tags(out.edges, [table, table], counter, offset=0xFFFE, channel=3)
    assert tags[0].time == (1000 + 1) * 4096 - 2 and tags[0].cycle == 5 + 15


# Channel filters and queue

def tag(cycle, falling=0, time=None, number=0):
    return channel.Tag(channel=number, falling=falling, time=cycle * 4096 if time is None else time, cycle=cycle)


def test_per_channel_order():
    tags = channel.in_order([tag(10, time=1000), tag(11, time=990), tag(12, time=1200)])
    assert [item.time for item in tags] == [1000, 1000, 1200]
    # Order holds across the wrap
    tags = channel.in_order([tag(1, time=records.TIME_MASK), tag(2, time=3)])
    assert tags[1].time == 3


def run_filters(tags, settings, others=None, changes=None):
    timeline = channel.Timeline(changes or [(0, settings)])
    level = channel.gate_levels(others or {})
    passed, counters = channel.filter_channel(tags, timeline, level)
    return [item.cycle for item, _ in passed], counters


def test_edge_select_and_counters():
    tags = [tag(10), tag(20, falling=1), tag(30)]
    tags[1].missing = 1
    cycles, counters = run_filters(tags, channel.Settings(enable=1, rising=1, falling=0))
    assert cycles == [10, 30]
    assert (counters.accepted, counters.filtered, counters.missing) == (3, 1, 1)


def test_gate():
    # Gate channel 2 rises at clock 15 and falls at clock 40; an edge in the same clock does not count yet
    others = {2: [tag(15, number=2), tag(40, falling=1, number=2)]}
    settings = channel.Settings(enable=1, gate_enable=1, gate_level=1, gate=2)
    cycles, counters = run_filters([tag(10), tag(15), tag(16), tag(40), tag(41)], settings, others)
    assert cycles == [16, 40] and counters.filtered == 3


def test_dead_time():
    settings = channel.Settings(enable=1, dead_time=5)
    cycles, _ = run_filters([tag(10), tag(15), tag(16), tag(21), tag(22)], settings)
    # 15 is 5 clocks after 10 (dropped); 16 is 6 after (passes); 21 dropped; 22 passes
    assert cycles == [10, 16, 22]


def test_divider():
    settings = channel.Settings(enable=1, divider=3)
    cycles, counters = run_filters([tag(cycle) for cycle in range(10, 80, 10)], settings)
    assert cycles == [10, 40, 70] and counters.filtered == 4

    # An apply that changes N restarts the count
    changes = [(0, settings), (35, channel.Settings(enable=1, divider=2))]
    cycles, _ = run_filters([tag(cycle) for cycle in range(10, 80, 10)], settings, changes=changes)
    assert cycles == [10, 40, 60]


def test_queue_loss_runs():
    queue = channel.ChannelQueue(depth=4)
    for cycle in range(4):
        assert queue.push(tag(cycle))
    for cycle in range(4, 7):
        assert not queue.push(tag(cycle))
    assert queue.lost == 3 and queue.pending()

    # The next tag that enters carries the flag and the run's count
    queue.pop()
    queue.settle()
    assert queue.push(tag(7))
    entries = [queue.pop() for _ in range(4)]
    assert [(entry.tag.cycle, entry.loss, entry.count) for entry in entries] == \
        [(1, 0, 0), (2, 0, 0), (3, 0, 0), (7, 1, 3)]
    assert not queue.pending()


def test_queue_tagless_entry():
    queue = channel.ChannelQueue(depth=4)
    for cycle in range(6):
        queue.push(tag(cycle))
    queue.pop()
    queue.settle()
    assert len(queue.entries) == 3
    queue.pop()
    queue.settle()
    # Two entries left, half the depth: the run is reported by a tagless entry of the last dropped tag
    last = queue.entries[-1]
    assert (last.tagless, last.loss, last.tag.cycle) == (1, 1, 5)
    assert queue.pop().loss == 0 and queue.pop().loss == 0 and queue.pop().count == 2


def test_queue_count_fifo_full():
    queue = channel.ChannelQueue(depth=8)
    for cycle in range(8):
        queue.push(tag(cycle))
    for run in range(5):
        queue.push(tag(10 + run))
        queue.pop()
        queue.push(tag(20 + run))
    # Four runs take the FIFO; the fifth is added to the newest entry and its tag carries no flag
    assert list(queue.counts) == [1, 1, 1, 2]
    assert [entry.loss for entry in queue.entries] == [0, 0, 0, 1, 1, 1, 1, 0]
    assert queue.lost == 5


# Stream

def test_merge_order():
    reference = 1000
    sources = {
        stream.ROLLOVER_SOURCE: [(5000, "rollover")],
        stream.source_of(0): [(5000, "c0a"), (5000, "c0b")],
        stream.source_of(3): [(4999, "c3"), (5000, "c3b")],
        stream.source_of(1): [(5000, "c1")],
    }
    assert stream.merge(sources, reference) == ["c3", "rollover", "c0a", "c0b", "c1", "c3b"]

    # Across the wrap the later time is the smaller number
    sources = {1: [(records.TIME_MASK - 10, "before")], 2: [(4, "after")]}
    assert stream.merge(sources, reference=records.TIME_MASK - 100) == ["before", "after"]


def test_overflow_records():
    tag_record = records.tag(0, 2, 1234)
    entries = [{"record": tag_record, "channel": 2, "loss": 1, "count": 7},
               {"record": records.tag(1, 2, 1300), "channel": 2, "loss": 1, "count": 2, "tagless": 1}]
    out = stream.stream_records(entries)
    assert out == [records.overflow(2, 7), tag_record, records.overflow(2, 2)]


def test_ring_layout_and_bursts():
    base, size = 0x10000, 13
    assert stream.ring_records(size) == 1024
    assert stream.record_address(base, size, 1025) == base + 8

    # Full bursts cover one block with every strobe set
    full = stream.bursts(base, size, 64)
    assert [(burst.address, burst.awlen) for burst in full] == [(base, 15), (base + 256, 15)]
    assert all(strobe == 0xFFFF for burst in full for strobe in burst.strobes)

    # A flush after record 35 and one after 40, then the block is finished
    parts = stream.bursts(base, size, 64, cuts=[35, 40])
    assert [(burst.first, burst.count) for burst in parts] == [(0, 32), (32, 3), (35, 5), (40, 24)]
    assert parts[1].strobes == [0xFFFF, 0x00FF] and parts[1].address == base + 256
    assert parts[2].strobes == [0xFF00, 0xFFFF, 0xFFFF] and parts[2].address == base + 256 + 16
    assert parts[3].address == base + 256 + 64 and parts[3].awlen == 11

    # The tail bounds what may be written
    assert stream.fits(0, 32, 0, size) and stream.fits(992, 32, 0, size)
    assert not stream.fits(1024, 1, 0, size) and stream.fits(1024, 32, 32, size)


def main():
    import tempfile
    tests = [(name, value) for name, value in globals().items() if name.startswith("test_")]
    failed = 0
    with tempfile.TemporaryDirectory() as folder:
        for name, test in tests:
            try:
                if test.__code__.co_argcount:
                    test(Path(folder))
                else:
                    test()
                print(f"PASS {name}")
            except Exception:
                failed += 1
                print(f"FAIL {name}")
                traceback.print_exc()
    print(f"{len(tests) - failed} of {len(tests)} model tests passed")
    print("PASS" if not failed else "FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

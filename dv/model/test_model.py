#!/usr/bin/env python3
"""Model self-tests."""

import sys
import traceback
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from hl_model import (calibration, capfile, capture, channel, compress, guard, histogram, measure,  # noqa: E402
                      records, stream, timing, wander)
from hl_model import herald as herald_model  # noqa: E402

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


def test_filter_dead_time():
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


def test_queue_loss_counts_saturate():
    top = records.LOSS_COUNT_MAX

    # A run that has already dropped 2^48 - 3 tags stops counting at 2^48 - 1
    queue = channel.ChannelQueue(depth=4)
    for cycle in range(4):
        queue.push(tag(cycle))
    queue.run_count = top - 2
    for cycle in range(4, 9):
        assert not queue.push(tag(cycle))
    assert queue.run_count == top
    queue.pop()
    queue.settle()
    assert queue.push(tag(9))
    entries = [queue.pop() for _ in range(4)]
    assert (entries[-1].tag.cycle, entries[-1].loss, entries[-1].count) == (9, 1, top)
    assert records.decode(records.overflow(5, top + 5)) == {"type": "overflow", "channel": 5, "count": top}

    # A run added to the newest entry of a full count FIFO saturates as well
    queue = channel.ChannelQueue(depth=8)
    for cycle in range(8):
        queue.push(tag(cycle))
    for run in range(5):
        if run == 4:
            queue.counts[-1] = top - 1
        for drop in range(3):
            assert not queue.push(tag(10 * run + 10 + drop))
        queue.pop()
        assert queue.push(tag(10 * run + 19))
    assert list(queue.counts) == [3, 3, 3, top]

    # The LOST counter wraps at 2^48 while the reported count saturates
    queue = channel.ChannelQueue(depth=1)
    queue.push(tag(0))
    queue.lost = top
    assert not queue.push(tag(1)) and queue.lost == 0 and queue.run_count == 1


def test_loss_accounting_of_saturated_counts():
    top = records.LOSS_COUNT_MAX

    # 2^48 + 4 tags lost between two tags and reported as 2^48 - 1
    lost = range(1, top + 6)
    written = [("tag", 0), ("overflow", top), ("tag", top + 6)]
    account = stream.account_loss(written, lost, top + 6)
    assert account.late == [] and account.saturated == 1 and account.reported == top + 5
    assert not account.early and not account.tail_lost

    # One short of saturation the same report is late
    account = stream.account_loss([("tag", 0), ("overflow", top - 1), ("tag", top + 6)], lost, top + 6)
    assert account.late == [(top + 6, top + 5, top - 1)] and account.saturated == 0

    # A saturated tagless entry covers every drop at the end of the stream
    account = stream.account_loss([("tag", 0), ("overflow", top)], lost, top + 5)
    assert account.late == [] and account.reported == top + 5 and account.tail_lost and account.tail_reported

    # A report before the saturated one is still owed in full
    lost = range(1, top + 4)
    written = [("tag", 0), ("overflow", 3), ("tag", 4), ("overflow", top), ("tag", top + 9)]
    account = stream.account_loss(written, lost, top + 9)
    assert account.late == [] and account.reported == top + 3 and not account.early
    written[1] = ("overflow", 2)
    account = stream.account_loss(written, lost, top + 9)
    assert account.late == [(4, 3, 2)] and account.reported == top + 3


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
    assert stream.ring_slot(size, 1025) == 1 and stream.ring_slot(stream.RING_SIZE_RESET, 1023) == 1023


def test_merge_across_wrap_and_order_faults():
    # The marker has time 0, so it leaves after the last time before the wrap and ahead of channel 0
    sources = {
        stream.ROLLOVER_SOURCE: [(stream.ROLLOVER_TIME, "marker")],
        stream.source_of(0): [(records.TIME_MASK - 5, "c0a"), (3, "c0b")],
        stream.source_of(1): [(0, "c1")],
    }
    assert stream.merge(sources, records.TIME_MASK - 10) == ["c0a", "marker", "c1", "c0b"]
    assert stream.order_faults([0, 1, 3, 2, 4, 4, 5]) == [(3, 2, 3), (5, 4, 4)]
    assert stream.order_faults([]) == []


def queue_stream(seed, depth=8, cycles=3000):
    """Drive one queue at random rates and return its written stream, the lost positions and the last one.

    A tag's position is its cycle, read back from the time of its record.
    """
    rng = np.random.default_rng(seed)
    queue = channel.ChannelQueue(depth=depth)
    entries = []
    lost = []
    last = None
    in_rate = out_rate = 0.5
    for cycle in range(cycles):
        if cycle % 200 == 0:
            in_rate, out_rate = rng.choice([(0.9, 0.3), (0.5, 0.5), (0.2, 0.8), (1.0, 0.05)])
        if queue.entries and rng.random() < out_rate:
            entries.append(queue.pop())
        queue.settle()
        if cycle < cycles - 400 and rng.random() < in_rate:
            last = cycle
            if not queue.push(tag(cycle, number=3)):
                lost.append(cycle)
    while queue.entries or queue.pending():
        if queue.entries:
            entries.append(queue.pop())
        queue.settle()
    merged = [{"record": records.tag(entry.tag.falling, entry.tag.channel, entry.tag.time), "channel": 3,
               "loss": entry.loss, "count": entry.count, "tagless": entry.tagless} for entry in entries]
    written = []
    for record in stream.stream_records(merged):
        fields = records.decode(record)
        if fields["type"] == "overflow":
            written.append(("overflow", fields["count"]))
        else:
            written.append(("tag", fields["time"] // 4096))
    return written, lost, last


def test_loss_accounting_of_the_queue():
    early = 0
    for seed in range(6):
        written, lost, last = queue_stream(seed)
        assert lost
        account = stream.account_loss(written, lost, last)
        assert account.late == [] and account.reported == len(lost)
        assert account.tail_reported or not account.tail_lost
        early += account.early

        # A missing overflow record, one moved behind its tag and a short count are each found
        first = next(index for index, item in enumerate(written) if item[0] == "overflow")
        account = stream.account_loss(written[:first] + written[first + 1:], lost, last)
        assert account.late or account.reported != len(lost)
        if first + 1 < len(written) and written[first + 1][0] == "tag":
            moved = written[:first] + [written[first + 1], written[first]] + written[first + 2:]
            assert stream.account_loss(moved, lost, last).late
        short = written[:first] + [("overflow", written[first][1] - 1)] + written[first + 1:]
        account = stream.account_loss(short, lost, last)
        assert account.late or account.reported != len(lost)
    assert early, "no seed filled the count FIFO"


def test_loss_accounting_of_a_tagless_tail():
    # Drops at the end can only be reported by a tagless entry, whose record comes last
    written = [("tag", 0), ("tag", 1), ("overflow", 2)]
    account = stream.account_loss(written, [2, 3], 3)
    assert account.late == [] and account.reported == 2 and account.tail_lost and account.tail_reported
    account = stream.account_loss(written[:2], [2, 3], 3)
    assert account.tail_lost and not account.tail_reported and account.reported == 0

    # A late report is listed once and the count taken as caught up
    account = stream.account_loss([("tag", 0), ("tag", 3), ("overflow", 2), ("tag", 5)], [1, 2], 5)
    assert account.late == [(3, 2, 0)] and account.reported == 4 and account.early


def test_overflow_targets():
    written = [("tag", 1), ("overflow", 1), ("tag", 2), None, ("tag", 1), ("overflow", 2), ("overflow", 1),
               ("overflow", 4)]
    assert stream.overflow_targets(written) == {1: 4, 5: 2, 6: 4, 7: None}


def test_unwritten_positions():
    assert stream.unwritten_after_stop([0, 1, 2, 5, 7], {0, 1, 3}) == {5, 7}
    assert stream.unwritten_after_stop([0, 1], set()) == {0, 1}
    assert stream.unwritten_across_reset(range(10), [1, 2], [6, 8]) == {3, 4, 5}
    assert stream.unwritten_across_reset(range(6), [], []) == set(range(6))
    assert stream.unwritten_across_reset(range(6), [3], []) == {4, 5}


# Heralded filters

TOP = 1 << 58
WINDOW = "window"
FIRST = "first"


def hf(herald, filtered, *modes, width=1000):
    """Enabled filter settings from channel lists."""
    return herald_model.FilterSettings(enable=1, window=int(WINDOW in modes), first=int(FIRST in modes),
                                       herald_mask=sum(1 << number for number in herald),
                                       filtered_mask=sum(1 << number for number in filtered), width=width)


def c(number, time, count=0, tagless=0):
    """Merged entry of channel number; a count flags it with that loss."""
    return {"record": records.tag(0, number, time), "channel": number, "loss": int(bool(count)), "count": count,
            "tagless": tagless}


def marker(epoch=1):
    return {"record": records.rollover(epoch)}


def overflow(number, count):
    return records.overflow(number, count)


def written(entries):
    return stream.stream_records(entries)


def herald_run(settings, entries, filters=4):
    """The stream writer's records and each filter's (HERALDS, DROPPED) for entries in stream order."""
    bank = herald_model.HeraldFilters(filters)
    bank.apply(list(settings) + [herald_model.FilterSettings()] * (filters - len(settings)))
    out = written(bank.run(entries))
    return out, [(counter.heralds, counter.dropped) for counter in bank.counters]


def test_herald_examples():
    # The specification's table of filter examples, row by row
    window = hf([1], [0], WINDOW)
    rows = [
        ([window], [c(1, 5000), c(0, 5400), c(0, 5999), c(0, 6000), c(1, 6500), c(0, 6600)],
         [c(1, 5000), c(0, 5400), c(0, 5999), c(1, 6500), c(0, 6600)], [(2, 1)]),
        ([window], [c(1, 5000), marker(), c(0, 5400)], [c(1, 5000), marker()], [(1, 1)]),
        ([window], [c(1, TOP - 300), marker(1), c(0, 500), marker(2), c(0, 600)],
         [c(1, TOP - 300), marker(1), c(0, 500), marker(2)], [(1, 1)]),
        ([hf([1], [0], FIRST)], [c(1, 100), c(1, 200), c(0, 300), c(0, 400), c(1, 500), c(0, 600)],
         [c(1, 100), c(1, 200), c(0, 300), c(1, 500), c(0, 600)], [(3, 1)]),
        ([hf([2], [0, 5], WINDOW)], [c(0, 800), c(2, 800), c(5, 800)], [c(2, 800), c(5, 800)], [(1, 1)]),
        ([hf([1], [3], WINDOW)], [c(3, 9000, count=7), c(1, 9100), c(3, 9300, count=2)],
         [c(3, 9000, count=7, tagless=1), c(1, 9100), c(3, 9300, count=2)], [(1, 1)]),
        ([hf([0], [2], WINDOW), hf([2], [3], WINDOW)], [c(2, 100), c(3, 300), c(3, 1200)],
         [c(2, 100), c(3, 300)], [(0, 0), (1, 1)]),
    ]
    for settings, taken, kept, counts in rows:
        out, counters = herald_run(settings, taken)
        assert out == written(kept), (taken, out)
        assert counters[:len(counts)] == counts and all(pair == (0, 0) for pair in counters[len(counts):])

    # The loss row writes its overflow records by themselves and ahead of the passing tag
    out, _ = herald_run(rows[5][0], rows[5][1])
    assert out == [overflow(3, 7), records.tag(0, 1, 9100), overflow(3, 2), records.tag(0, 3, 9300)]


def test_herald_window_edges():
    # W of 0 is an empty window, even at the herald's own time
    taken = [c(0, 1000), c(1, 1000), c(1, 1001)]
    assert herald_run([hf([0], [1], WINDOW, width=0)], taken) == (written(taken[:1]), [(1, 2), (0, 0), (0, 0), (0, 0)])

    # W of 1 keeps only the herald's own time
    assert herald_run([hf([0], [1], WINDOW, width=1)], taken)[0] == written(taken[:2])

    # The widest window, at t_h + W - 1 and t_h + W
    top = (1 << 32) - 1
    taken = [c(0, 1000), c(1, 1000 + top - 1), c(1, 1000 + top)]
    out, counters = herald_run([hf([0], [1], WINDOW, width=top)], taken)
    assert out == written(taken[:2]) and counters[0] == (1, 1)

    # The same at W = 1000 on other channels
    taken = [c(4, 20000), c(6, 20999), c(6, 21000)]
    out, counters = herald_run([hf([4], [6], WINDOW)], taken)
    assert out == written(taken[:2]) and counters[0] == (1, 1)


def test_herald_across_the_wrap():
    # The marker's d of 400 sets Crossed and the window runs on to t_h + W after the wrap
    taken = [c(1, TOP - 400), c(0, TOP - 100), marker(), c(0, 599), c(0, 600), c(0, 700)]
    out, counters = herald_run([hf([1], [0], WINDOW)], taken)
    assert out == written(taken[:4]) and counters[0] == (1, 2)

    # A herald just before the next wrap clears Crossed, so that marker does not close its window
    taken = [c(1, TOP - 300), marker(1), c(0, 100), c(1, TOP - 200), marker(2), c(0, 100), c(0, 799), c(0, 800)]
    out, counters = herald_run([hf([1], [0], WINDOW)], taken)
    assert out == written(taken[:7]) and counters[0] == (2, 1)

    # Without that herald the second marker closes the window
    taken = [c(1, TOP - 300), marker(1), c(0, 100), marker(2), c(0, 100)]
    out, counters = herald_run([hf([1], [0], WINDOW)], taken)
    assert out == written(taken[:4]) and counters[0] == (1, 1)

    # After the marker d runs on past 2^58, so a tag near the herald's time one
    # counter period later closes the window although its time differs by 50
    taken = [c(1, TOP - 300), marker(1), c(0, TOP - 250), c(0, 100)]
    out, counters = herald_run([hf([1], [0], WINDOW)], taken)
    assert out == written(taken[:2]) and counters[0] == (1, 2)


def test_herald_first_and_window():
    # FIRST alone drops a filtered tag before any herald
    taken = [c(0, 10), c(1, 20), c(0, 30), c(0, 40)]
    out, counters = herald_run([hf([1], [0], FIRST)], taken)
    assert out == written(taken[1:3]) and counters[0] == (1, 2)

    # Both bits: at most one filtered tag per herald, the first in the latest window
    taken = [c(0, 50), c(1, 100), c(0, 200), c(0, 300), c(1, 400), c(1, 500), c(0, 1600), c(1, 2000), c(0, 2999),
             c(0, 3000)]
    kept = [c(1, 100), c(0, 200), c(1, 400), c(1, 500), c(1, 2000), c(0, 2999)]
    out, counters = herald_run([hf([1], [0], WINDOW, FIRST)], taken)
    assert out == written(kept) and counters[0] == (4, 4)

    # Neither bit drops nothing but counts the heralds
    taken = [c(0, 50), c(1, 100), c(0, 5000)]
    assert herald_run([hf([1], [0])], taken) == (written(taken), [(1, 0), (0, 0), (0, 0), (0, 0)])


def test_herald_channel_in_both_masks():
    # Channel 2 heralds, so it is never dropped and never counted as dropped
    taken = [c(2, 1000), c(0, 1050), c(0, 1200), c(2, 1300), c(0, 1350), c(2, 9000)]
    out, counters = herald_run([hf([1, 2], [0, 2], WINDOW, width=100)], taken)
    assert out == written([taken[0], taken[1], taken[3], taken[4], taken[5]]) and counters[0] == (3, 1)


def test_herald_shared_channels():
    first = hf([0], [2], WINDOW, width=100)
    second = hf([1], [2], WINDOW, width=100)
    taken = [c(0, 1000), c(2, 1050), c(1, 1100), c(2, 1120), c(0, 1130), c(2, 1140), c(2, 1300)]
    kept = [c(0, 1000), c(1, 1100), c(0, 1130), c(2, 1140)]
    out, counters = herald_run([first, second], taken)
    assert out == written(kept) and counters[:2] == [(2, 2), (1, 2)]

    # The filters' order does not matter
    out, counters = herald_run([second, first], taken)
    assert out == written(kept) and counters[:2] == [(1, 2), (2, 2)]


def test_herald_loss_entries():
    # A dropped flagged tag leaves its overflow record, next to flagged tags that are written
    settings = [hf([1], [0, 3], WINDOW)]
    taken = [c(0, 4000, count=5), c(1, 4000, count=3), c(3, 4000, count=2), c(3, 5000, count=6), c(3, 5001),
             c(3, 5002, count=9, tagless=1)]
    out, counters = herald_run(settings, taken)
    assert out == [overflow(0, 5), overflow(1, 3), records.tag(0, 1, 4000), overflow(3, 2), records.tag(0, 3, 4000),
                   overflow(3, 6), overflow(3, 9)]
    assert counters[0] == (1, 3)

    # A tagless entry on a herald channel neither heralds nor counts, and it closes an open window
    taken = [c(1, 100, count=4, tagless=1), c(0, 200)]
    assert herald_run(settings, taken) == ([overflow(1, 4)], [(0, 1), (0, 0), (0, 0), (0, 0)])
    bank = herald_model.HeraldFilters(1)
    bank.apply(settings)
    bank.step(herald_model.TAG, 1, 100)
    bank.step(herald_model.TAGLESS, 5, 1100)
    assert not bank.state[0].open
    # A tagless entry inside the window leaves it open
    bank.step(herald_model.TAG, 1, 2000)
    bank.step(herald_model.TAGLESS, 5, 2999)
    assert bank.state[0].open


def test_herald_settings_and_resets():
    settings = hf([1], [0], WINDOW, FIRST)
    others = [herald_model.FilterSettings()] * 3
    bank = herald_model.HeraldFilters(4)
    bank.apply([settings] + others)

    def take(*entries):
        return written(bank.run(list(entries)))

    # An accepted counter load between a herald and its filtered tags restarts the filter
    assert take(c(1, 5000)) == written([c(1, 5000)])
    bank.load()
    assert take(c(0, 5100)) == []
    assert (bank.counters[0].heralds, bank.counters[0].dropped) == (1, 1)

    # An apply that leaves the settings unchanged keeps the state, one that changes W starts again
    take(c(1, 6000))
    bank.apply([settings] + others)
    assert take(c(0, 6100)) == written([c(0, 6100)])
    take(c(1, 7000))
    bank.apply([herald_model.FilterSettings(**{**settings.__dict__, "width": 2000})] + others)
    assert take(c(0, 7100)) == []

    # A change to another filter keeps this one's state
    take(c(1, 8000))
    bank.apply([bank.settings[0], hf([3], [4])] + others[1:])
    assert take(c(0, 8100)) == written([c(0, 8100)])

    # A channel soft reset keeps everything
    take(c(1, 9000))
    bank.channel_reset()
    assert take(c(0, 9100)) == written([c(0, 9100)])
    assert (bank.counters[0].heralds, bank.counters[0].dropped) == (5, 2)

    # A DMA soft reset starts again and clears the counters
    take(c(1, 10000))
    bank.dma_reset()
    assert take(c(0, 10100)) == [] and (bank.counters[0].heralds, bank.counters[0].dropped) == (0, 1)

    # A disabled filter passes everything and counts nothing; enabling it again starts with no herald seen
    take(c(1, 11000))
    bank.apply([herald_model.FilterSettings(**{**bank.settings[0].__dict__, "enable": 0})] + bank.settings[1:])
    assert take(c(0, 11100), c(1, 11200)) == written([c(0, 11100), c(1, 11200)])
    assert (bank.counters[0].heralds, bank.counters[0].dropped) == (1, 1)
    bank.apply([settings] + bank.settings[1:])
    assert take(c(0, 11300)) == []

    # rst_n resets settings, state and counters
    bank.reset()
    assert not bank.active and take(c(0, 12000)) == written([c(0, 12000)])
    assert all((counter.heralds, counter.dropped) == (0, 0) for counter in bank.counters)

    # The counters wrap at 2^48
    bank.apply([settings] + others)
    bank.counters[0].heralds = bank.counters[0].dropped = herald_model.COUNTER_MASK
    take(c(1, 13000), c(0, 14000))
    assert (bank.counters[0].heralds, bank.counters[0].dropped) == (0, 0)


def test_herald_disabled_stream_unchanged():
    rng = np.random.default_rng(11)
    entries = []
    time = TOP - 50000
    for _ in range(3000):
        time += int(rng.integers(0, 200))
        if time >= TOP:
            time -= TOP
            entries.append(marker())
        entries.append(c(int(rng.integers(0, 16)), time, count=int(rng.integers(1, 9)) * int(rng.random() < 0.05),
                         tagless=int(rng.random() < 0.02)))
    for entry in entries:
        if "tagless" in entry:
            entry["tagless"] &= entry["loss"]
    plain = written(entries)
    assert herald_run([], entries)[0] == plain

    # Enabled filters with neither bit set leave the stream as it is
    out, counters = herald_run([hf([1, 2], [0, 3, 4]), hf([5], [5, 6])], entries)
    assert out == plain and all(dropped == 0 for _, dropped in counters)

    # A build without filters passes everything and takes no settings
    bank = herald_model.HeraldFilters(0)
    bank.apply([])
    assert written(bank.run(entries)) == plain


def test_herald_registers():
    # A build without filters answers SLVERR on the whole block
    assert herald_model.build_filters(0x4811_8000) == 0 and herald_model.build_filters(0x4811_8004) == 4
    registers = herald_model.FilterRegisters(0)
    assert registers.write(0x00C00, 7) == herald_model.RESPONSE_SLVERR
    assert registers.read(0x00C00, [])[0] == herald_model.RESPONSE_SLVERR and registers.pending() == []
    assert herald_model.in_filter_range(0x00C00) and not herald_model.in_filter_range(0x00BFC)

    # Filters above the build's count answer SLVERR
    registers = herald_model.FilterRegisters(2, channels=4)
    assert registers.write(0x00C40, 1) == herald_model.RESPONSE_SLVERR
    assert registers.write(0x00C3C, 1) == herald_model.RESPONSE_OKAY

    # Unlisted bits and mask bits above CHANNELS - 1 read as 0, and wstrb is honoured byte by byte
    registers.write(0x00C20, 0xFF)
    registers.write(0x00C24, 0xFFFF_FFF2)
    registers.write(0x00C2C, 0x1234_5678)
    registers.write(0x00C2C, 0xAABB_CCDD, strobe=0b0101)
    counters = [herald_model.FilterCounters(), herald_model.FilterCounters(heralds=(5 << 32) | 9, dropped=3)]
    assert registers.read(0x00C20, counters)[:2] == (0, 7)
    assert registers.read(0x00C24, counters)[:2] == (0, 0x2)
    assert registers.read(0x00C2C, counters)[:2] == (0, 0x12BB_56DD)
    assert registers.read(0x00C30, counters) == (0, 9, 5) and registers.read(0x00C38, counters) == (0, 3, 0)
    pending = registers.pending()
    assert pending[1] == herald_model.FilterSettings(enable=1, window=1, first=1, herald_mask=2, width=0x12BB_56DD)

    # Counter registers ignore writes
    assert registers.write(0x00C30, 1) == herald_model.RESPONSE_OKAY and registers.read(0x00C30, counters)[1] == 9


# Wander statistics

def wander_walk(rng, count, kind):
    """A TE sequence of one shape: ramps that fill and empty the deques, steps and noise."""
    if kind == "ramp":
        steps = np.full(count, 7)
        steps[count // 2:] = -5
    elif kind == "sawtooth":
        steps = np.where((np.arange(count) // 1200) % 2 == 0, 3, -4)
        steps[1500] = -50000
        steps[3100] = 90000
    elif kind == "noise":
        steps = rng.integers(-1000, 1000, count)
    else:
        steps = rng.integers(-300, 301, count) + np.where(rng.random(count) < 0.01, rng.integers(-10 ** 6, 10 ** 6, count), 0)
    return np.cumsum(steps) + rng.integers(-10 ** 7, 10 ** 7)


def test_wander_statistics_against_textbook():
    rng = np.random.default_rng(11)
    period = 1 << 22
    for kind in ("ramp", "sawtooth", "noise", "jumps"):
        te = wander_walk(rng, 5200, kind)
        # Raw values that unwrap back to the walk, with missing windows in between
        raws = []
        for value in te:
            while rng.random() < 0.05:
                raws.append(None)
            raws.append(int(value) % period + 5)
        results = wander.history(raws, period)
        valid = [raw for raw in raws if raw is not None]
        unwrapped = wander.brute_unwrap(valid, period)
        assert unwrapped == [int(value) - int(te[0]) + valid[0] for value in te]
        checks = sorted({1, 2, 3, 4, 7, 61, 1001, 3000, 3001, 4096, 4097, 5000, len(raws)})
        for windows in checks:
            got = results[windows]
            count = sum(1 for raw in raws[:windows] if raw is not None)
            x = unwrapped[:count]
            assert got.samples == count and got.missing == windows - count, (kind, windows)
            assert got.te == (x[-1] if x else 0)
            steps = [later - earlier for earlier, later in zip(x, x[1:])]
            assert got.tie_sum == sum(steps) and got.tie_squares == sum(step * step for step in steps)
            for n in wander.WINDOWS:
                assert got.mtie[n] == wander.brute_mtie(x, n), (kind, windows, n)
                if n <= 100 or windows in (4097, len(raws)):
                    assert (got.tdev_sum[n], got.tdev_count[n]) == wander.brute_tdev(x, n), (kind, windows, n)


def test_wander_unwrap_bounds():
    for period in (1000, 1001, 0, 7):
        half = period >> 1
        for step in (-half - 2, -half - 1, -half, -half + 1, period - half - 1, period - half, period - half + 1):
            start = 5000
            raws = [start, start + step]
            engine = wander.Wander(period)
            for raw in raws:
                engine.step(raw)
            corrected = step + period if step < -half else step - period if step >= period - half else step
            assert engine.te == start + corrected and engine.tie_sum == corrected, (period, step)
            assert -half <= corrected < period - half or period == 0


def test_wander_window_rules():
    control = wander.Control(enable=1, tested=3, tested_falling=1, reference=5, reference_falling=0)
    tau0 = 8192
    span = tau0 * 4096
    # Ticks straddle the 58-bit wrap
    start = ((1 << 46) - 3 * tau0 // 2) & wander.COUNT_MASK
    t = [wander.tick(start, tau0, index) for index in range(6)]
    assert t[2] < t[1]
    events = [
        (5, 0, t[0]), (3, 1, t[0] + 10), (3, 1, t[0] + 5), (5, 0, t[0] + 2),      # window 0: 5
        (3, 1, t[1] + 3), (5, 1, t[1] + 4), (5, 0, t[1] + 9), (3, 0, t[1] + 10),  # window 1: none tested after
        (5, 0, (t[2] - 1) & wander.TIME_MASK), (3, 1, t[2]),                      # window 1 ends, window 2 missing
        (5, 0, t[3] + 100), (3, 1, t[3] + 100),                                   # window 3: 0
        (5, 0, t[4] + 1), (3, 1, t[4] + span - 1), (5, 0, t[4] + 50),             # window 4: span - 2
        (5, 0, (t[0] - 1) & wander.TIME_MASK), (3, 1, t[0] + 2 * span * 1000),
    ]
    raws = wander.raw_samples(events, control, start, tau0, 5)
    assert raws == [5, None, None, 0, span - 2], raws
    assert wander.raw_samples_brute(events, control, start, tau0, 5) == raws
    # One channel in both roles: the reference edge is also the tested one
    same = wander.Control(enable=1, tested=5, tested_falling=0, reference=5, reference_falling=0)
    assert wander.raw_samples(events, same, start, tau0, 5)[0] == 0

    # Random events against the rule's own words
    rng = np.random.default_rng(5)
    for trial in range(20):
        start = int(rng.integers(0, 1 << 46))
        origin = wander.tick(start, tau0, 0)
        events = [(int(rng.integers(0, 3)), int(rng.integers(0, 2)),
                   (origin + int(rng.integers(-span, 7 * span))) & wander.TIME_MASK) for _ in range(60)]
        control = wander.Control(enable=1, tested=int(rng.integers(0, 3)), tested_falling=int(rng.integers(0, 2)),
                                 reference=int(rng.integers(0, 3)), reference_falling=int(rng.integers(0, 2)))
        assert (wander.raw_samples(events, control, start, tau0, 6)
                == wander.raw_samples_brute(events, control, start, tau0, 6)), trial


def test_wander_registers():
    assert wander.tau0_clocks(wander.TAU0_RESET) == 480000
    assert wander.tau0_written(5) == 8192 and wander.tau0_written(0x06000005) == 0x06002000
    assert wander.tau0_clocks(0x07002000) == 8192 and wander.tau0_clocks(0x06002000) == 16000000
    assert wander.start_count((1 << 46) - 10) == 54
    results = wander.Results(samples=(1 << 40) - 1, missing=3, te=-2, tie_sum=-1 & ((1 << 64) - 1),
                             tie_squares=(1 << 100) + 9, mtie={n: n for n in wander.WINDOWS},
                             tdev_count={n: 2 * n for n in wander.WINDOWS},
                             tdev_sum={n: (1 << 150) + n for n in wander.WINDOWS})
    words = wander.result_registers(results, 9)
    assert words[0x20] == 0xFFFFFFFF and words[0x24] == 0xFF and words[0x28] == 3 and words[0x2C] == 0
    assert words[0x30] == 0xFFFFFFFE and words[0x34] == 0xFFFFFFFF
    assert words[0x38] == 0xFFFFFFFF and words[0x3C] == 0xFFFFFFFF
    assert [words[0x40 + 4 * index] for index in range(4)] == [9, 0, 0, 1 << 4]
    assert words[0x50] == 1000 and words[0x54] == 1000 and words[0x58] == 0 and words[0x5C] == 2000
    assert [words[0x64 + 4 * index] for index in range(5)] == [1000, 0, 0, 0, 1 << 22]
    empty = wander.result_registers(results, 12)
    assert empty[0x50] == 0 and all(empty[offset] == 0 for offset in range(0x54, 0x78, 4))
    assert sorted(words) == list(range(0x20, 0x78, 4))


# Calibration

def test_calibration_tables():
    from hl_model import calibration
    k = 14
    empty = np.zeros(192, dtype=int)
    values, pair = calibration.line_table(empty, k, 8)
    assert values == [0] * 192 and pair == (192, 8)

    # Every hit in one bin: 0 below, 2048 at it, 4096 above
    single = empty.copy()
    single[40] = 1 << k
    values, pair = calibration.line_table(single, k, 8)
    assert values[39] == 0 and values[40] == 2048 and values[41] == 4096 and values[191] == 4096
    assert pair == (49, 8)

    # A window is never past the line
    late = empty.copy()
    late[190] = 1 << k
    assert calibration.line_table(late, k, 31)[1] == (192, 31)

    # Bin centres rounded half up, against exact fractions
    rng = np.random.default_rng(5)
    for k in (14, 18, 24):
        weights = rng.random(150) * np.linspace(0.7, 1.3, 150)
        counts = np.floor(weights / weights.sum() * (1 << k)).astype(int)
        counts[0] += (1 << k) - counts.sum()
        histogram = np.zeros(192, dtype=int)
        histogram[:150] = counts
        values, pair = calibration.line_table(histogram, k, 8)
        below = 0
        for code in range(192):
            exact = (below + histogram[code] / 2) * 4096 / (1 << k)
            assert values[code] == int(np.floor(exact + 0.5)), (k, code, values[code], exact)
            below += histogram[code]
        assert all(later >= earlier for earlier, later in zip(values, values[1:]))
        assert values[-1] == 4096 and pair == (158, 8)


def test_calibration_write_order():
    from hl_model import calibration
    histograms = [np.zeros(192, dtype=int) for _ in range(4)]
    for line in range(4):
        histograms[line][10 + line] = 1 << 14
    writes = calibration.write_sequence(histograms, 14, 5)
    assert len(writes) == 4 * 192 + 4
    assert writes[0] == ("table", 0, 0, 0) and writes[192 + 11] == ("table", 1, 11, 2048)
    assert writes[-4:] == [("window", line, 16 + line, 5) for line in range(4)]


def test_calibration_settings():
    from hl_model import calibration
    config = calibration.Config.from_registers()
    assert (config.k, config.guard, config.settle, config.limit, config.m) == (14, 8, 16, 0, 10)
    config = calibration.Config.from_registers(0x001F1F7F, 0x12345, 7, 0x11F0F)
    assert (config.channel, config.falling, config.source, config.background) == (15, 1, 1, 1)
    assert (config.k, config.guard, config.settle, config.m, config.auto_load) == (24, 31, 0x2345, 20, 1)
    assert calibration.Config.from_registers(0x00000300).k == 14


def test_calibration_hit_counting():
    from hl_model import calibration
    config = calibration.Config.from_registers(0x00080E00, 16, 0)
    n = 1 << 14
    begin = 1000
    samples = np.arange(begin, begin + 3 * n)
    codes = np.stack([samples % 150, samples % 7, np.full(len(samples), 3), samples % 190], axis=1)
    codes[::2, 1] = -1

    # Settle time, then N hits per line; the sparse line ends the run
    counter = calibration.RunCounter(0, config, begin)
    counter.feed(samples, codes)
    assert counter.counts == [n] * 4
    assert counter.end == begin + 16 + 2 * n - 1 - (begin + 16) % 2
    assert counter.histograms[2][3] == n and counter.lines_done == 0xF

    # Fed in two parts, the same result
    split = calibration.RunCounter(0, config, begin)
    split.feed(samples[:5000], codes[:5000])
    split.feed(samples[5000:], codes[5000:])
    assert split.end == counter.end and all((a == b).all() for a, b in zip(split.histograms, counter.histograms))

    # Samples off the source are skipped, and a limit ends the counting
    select_ok = np.ones(len(samples), dtype=bool)
    select_ok[100:200] = False
    limited = calibration.Config.from_registers(0x00080E00, 16, n + 50)
    counter = calibration.RunCounter(0, limited, begin)
    counter.feed(samples, codes, select_ok)
    assert not counter.finished and counter.counts[0] == n + 50 - 16 - 100 and counter.timed_out(begin + n + 49)
    assert not counter.timed_out(begin + n + 48)


def test_calibration_background_order():
    from hl_model import calibration
    enabled = [0] * 16
    for number in (2, 6, 11):
        enabled[number] = 1
    assert calibration.background_channel(enabled, 4) == 6
    assert calibration.background_channel(enabled, 12) == 2
    assert calibration.background_channel(enabled, 6) == 6
    assert calibration.background_channel([0] * 16, 3) is None


def test_calibration_offsets():
    from hl_model import calibration
    Tag = calibration.CalTag
    config = calibration.Config.from_registers(0x00080E10, 0, 0, 0x00000200)
    offsets = {0: 100, 1: -50, 2: 0}
    tags = []
    for event in range(6):
        base = (event * 10 + 20) * 4096
        tags.append(Tag(0, event * 10 + 21, 1, base + 100))
        tags.append(Tag(1, event * 10 + 22, 1, base + 300 - 50 + event))
        # A rising tag and a tag too far away are not used
        tags.append(Tag(2, event * 10 + 21, 0, base))
        tags.append(Tag(2, event * 10 + 23, 1, base + 3000))
    proposals, completed, timed_out, end, pairs = calibration.offset_run(config, 0, [1, 2], tags, offsets)
    # d = 300 - 50 - 100 + event; four pairs, mean (4 * 150 + 6 + 2) >> 2 = 152
    assert proposals == {1: -50 - 152} and list(completed) == [1] and pairs[2] == 0
    assert end is None and not timed_out

    # M = 0 takes the first pair
    config = calibration.Config.from_registers(0x00080E10, 0, 0, 0x00000000)
    tags = [Tag(0, 10, 1, 10 * 4096), Tag(1, 11, 1, 10 * 4096 + 300)]
    proposals, *_ = calibration.offset_run(config, 0, [1], tags, {0: 0, 1: 0})
    assert proposals == {1: -300}

    # Two reference tags in reach lie within four periods of each other, so the pair is left out
    tags = [Tag(0, 10, 1, 10 * 4096), Tag(0, 12, 1, 10 * 4096 + 500), Tag(1, 11, 1, 10 * 4096 + 300)]
    run = calibration.offset_run_detail(config, 0, [1], tags, {0: 0, 1: 0})
    assert run.proposals == {} and run.failed == {1: 11} and run.close_count == 1 and run.end == 11

    # Negative means round half up, and proposals saturate
    config = calibration.Config.from_registers(0x00080E10, 0, 0, 0x00000100)
    tags = [Tag(0, 10, 1, 40960), Tag(1, 10, 1, 40960 - 3), Tag(0, 20, 1, 81920), Tag(1, 20, 1, 81920 - 2)]
    proposals, *_ = calibration.offset_run(config, 0, [1], tags, {0: 0, 1: 0})
    assert proposals == {1: 2}
    tags = [Tag(0, cycle, 1, 4096 * cycle + 32000) for cycle in (10, 20)]
    tags += [Tag(1, cycle, 1, 4096 * cycle - 1000 + 32767) for cycle in (10, 20)]
    proposals, *_ = calibration.offset_run(config, 0, [1], tags, {0: 32000, 1: 32767})
    assert proposals == {1: 32767}


def test_calibration_close_tags():
    from hl_model import calibration
    Tag = calibration.CalTag
    config = calibration.Config.from_registers(0x00080E10, 0, 0, 0x00000300)

    # Falling edges every ten clocks on the reference and two channels, channel 1 two LSB late
    tags = []
    for cycle in range(10, 200, 10):
        tags += [Tag(0, cycle, 1, 4096 * cycle), Tag(1, cycle, 1, 4096 * cycle + 2), Tag(2, cycle, 1, 4096 * cycle)]
    # An edge four periods less one LSB after the one at 50 makes both close on channel 1, and the
    # rising edges in between are of the other polarity
    tags += [Tag(1, 54, 1, 4096 * 50 + 2 + 16383), Tag(1, 52, 0, 4096 * 52), Tag(1, 51, 0, 4096 * 51)]
    # One exactly four periods after the reference's edge at 90 leaves both alone
    tags.append(Tag(0, 94, 1, 4096 * 94))
    close = calibration.close_tags(tags, 0, 1)
    assert {(tag.channel, tag.cycle) for tag in tags if id(tag) in close} == {(1, 50), (1, 54)}
    run = calibration.offset_run_detail(config, 0, [1, 2], tags, {0: 0, 1: 0, 2: 0})
    # Channel 1 leaves out the pair at 50 and completes at 90; the tag at 54 finds no reference tag
    assert run.completed == {1: 90, 2: 80} and run.left_out == {1: 1, 2: 0} and run.close_count == 1
    assert run.proposals == {1: -2, 2: 0} and run.failed == {} and run.end == 90

    # A close reference tag leaves out the pairs of every channel
    tags.append(Tag(0, 33, 1, 4096 * 33))
    run = calibration.offset_run_detail(config, 0, [1, 2], tags, {0: 0, 1: 0, 2: 0})
    assert run.left_out == {1: 2, 2: 1} and run.close_count == 3
    assert run.completed == {1: 100, 2: 90} and run.end == 100

    # Edges every two clocks are all close: 2^M pairs left out fail the channel, which gets no proposal,
    # and pairs are no longer counted once their channel has failed
    config = calibration.Config.from_registers(0x00080E10, 0, 0, 0x00000100)
    tags = [Tag(number, cycle, 1, 4096 * cycle) for cycle in range(10, 40, 2) for number in (0, 1)]
    tags += [Tag(number, cycle, 1, 4096 * cycle) for cycle in (50, 60) for number in (0, 2)]
    run = calibration.offset_run_detail(config, 0, [1, 2], tags, {0: 0, 1: 0, 2: 0})
    assert run.failed == {1: 12} and run.completed == {2: 60} and run.proposals == {2: 0}
    assert run.close_count == 2 and run.left_out == {1: 2, 2: 0} and run.end == 60
    assert calibration.offset_run(config, 0, [1, 2], tags, {0: 0, 1: 0, 2: 0})[0] == {2: 0}


def test_capture_span_matches_capture():
    from hl_model import calibration
    rng = np.random.default_rng(3)
    samples = []
    for _ in range(400):
        if rng.random() < 0.4:
            samples.append(quiet())
        else:
            code = int(rng.integers(0, 180))
            samples.append(rising(*(code + int(rng.integers(0, 8)) for _ in range(LINES))) if rng.random() < 0.5
                           else falling(*(code + int(rng.integers(0, 8)) for _ in range(LINES))))
    stimulus_in = stimulus(samples, window=150, guard=6, cal_enable=np.ones(len(samples), int))
    reference = capture.run(stimulus_in)
    taps = stimulus_in.taps
    listed = [index for index in range(len(samples)) if (taps[index] != taps[index][:, :1]).any()]
    span = calibration.capture_span(lambda index: taps[index] if 0 <= index < len(samples) else None, 1,
                                    len(samples) - 2, lambda index: [(150, 6)] * LINES, lambda index: 0,
                                    lambda index: True, cal_of=lambda index: 0, samples=listed)
    expected = [(edge.sample, edge.falling, edge.held, edge.code, edge.late) for edge in reference.edges
                if 1 <= edge.sample <= len(samples) - 2]
    found = [(edge.sample, edge.falling, edge.held, edge.code, edge.late) for edge in span.edges]
    assert found == expected, (found[:5], expected[:5])
    hits = [(cycle - capture.LATENCY, [code if hit else -1 for hit, code in zip(flags, codes)])
            for cycle, flags, codes in reference.cal_hits if 1 <= cycle - capture.LATENCY <= len(samples) - 2]
    assert span.cal_hits == hits


# Histograms, coincidences and measurement

def bus(*items):
    """Bus events from (time, channel, falling) in bus order."""
    return [histogram.BusEvent(time=time & records.TIME_MASK, channel=channel, falling=falling, order=number)
            for number, (time, channel, falling) in enumerate(items)]


def test_histogram_bin_steps():
    assert histogram.bin_of(1000, 1000, 0, 0) == ("hits", 0)
    assert histogram.bin_of(1000, 1300, 301, 0) == ("underflow", None)
    assert histogram.bin_of(1000, 1300, 300, 0) == ("hits", 0)
    assert histogram.bin_of(0, 16384 * 8 - 1, 0, 3) == ("hits", 16383)
    assert histogram.bin_of(0, 16384 * 8, 0, 3) == ("overflow", None)
    # The difference is taken modulo 2^58 across the wrap
    assert histogram.bin_of(records.TIME_MASK - 9, 5, 0, 0) == ("hits", 15)
    # The offset is unsigned and the excess 59 bits wide
    assert histogram.bin_of(0, 5, 0xFFFFFFFF, 0) == ("underflow", None)


def test_histogram_order_and_saturation():
    settings = histogram.BankSettings(start_channel=0, start_falling=0, stop_mask=0b111, stop_rising=1, stop_falling=1)
    # Equal times: the start goes first, so the stop bins at 0; the stop on the start channel is a stop first
    events = bus((100, 1, 0), (100, 0, 0), (150, 2, 1), (180, 0, 0), (190, 1, 1))
    bins, counters = histogram.run_bank(events, settings, 0, 1 << 20)
    assert bins == {0: 1, 50: 1, 80: 1, 10: 1}, bins
    assert counters.hits == 4 and counters.no_start == 1
    # A stop before the first start, and one outside the interval
    settings = histogram.BankSettings(start_channel=0, stop_mask=0b110, stop_rising=1, stop_falling=1)
    events = bus((90, 1, 0), (100, 0, 0), (120, 1, 0), (400, 1, 0))
    bins, counters = histogram.run_bank(events, settings, 95, 300)
    assert bins == {20: 1} and counters.no_start == 0 and counters.hits == 1
    bins, counters = histogram.run_bank(events, settings, 0, 300)
    assert counters.no_start == 1
    # A full bin stays full
    bins, counters = histogram.run_bank(bus((0, 0, 0), (7, 1, 0), (8, 2, 0)), settings, 0, 100,
                                        bins={7: histogram.BIN_MAX})
    assert bins[7] == histogram.BIN_MAX and bins[8] == 1 and counters.saturated == 1
    # The start edge only, and stops arriving before their start
    falling = histogram.BankSettings(start_channel=3, start_falling=1, stop_mask=0b10, stop_rising=1)
    events = bus((500, 1, 0), (480, 3, 0), (470, 3, 1), (510, 1, 1))
    bins, _ = histogram.run_bank(events, falling, 0, 1000)
    assert bins == {30: 1}


def test_histogram_interval_across_wrap():
    settings = histogram.BankSettings(start_channel=0, stop_mask=0b10, stop_rising=1)
    top = 1 << 58
    events = bus((top - 100, 0, 0), (top - 1, 1, 0), (3, 1, 0), (60, 1, 0))
    bins, counters = histogram.run_bank(events, settings, top - 200, 50)
    assert bins == {99: 1, 103: 1} and counters.hits == 2


def test_coincidence_rule():
    both = histogram.CounterSettings(mask=0b11, rising=1, falling=1)
    # Each channel's latest unused edge, all within the window of the last
    events = bus((100, 0, 0), (150, 1, 0), (400, 0, 1), (420, 0, 0), (460, 1, 1), (470, 1, 0))
    assert histogram.count_coincidences(events, both, 50, 0, 1000) == 2
    assert histogram.count_coincidences(events, both, 39, 0, 1000) == 0
    # A window of 0 needs equal times; a one-channel mask counts every edge; an empty mask nothing
    events = bus((100, 0, 0), (100, 1, 0), (200, 0, 0), (201, 1, 0))
    assert histogram.count_coincidences(events, both, 0, 0, 1000) == 1
    assert histogram.count_coincidences(events, histogram.CounterSettings(mask=1, rising=1), 0, 0, 1000) == 2
    assert histogram.count_coincidences(events, histogram.CounterSettings(), 100, 0, 1000) == 0
    # Edge select
    rising = histogram.CounterSettings(mask=0b11, rising=1)
    events = bus((100, 0, 1), (100, 1, 0), (110, 0, 0))
    assert histogram.count_coincidences(events, rising, 20, 0, 1000) == 1
    # All sixteen at one instant
    events = bus(*[(5000, channel, 0) for channel in range(16)])
    assert histogram.count_coincidences(events, histogram.CounterSettings(mask=0xFFFF, rising=1), 0, 0, 10000) == 1


def context(mode, start=(0, 0), stop=(1, 0), ready=(2, 0), **values):
    return measure.ContextSettings(mode=mode, start=measure.Source(*start), stop=measure.Source(*stop),
                                   ready=measure.Source(*ready), **values)


def test_measure_interval():
    settings = context(measure.INTERVAL, limit=100)
    events = bus((100, 1, 0), (200, 0, 0), (250, 0, 0), (300, 1, 0), (310, 1, 0), (400, 0, 0), (400, 1, 0))
    run = measure.run_context(events, settings, 50, 1000)
    assert run.results == [50] and run.host and run.end == 1000
    # An edge that is both start and stop ends the interval and begins the next
    same = context(measure.INTERVAL, stop=(0, 0), limit=100)
    run = measure.run_context(bus((100, 0, 0), (130, 0, 0), (200, 0, 0)), same, 0, 1000)
    assert run.results == [30, 70]
    # Results in order: the run ends at the N-th one, at that event's time
    run = measure.run_context(bus((100, 0, 0), (130, 1, 0), (200, 0, 0), (260, 1, 0)), context(
        measure.INTERVAL, limit=1), 0, 1000)
    assert run.results == [30] and run.limit and run.end == 130
    # The host stop excludes an event at the end time, and the start time includes one
    run = measure.run_context(bus((100, 0, 0), (130, 1, 0), (200, 0, 0), (260, 1, 0)), context(
        measure.INTERVAL, limit=9), 100, 260)
    assert run.results == [30] and run.host and run.start == 100


def test_measure_armed_interval():
    settings = context(measure.ARMED_INTERVAL, limit=100)
    events = bus((10, 0, 0), (20, 1, 0), (30, 2, 0), (35, 2, 0), (40, 1, 0), (50, 0, 0), (55, 0, 0), (60, 2, 0),
                 (70, 1, 0), (80, 0, 0), (90, 1, 0), (100, 2, 0), (100, 0, 0), (110, 1, 0), (120, 2, 0),
                 (120, 1, 0), (130, 0, 0), (140, 1, 0))
    run = measure.run_context(events, settings, 0, 1000)
    assert run.results == [15, 10, 10], run.results
    assert run.cases == {"start while disarmed": 2, "stop while disarmed": 3, "stop while armed": 1,
                           "ready while armed": 2, "ready at the time of a stop": 1,
                           "start at the time of its ready": 1}, run.cases
    # State held at a host stop is discarded, and named
    run = measure.run_context(events[:16], settings, 0, 125)
    assert run.cases["armed or started context at the host stop"] == 1 and run.results == [15, 10]


def test_measure_pulse_period_frequency():
    events = bus((100, 0, 0), (130, 0, 1), (200, 0, 0), (260, 0, 1), (300, 0, 0))
    assert measure.run_context(events, context(measure.PULSE_WIDTH, limit=9), 0, 1000).results == [30, 60]
    assert measure.run_context(events, context(measure.PULSE_WIDTH, start=(0, 1), limit=9), 0,
                               1000).results == [70, 40]
    assert measure.run_context(events, context(measure.PERIOD, limit=9), 0, 1000).results == [100, 100]
    rising = bus(*[(100 * step + step % 3, 0, 0) for step in range(10)])
    assert measure.run_context(rising, context(measure.FREQUENCY, periods=3, limit=9), 0,
                               5000).results == [300, 300, 300]
    assert measure.run_context(rising, context(measure.FREQUENCY, periods=0, limit=9), 0, 5000).results == \
        measure.run_context(rising, context(measure.PERIOD, limit=9), 0, 5000).results


def test_measure_totalize():
    # Gate on channel 2 rising, closed by its falling edge; starts at the opening time count
    level = context(measure.TOTALIZE_LEVEL, limit=9)
    events = bus((50, 0, 0), (90, 2, 1), (100, 2, 0), (100, 0, 0), (150, 0, 0), (200, 2, 1), (200, 0, 0),
                 (250, 2, 0), (300, 2, 1))
    assert measure.run_context(events, level, 0, 1000).results == [2, 0]
    # Windows of 100 LSB: the end is exclusive and a trigger at the end opens the next
    window = context(measure.TOTALIZE_WINDOW, window=100, limit=9)
    events = bus((100, 2, 0), (100, 0, 0), (150, 2, 0), (199, 0, 0), (200, 2, 0), (200, 0, 0), (299, 0, 0),
                 (300, 0, 0))
    assert measure.run_context(events, window, 0, 1000).results == [2, 2]
    # A window that ends at the host stop still counts; one ending after it does not
    assert measure.run_context(events, window, 0, 300).results == [2, 2]
    assert measure.run_context(events, window, 0, 299).results == [2]
    # The window end can be the N-th result
    run = measure.run_context(events, context(measure.TOTALIZE_WINDOW, window=100, limit=1), 0, 1000)
    assert run.results == [2] and run.limit and run.end == 200


def test_measure_results_and_snapshot():
    # OFFSET moves the result and a result beyond 48 bits is not accepted
    events = bus((0, 0, 0), (10, 0, 0), (30, 0, 0), (60, 0, 0))
    top = (1 << 47) - 1
    settings = context(measure.PERIOD, offset=20 - top, limit=9)
    run = measure.run_context(events, settings, 0, 1000)
    assert run.results == [top - 10, top] and run.overrange == 1
    registers = run.registers(sequence=3)
    assert registers[0x40] == (3 << 16) | (1 << 3) | (1 << 5)
    assert registers[0x44] == 2 and run.total == 2 * top - 10
    assert registers[0x50] == 0 and registers[0x4C] == (2 * top - 10) >> 32
    assert registers[0x48] == (2 * top - 10) & 0xFFFFFFFF
    assert run.squares == (top - 10) ** 2 + top ** 2 and registers[0x60] == run.squares >> 96
    assert registers[0x68] == 0x7FFF and registers[0x64] == (top - 10) & 0xFFFFFFFF
    # An empty run and a negative sum
    empty = measure.RunResult().registers()
    assert empty[0x64] == 0xFFFFFFFF and empty[0x68] == 0x7FFF and empty[0x6C] == 0 and empty[0x70] == 0xFFFF8000
    negative = measure.run_context(events, context(measure.PERIOD, offset=100, limit=9), 0, 1000)
    assert negative.total == -240 and negative.registers()[0x50] == 0xFFFFFFFF
    # N of 0 means 2^24, and the count limit ends the run at its last result
    assert context(measure.PERIOD).count_limit == 1 << 24
    assert context(measure.PERIOD, limit=(1 << 24) + 1).count_limit == 1 << 24
    assert measure.run_context(events, context(measure.PERIOD, limit=2), 0, None).end == 30



def test_calibration_start_while_busy():
    busy, clearing, timeout = calibration.STATUS_BUSY, calibration.STATUS_CLEARING, 1 << 3
    # The first START is taken, one while the run counts or clears is ignored
    assert calibration.start_outcome(100, None, [], 1 << 62) == "taken"
    assert calibration.start_outcome(5000, 5100, [], 1 << 62) == "ignored"
    # Past the surely busy time, a read that still shows the clear proves the START came while it ran
    reads = [(5150, busy | clearing | timeout), (5210, busy | clearing | timeout), (5260, timeout)]
    assert calibration.start_outcome(5200, 5100, reads, 5240) == "ignored"
    # A read that shows the unit idle before the START proves it taken
    assert calibration.start_outcome(5300, 5100, reads, 1 << 62) == "taken"
    # Neither read decides
    assert calibration.start_outcome(5200, 5100, [(5150, busy), (5210, busy)], 1 << 62) is None


# Counter load guard

def host_write(edge, address, data, done=None):
    return {"kind": "W", "edge": edge, "address": address, "data": data, "response": 0,
            "done": edge + 3 if done is None else done}


def host_read(edge, address, data):
    return {"kind": "R", "edge": edge, "address": address, "data": data, "response": 0}


def load_verdicts(accesses, origins=(0,)):
    return [(load.edge, load.verdict, load.reasons) for load in guard.LoadGuard(origins).replay(accesses)]


def test_load_guard_runs():
    bank = guard.HST_BASE + 0x100
    context = guard.MSR_BASE + 0x300
    accesses = [
        # Every unit idle after reset, the banks past their clear
        host_write(9000, guard.REG_LOAD, 1),
        # An open bank refuses, and its close leaves it busy until a status read shows it idle
        host_write(9100, bank + guard.HB_CTRL, 0x0E01),
        host_write(9200, guard.REG_LOAD, 1),
        host_write(9300, bank + guard.HB_CTRL, 0x0E00),
        host_write(9304, guard.REG_LOAD, 1),
        host_read(9320, bank + guard.HB_STATUS, 0x2),
        host_write(9400, guard.REG_LOAD, 1),
        host_read(9500, bank + guard.HB_STATUS, 0x0),
        host_write(9600, guard.REG_LOAD, 1),
        # Coincidence counters and the wander run refuse while they run
        host_write(9700, guard.CO_CTRL, 1),
        host_write(9710, guard.WND_CTRL, 0x1031),
        host_write(9720, guard.REG_LOAD, 1),
        host_write(9730, guard.CO_CTRL, 0),
        host_read(9740, guard.CO_STATUS, 0),
        host_write(9750, guard.REG_LOAD, 1),
        host_write(9760, guard.WND_CTRL, 0x1030),
        host_read(9770, guard.WND_STATUS, 0),
        host_write(9780, guard.REG_LOAD, 1),
        # A context may end at its limit: a RUNNING read after the load proves it ran, a later start does not
        host_write(9800, context + guard.CTX_CONTROL, 1),
        host_write(9810, guard.REG_LOAD, 1),
        host_read(9820, context + guard.CTX_STATUS, 0x1),
        host_write(9830, guard.REG_LOAD, 1),
        host_write(9840, context + guard.CTX_CONTROL, 2),
        host_read(9850, context + guard.CTX_STATUS, 0x1),
        host_write(9860, guard.REG_LOAD, 1),
        host_read(9870, context + guard.CTX_STATUS, 0x2),
        host_write(9880, guard.REG_LOAD, 1),
    ]
    verdicts = load_verdicts(accesses)
    assert [verdict for _, verdict, _ in verdicts] == [
        "idle", "refused", "refused", "unknown", "idle", "refused", "refused", "idle", "refused", "unknown",
        "unknown", "idle"], verdicts
    assert verdicts[1][2] == ["bank 1"] and verdicts[3][2] == ["bank 1"]
    assert verdicts[5][2] == ["coincidence counters", "wander unit"] and verdicts[6][2] == ["wander unit"]


def test_load_guard_clears_and_resets():
    accesses = [
        # A bank that is still clearing after reset ignores RUN, so the guard cannot tell
        host_write(100, guard.HST_BASE + guard.HB_CTRL, 1),
        host_write(200, guard.REG_LOAD, 1),
        host_read(300, guard.HST_BASE + guard.HB_STATUS, 0x4),
        host_write(400, guard.REG_LOAD, 1),
        # The analysis soft reset ends every run, and a snapshot request keeps the wander unit busy for a while
        host_write(500, guard.WND_CTRL, 1),
        host_write(600, guard.REG_SOFT_RESET, guard.RESET_ANALYSIS),
        host_write(700, guard.REG_LOAD, 1),
        host_write(800, guard.WND_SNAPSHOT, 1),
        host_write(810, guard.REG_LOAD, 1, done=820),
        host_read(830, guard.WND_STATUS, 0x2),
        host_write(900, guard.REG_LOAD, 1),
        # rst_n ends everything
        host_write(20000, guard.CO_CTRL, 1),
        host_write(30010, guard.REG_LOAD, 1),
    ]
    verdicts = load_verdicts(accesses, origins=(0, 30000))
    assert [verdict for _, verdict, _ in verdicts] == ["unknown", "idle", "idle", "refused", "unknown", "idle"], \
        verdicts


def test_load_guard_close_read_back():
    bank = guard.HST_BASE + 0x200

    def horizon(clock):
        return timing.bus_horizon(clock - 1)

    close = horizon(10002) + histogram.INTERVAL_LEAD
    accesses = [host_write(9900, bank + guard.HB_CTRL, 0x0A0D), host_write(10000, bank + guard.HB_CTRL, 0x0A0C),
                host_write(10005, guard.REG_LOAD, 1), host_read(10040, bank + guard.HB_STATUS, 0),
                host_read(10050, bank + guard.HB_CLOSE_LO, close & 0xFFFFFFFF),
                host_read(10052, bank + guard.HB_CLOSE_HI, close >> 32)]
    loads = guard.LoadGuard((0,)).replay(accesses)
    assert loads[0].verdict == "unknown" and loads[0].closes
    # The horizon reaches CLOSE eight clocks after the request at 10002, so a load up to 10009 finds the bank busy
    checker = guard.LoadGuard((0,))
    assert checker.finalize(loads[0], horizon).verdict == "refused" and loads[0].settled == ["bank 2"]
    late = guard.LoadGuard((0,)).replay(accesses[:2] + [host_write(10010, guard.REG_LOAD, 1)] + accesses[3:])
    assert guard.LoadGuard((0,)).finalize(late[0], horizon).verdict == "unknown"



# Stream compression

def test_compress_example():
    plain = [records.tag(0, 0, 0x100000000), records.tag(1, 3, 0x1000003E8), records.tag(0, 5, 0x1000003E8),
             records.tag(0, 1, 0x1000043E7), records.tag(1, 2, 0x1000083E7), records.tag(1, 0, 0x10000844B),
             records.tag(0, 7, 0x10100844B), records.tag(0, 4, 0x101008450), records.overflow(9, 3),
             records.tag(0, 9, 0x101008464)]
    encoder = compress.encode(plain)
    words = ["0000000100000000", "B07FFF140008C3E8", "C800001922004000", "1C0000010100844B", "D000000004000005",
             "A900000000000003", "D000000009000014"]
    assert [f"{record:016X}" for record in encoder.records()] == words
    assert [item.cause for item in encoder.out] == ["anchor", "triple", "pair", "wide", "single-special",
                                                      "special", "single-flush"]
    assert compress.decode(encoder.records()).records == plain
    assert compress.entries(encoder.records()[1]) == [(1, 3, 1000), (0, 5, 0), (0, 1, 16383)]


def test_compress_off_is_plain():
    plain = [records.tag(0, 1, 5), records.tag(0, 2, 6), records.rollover(1), records.tag(1, 3, 7)]
    encoder = compress.encode(plain, compress=False)
    assert encoder.records() == plain


def test_compress_delta_classes():
    assert compress.delta_class(0) == compress.SHORT
    assert compress.delta_class((1 << 14) - 1) == compress.SHORT
    assert compress.delta_class(1 << 14) == compress.LONG
    assert compress.delta_class((1 << 24) - 1) == compress.LONG
    assert compress.delta_class(1 << 24) == compress.WIDE
    base = records.TIME_MASK - 100
    times = [base, base, base + (1 << 14) - 1, base + 2 * (1 << 14) - 1, base + 2 * (1 << 14) - 1 + (1 << 24) - 1,
             base + 2 * (1 << 14) - 1 + 2 * (1 << 24) - 1, base + (1 << 40)]
    plain = [records.tag(0, index, time) for index, time in enumerate(times)]
    plain.insert(2, records.rollover(7))
    encoder = compress.encode(plain)
    causes = [item.cause for item in encoder.out]
    assert causes == ["anchor", "single-special", "special", "pair", "single-wide", "wide", "wide"], causes
    deltas = [delta for record in encoder.records() for _, _, delta in compress.entries(record)]
    assert deltas == [0, (1 << 14) - 1, 1 << 14, (1 << 24) - 1], deltas
    assert compress.decode(encoder.records()).records == plain


def anchor_prefix(encoder, number):
    """Drive the encoder to record number with the anchor flag clear and no tag held."""
    time = 1 << 30
    while encoder.number < number:
        if encoder.flag:
            encoder.take(records.tag(0, 0, time))
        else:
            encoder.take(records.overflow(15, 1))
    assert not encoder.flag and not encoder.held
    return time


def anchor_case(number, held, middle, after=3):
    """Tags held at record number, then middle (records), then short tags; the causes from the number on."""
    encoder = compress.Encoder(compress=True)
    time = anchor_prefix(encoder, number)
    for _ in range(held):
        time += 10
        encoder.take(records.tag(0, 1, time))
    for item in middle:
        if item == "long":
            time += 1 << 20
            encoder.take(records.tag(0, 2, time))
        elif item == "short":
            time += 10
            encoder.take(records.tag(0, 2, time))
        elif item == "flagged":
            time += 10
            encoder.take(records.overflow(2, 5))
            encoder.take(records.tag(0, 2, time))
        else:
            encoder.take(records.rollover(1))
    for _ in range(after):
        time += 10
        encoder.take(records.tag(0, 3, time))
    encoder.release("flush")
    assert not compress.anchor_faults(encoder.records())
    assert not compress.block_decode_faults(encoder.records())
    return [(item.number, item.cause) for item in encoder.out if item.number >= number]


def test_compress_anchor_cases():
    assert anchor_case(63, 1, ["flagged"]) == [(63, "single-special"), (64, "special"), (65, "anchor"),
                                                 (66, "triple")]
    assert anchor_case(63, 2, ["flagged"]) == [(63, "pair-special"), (64, "special"), (65, "anchor"),
                                                 (66, "triple")]
    assert anchor_case(62, 1, ["flagged"], 0) == [(62, "single-special"), (63, "special"), (64, "anchor")]
    assert anchor_case(63, 2, ["long"], 0) == [(63, "pair-hold"), (64, "anchor")]
    assert anchor_case(63, 2, ["short"], 1) == [(63, "triple"), (64, "anchor")]
    assert anchor_case(63, 1, ["rollover"], 4) == [(63, "single-special"), (64, "special"), (65, "anchor"),
                                                  (66, "triple")]


def random_plain(rng, count, wide=0.02, special=0.03):
    """Plain records in merge order with deltas of every class."""
    out = []
    time = int(rng.integers(0, 1 << 58))
    for _ in range(count):
        draw = rng.random()
        if draw < special:
            out.append(records.overflow(int(rng.integers(0, 16)), int(rng.integers(1, 100))) if rng.random() < 0.7
                       else records.rollover(int(rng.integers(0, 1 << 32))))
            continue
        if draw < special + wide:
            time += int(rng.integers(1 << 24, 1 << 50))
        elif draw < 0.2:
            time += int(rng.integers(1 << 14, 1 << 24))
        else:
            time += int(rng.choice([0, 1, int(rng.integers(0, 1 << 14)), (1 << 14) - 1]))
        out.append(records.tag(int(rng.integers(0, 2)), int(rng.integers(0, 16)), time & records.TIME_MASK))
    return out


def test_compress_random_round_trip():
    rng = np.random.default_rng(22)
    for _ in range(40):
        plain = random_plain(rng, int(rng.integers(1, 400)))
        encoder = compress.encode(plain)
        coded = encoder.records()
        assert compress.decode(coded).records == plain
        assert len(coded) <= len(plain)
        assert not compress.anchor_faults(coded)
        assert not compress.block_decode_faults(coded)
        assert sum(item.tags for item in encoder.out) == sum(1 for record in plain if compress.is_tag(record))


def test_compress_ratio_at_full_rate():
    rng = np.random.default_rng(5)
    time = 0
    plain = []
    for _ in range(30000):
        time += int(rng.integers(0, 2 * 4096))
        plain.append(records.tag(0, int(rng.integers(0, 16)), time))
    coded = compress.encode(plain).records()
    assert compress.decode(coded).records == plain
    assert len(plain) / len(coded) > 2.8, len(plain) / len(coded)


def random_clocks(rng, plain, clears=True):
    """Clock log of the unit's inputs: one or two records a clock with stalls, flushes, clears and mode changes."""
    clocks = []
    position = 0
    mode = 1
    number = 0
    while position < len(plain):
        draw = rng.random()
        clear = int(clears and draw < 0.003)
        if draw > 0.99:
            mode ^= 1
        release = int(rng.random() < 0.02)
        taken = []
        if rng.random() < 0.8:
            taken.append(plain[position])
            position += 1
            if position < len(plain) and not compress.is_tag(taken[0]) and compress.is_tag(plain[position]):
                taken.append(plain[position])
                position += 1
        clocks.append(compress.Clock(number, clear, mode, release, taken, []))
        number += 1
    clocks.append(compress.Clock(number, 0, mode, 1, [], []))
    return clocks


def test_compress_clock_replay():
    rng = np.random.default_rng(7)
    for _ in range(20):
        plain = random_plain(rng, 2000, special=0.05)
        clocks = random_clocks(rng, plain)
        epochs = compress.replay(clocks)
        taken = []
        for item in clocks:
            if item.clear:
                taken.append([])
            elif not taken:
                taken.append([])
            taken[-1].extend(item.taken)
        if clocks[0].clear:
            taken.insert(0, [])
        assert len(epochs) == len(taken)
        for (encoder, _), inputs in zip(epochs, taken):
            # A clear drops the tags still held
            coded = encoder.records()
            dropped = [encoder.full(tag.falling, tag.channel, tag.time) for tag in encoder.held]
            assert compress.decode(coded).records + dropped == inputs
            assert len(coded) <= len(inputs)
            assert not compress.anchor_faults(coded)
            assert not compress.block_decode_faults(coded)


def test_compress_flush_after_its_clock():
    # Two short tags held, a third taken in the clock of the flush: a triple, nothing left held
    tags = [records.tag(0, channel, 100 + 10 * channel) for channel in range(4)]
    clocks = [compress.Clock(0, 1, 1, 0, [], []), compress.Clock(1, 0, 1, 0, [tags[0]], []),
              compress.Clock(2, 0, 1, 0, [tags[1]], []), compress.Clock(3, 0, 1, 0, [tags[2]], []),
              compress.Clock(4, 0, 1, 1, [tags[3]], [])]
    encoder = compress.replay(clocks)[-1][0]
    assert [item.cause for item in encoder.out] == ["anchor", "triple"] and not encoder.held
    assert compress.decode(encoder.records()).records == tags


def test_compress_mode_change_and_clear():
    encoder = compress.Encoder(compress=True)
    encoder.take(records.tag(0, 1, 100))
    encoder.take(records.tag(0, 2, 110))
    encoder.take(records.tag(0, 3, 120))
    encoder.set_mode(False)
    encoder.take(records.tag(0, 4, 130))
    assert [item.cause for item in encoder.out] == ["anchor", "pair-mode", "plain"]
    encoder.set_mode(True)
    encoder.take(records.tag(0, 5, 140))
    encoder.take(records.tag(0, 6, 150))
    assert [item.cause for item in encoder.out][-1] == "anchor" and len(encoder.held) == 1
    encoder.clear()
    assert encoder.number == 0 and not encoder.held and encoder.flag
    encoder.take(records.tag(0, 7, 160))
    assert encoder.out[-1].cause == "anchor" and encoder.out[-1].number == 0


def test_compress_decoder_unknown_reference():
    coded = compress.encode([records.tag(0, 1, 100), records.tag(0, 2, 110), records.tag(0, 3, 120)]).records()
    part = compress.decode(coded[1:])
    assert part.unknown == [0] and not part.records
    assert compress.anchor_faults(coded[1:]) == [(0, coded[1])]
    assert compress.decode([(1 << 63) | (6 << 60)]).skipped == 1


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

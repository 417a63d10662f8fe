"""Checks of top-reset-pulse: the reads after each rst_n pulse against the register tables, and every unit's
results in each generation from its own reset against the model."""

import bisect
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import check_analysis  # noqa: E402
import check_cal  # noqa: E402
import check_wander  # noqa: E402
from hl_check import read_host_log  # noqa: E402
from hl_model import calibration, capture  # noqa: E402

TEST = "reset-pulse"
LINES = capture.LINES
FULL = 0xFFFFFFFF
RESP_OKAY = 0
RESP_SLVERR = 2

# Build checked by the test: sixteen channels, every unit, four banks
HST_BANKS = 4
BUILD_ID = 0x48 << 24 | 0x11 << 16
BUILD_MASK = 0xFFFFFFF8

REG_BUILD_ID = 0x00000
REG_STATUS = 0x00010
REG_IRQ_STATUS = 0x00014
REG_COARSE_LO = 0x00020
REG_CHANNEL_BASE = 0x00100
REG_CHANNEL_STRIDE = 0x40
CAL_BASE = 0x00800
CAL_CTRL = 0x00800
CAL_CONFIG = 0x00804
CAL_SETTLE = 0x00808
CAL_TIME_LIMIT = 0x0080C
CAL_STATUS = 0x00814
CAL_LINE_COUNT0 = 0x00818
CAL_RUN_COUNT = 0x00828
CAL_DONE_MASK = 0x0082C
CAL_TIMEOUT_MASK = 0x00830
CAL_STATUS_TIMEOUT = 1 << 3
CAL_STATUS_CLEARING = 1 << 4
MSR_BASE = 0x01000
HST_BASE = 0x02000
CO_BASE = 0x02800
WND_BASE = 0x03000
BIN_BASE = 0x40000

# The calibration histograms clear in clocks 0 to 190 after rst_n, and a START during the clear
# begins its run in cycle 193
CAL_CLEAR_LAST = 190
CAL_BEGIN_AFTER_RESET = 193
CAL_BEGIN_AFTER_START = 5
# A bank clears its bins in clocks 0 to BINS / 2 - 1 after rst_n
BANK_CLEAR_CLOCKS = 8192
# A read is answered within this many clocks of the clock in which the register was read
READ_SPREAD = 16


def handles(test_name):
    return test_name == TEST


# Register tables of the interface specification: reset value, bits compared, and for a register that
# reads back what is written, the bits a write keeps

class Register:
    def __init__(self, reset, mask=FULL, written=None):
        self.reset = reset
        self.mask = mask
        self.written = written


def register_table(channels):
    table = {}

    def add(address, reset, mask=FULL, written=None):
        table[address] = Register(reset, mask, written)

    build = BUILD_ID | channels << 11 | 1 << 10 | 1 << 9 | HST_BANKS << 6
    add(REG_BUILD_ID, build, BUILD_MASK)
    add(0x00004, 0, written=FULL)
    # STATUS: no channel or DMA reset busy, every channel idle; bit 0 follows the table sequence
    add(REG_STATUS, 0x8, 0xE)
    add(REG_IRQ_STATUS, 0)
    add(0x00018, 0, written=0x7FFF)
    add(0x00024, 0)
    add(0x00028, 0, written=FULL)
    add(0x0002C, 0, written=0x3FFF)
    add(0x00034, 0)
    add(0x00038, 0, written=(1 << channels) - 1)
    add(0x0003C, 0)
    add(0x00040, 0, written=0x1)
    # DMA_STATUS bit 4 (no burst outstanding) is left out: the table gives 0 and the field's meaning 1
    add(0x00044, 0, 0xF)
    add(0x00048, 0, 0xFFFFE000, written=FULL)
    add(0x0004C, 0, written=FULL)
    add(0x00050, 13, written=0x1F)
    add(0x00054, 0)
    for address in (0x00058, 0x0005C, 0x00060, 0x00064):
        add(address, 0, written=FULL)
    add(0x00068, 0)
    add(0x0006C, 0)
    add(0x00070, 0, written=0x1)
    add(0x00080, 0, written=0xFF3F)
    for channel in range(channels):
        base = REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * channel
        add(base + 0x00, 0x0C, written=0x0F3F)
        for offset in (0x04, 0x08, 0x0C):
            add(base + offset, 0, written=0xFFFF)
        # CH_STATUS: idle, version 0, queue empty, no loss pending; READY follows the table sequence
        add(base + 0x10, 0x09, 0x1B)
        for offset in range(0x14, 0x40, 4):
            add(base + offset, 0)
    add(CAL_CONFIG, 0x00080E00, written=0x001F1F7F)
    add(CAL_SETTLE, 16, written=0xFFFF)
    add(CAL_TIME_LIMIT, 0, written=FULL)
    add(0x00810, 0x00000A00, written=0x00011F0F)
    add(CAL_STATUS, 0, FULL & ~CAL_STATUS_CLEARING)
    for address in range(0x00818, 0x00840, 4):
        add(address, 0)
    for channel in range(channels):
        add(0x00840 + 4 * channel, 0)
    for index in range(8):
        base = MSR_BASE + 0x100 * index
        for offset, written in ((0x04, 0x7), (0x08, 0x10F), (0x0C, 0x10F), (0x10, 0x10F), (0x14, 0x1FFFFFF),
                                (0x18, 0xFFFFFF), (0x1C, FULL), (0x20, 0xFFFF), (0x24, FULL), (0x28, 0xFFFF)):
            add(base + offset, 0, written=written)
        for offset in range(0x30, 0x8C, 4):
            add(base + offset, 0)
    for bank in range(HST_BANKS):
        base = HST_BASE + 0x100 * bank
        add(base + 0x00, 0, written=0x3FFF)
        add(base + 0x04, 0, written=(1 << channels) - 1)
        add(base + 0x08, 0, written=FULL)
        # HB_STATUS: CLEARING while the bins clear after rst_n
        add(base + 0x10, 0x4, 0x7)
        for offset in range(0x18, 0x58, 4):
            add(base + offset, 0)
    add(CO_BASE + 0x00, 0, written=0x1)
    add(CO_BASE + 0x04, 0, written=0xFFFF)
    add(CO_BASE + 0x0C, 0, 0x3)
    for offset in range(0x10, 0x28, 4):
        add(CO_BASE + offset, 0)
    for counter in range(16):
        add(CO_BASE + 0x80 + 4 * counter, 0, written=0x3FFFF)
        add(CO_BASE + 0x100 + 8 * counter, 0)
        add(CO_BASE + 0x104 + 8 * counter, 0)
    return table


def sign_extended_high(data):
    value = data & 0xFFFF
    return value | 0xFFFF0000 if value & 0x8000 else value


class Generation:
    """One stretch from an edge 0 (the first edge with rst_n high) to the next rst_n pulse."""

    def __init__(self, number, origin, end):
        self.number = number
        self.origin = origin
        self.end = end
        self.pulse = None
        self.windows = []

    def holds(self, edge):
        return self.origin <= edge < self.end


def generations(events, report):
    origins = sorted(events.edges_of("ORIGIN"))
    resets = sorted(events.edges_of("RESET"))
    final = events.end[0] + 1
    found = []
    for number, origin in enumerate(origins):
        following = [edge for edge in resets if edge > origin]
        found.append(Generation(number, origin, following[0] + 1 if following else final))

    # Each pulse's length from its notes: rst_n falls after the RESET note and is high again at ORIGIN
    for edge, kind, args in events.notes:
        if kind != "PULSE":
            continue
        number, length, access = (int(field) for field in args[:3])
        later = [generation for generation in found if generation.origin > edge]
        if not later:
            report.error("pulse", f"pulse {number} at edge {edge} has no edge 0 after it")
            continue
        generation = later[0]
        generation.pulse = (length, access)
        seen = generation.origin - (edge + 1)
        if seen != length:
            report.error("pulse", f"pulse {number} held rst_n low for {seen} clocks, the testbench asked {length}")

    # Windows of reset reads, from each RESET_READS note to the next RESET_READS_END
    starts = sorted(events.edges_of("RESET_READS"))
    ends = sorted(events.edges_of("RESET_READS_END"))
    for start in starts:
        following = [edge for edge in ends if edge >= start]
        if not following:
            report.error("pulse", f"reset reads from edge {start} have no end")
            continue
        owners = [generation for generation in found if generation.holds(following[0])]
        if owners:
            owners[0].windows.append((start, following[0]))
    return found


class ResetReads:
    """Reads after rst_n against the register tables, with the writes taken since the pulse."""

    def __init__(self, table, report):
        self.table = table
        self.report = report
        self.compared = 0
        self.first = []

    def check(self, generation, accesses):
        written = {}
        inside = lambda edge: any(start <= edge <= end for start, end in generation.windows)
        reads = [access for access in accesses if access["kind"] == "R" and inside(access["edge"])]
        if reads:
            self.first.append((generation.number, reads[0]))
        for access in accesses:
            if not generation.holds(access["edge"]):
                continue
            address, edge = access["address"], access["edge"]
            if access["kind"] == "W":
                register = self.table.get(address)
                ignored = HST_BASE <= address < HST_BASE + 0x100 * HST_BANKS and \
                    edge < generation.origin + BANK_CLEAR_CLOCKS
                if register is not None and register.written is not None and not ignored:
                    if MSR_BASE <= address < HST_BASE and address & 0xFF == 0x28:
                        written[address] = sign_extended_high(access["data"])
                    else:
                        written[address] = access["data"] & register.written
                continue
            if not inside(edge) or WND_BASE <= address < WND_BASE + 0x100:
                continue
            self.read(generation, access, written)

    def read(self, generation, access, written):
        address, edge, data, response = access["address"], access["edge"], access["data"], access["response"]
        clock = edge - generation.origin
        where = f"generation {generation.number}, read of 0x{address:05x} answered in clock {clock} after rst_n"
        if BIN_BASE <= address < BIN_BASE + 0x10000 * HST_BANKS:
            self.compared += 1
            if clock < BANK_CLEAR_CLOCKS and (response != RESP_SLVERR or data != 0):
                self.report.error("reset", f"{where}: a bin of a clearing bank gave 0x{data:08x} ({response}), "
                                  "expected SLVERR and 0")
            return
        if response != RESP_OKAY:
            self.report.error("reset", f"{where}: response {response}")
            return
        if address == REG_COARSE_LO:
            # The count starts from 0 at edge 0, so the read gives the clock it was taken in
            self.compared += 1
            if not max(0, clock - READ_SPREAD) <= data <= clock:
                self.report.error("reset", f"{where}: COARSE_LO {data}, expected {max(0, clock - READ_SPREAD)} to "
                                  f"{clock}")
            return
        register = self.table.get(address)
        if register is None:
            return
        expected = written.get(address, register.reset)
        mask = register.mask
        if address == CAL_STATUS and clock <= CAL_CLEAR_LAST:
            expected |= CAL_STATUS_CLEARING
            mask |= CAL_STATUS_CLEARING
        if HST_BASE <= address < HST_BASE + 0x100 * HST_BANKS and address & 0xFF == 0x10 and \
                clock >= BANK_CLEAR_CLOCKS - READ_SPREAD:
            mask &= 0x3
        self.compared += 1
        if (data ^ expected) & mask:
            self.report.error("reset", f"{where}: 0x{data:08x}, expected 0x{expected:08x} under mask 0x{mask:08x}")


class CalibrationSource:
    """Taps of the calibrated channel and cal_select from the delay line's log."""

    def __init__(self, run, channel):
        self.channel = channel
        self.taps = {}
        self.selects = check_cal.Selects(Path(run) / "line.txt")
        with open(Path(run) / "line.txt") as stream:
            for text in stream:
                if text.startswith("T "):
                    fields = text.split()
                    if int(fields[2]) == channel:
                        self.taps[int(fields[1])] = fields[3:3 + LINES]

    def hits(self, first, last, polarity):
        listed = sorted(sample for sample in self.taps if first <= sample <= last + 1)

        def taps_of(sample):
            texts = self.taps.get(sample)
            return check_cal.decode_taps(texts) if texts is not None else None

        span = calibration.capture_span(taps_of, first, last, lambda sample: [(192, 8)] * LINES, lambda sample: 0,
                                        lambda sample: False, cal_of=lambda sample: polarity, samples=listed)
        samples = np.array([sample for sample, _ in span.cal_hits], dtype=np.int64)
        codes = np.array([codes for _, codes in span.cal_hits], dtype=np.int64).reshape(-1, LINES)
        return samples, codes

    def held(self, config, samples):
        if not len(samples):
            return np.zeros(0, dtype=bool)
        first = int(samples.min()) - config.settle
        bits = self.selects.bit_array(self.channel, first, int(samples.max()))
        cycles = np.arange(first, int(samples.max()) + 1)
        wrong = np.where(bits != config.source, cycles, -(1 << 62))
        last_wrong = np.maximum.accumulate(wrong)
        return last_wrong[samples - first] < samples - config.settle


def calibration_runs(run, generation, accesses, sources, report):
    """Each START: its first cycle from cal_select, and for a run with a time limit the line counts against the
    hits of the logged taps. Returns the runs with a limit that were read back."""
    registers = {CAL_CONFIG: calibration.CONFIG_RESET, CAL_SETTLE: calibration.SETTLE_RESET, CAL_TIME_LIMIT: 0}
    runs = []
    for access in accesses:
        if not generation.holds(access["edge"]) or access["kind"] != "W":
            continue
        address, edge, data = access["address"], access["edge"], access["data"]
        if address in registers:
            registers[address] = data
        elif address == CAL_CTRL and data & 1:
            config = calibration.Config.from_registers(registers[CAL_CONFIG], registers[CAL_SETTLE],
                                                       registers[CAL_TIME_LIMIT])
            expected = max(edge + CAL_BEGIN_AFTER_START, generation.origin + CAL_BEGIN_AFTER_RESET)
            if not config.source:
                report.error("calibration", f"START at edge {edge}: the test runs every calibration on the source")
                continue
            if config.channel not in sources:
                sources[config.channel] = CalibrationSource(run, config.channel)
            source = sources[config.channel]
            begin = source.selects.rise_after(config.channel, edge)
            if begin != expected:
                report.error("calibration", f"generation {generation.number}: START at edge {edge} "
                             f"({edge - generation.origin} clocks after rst_n) began its run in cycle {begin}, "
                             f"expected {expected}")
                continue
            runs.append((edge, begin, config))

    checked = []
    for edge, begin, config in runs:
        if not config.limit:
            continue
        source = sources[config.channel]
        samples, codes = source.hits(begin, begin + config.limit + 8, config.falling)
        counter = calibration.RunCounter(config.channel, config, begin)
        counter.feed(samples, codes, source.held(config, samples))
        if counter.finished:
            report.error("calibration", f"generation {generation.number}: the run from cycle {begin} reached its "
                         "hits before its limit, which the test does not expect")
            continue
        end = begin + config.limit - 1
        reads = {}
        marks = [note for note in generation.notes if note[1] == "CAL_READ" and note[0] > end]
        if not marks:
            report.error("calibration", f"generation {generation.number}: the run from cycle {begin} was not read")
            continue
        for access in accesses:
            if access["kind"] == "R" and access["edge"] > marks[0][0] and generation.holds(access["edge"]) and \
                    CAL_BASE <= access["address"] < MSR_BASE and access["address"] not in reads:
                reads[access["address"]] = access["data"]
        expected = {CAL_STATUS: CAL_STATUS_TIMEOUT | config.channel << 16, CAL_RUN_COUNT: 0, CAL_DONE_MASK: 0,
                    CAL_TIMEOUT_MASK: 1 << config.channel}
        for line in range(LINES):
            expected[CAL_LINE_COUNT0 + 4 * line] = counter.counts[line]
        for address, value in expected.items():
            if address not in reads:
                report.error("calibration", f"generation {generation.number}: 0x{address:05x} not read after the run")
            elif reads[address] != value:
                report.error("calibration", f"generation {generation.number}: 0x{address:05x} read "
                             f"0x{reads[address]:08x} after the run from cycle {begin}, model 0x{value:08x}")
        report.note(f"calibration: generation {generation.number}, START at edge {edge} "
                    f"({edge - generation.origin} clocks after rst_n), run from cycle {begin - generation.origin}, "
                    f"timed out with {counter.counts} hits")
        checked.append(counter.counts)
    return runs, checked


def analysis(generation, items, settings, events, expected, report):
    """The measurement, histogram and coincidence results of one generation against the model."""
    own = [entry for entry in expected if generation.holds(entry.sample)]
    checker = check_analysis.Checker(events, settings, own, report)
    kept = [item for item in items if generation.holds(item[1])
            and not (item[0] == "R" and (WND_BASE <= item[2] < WND_BASE + 0x100 or item[2] < MSR_BASE))]
    blocks = check_analysis.replay(checker, kept, report)
    return checker, blocks


def wander_replay(generation, accesses, settings, events, expected, report):
    own = [entry for entry in expected if generation.holds(entry.sample)]
    replay = check_wander.Replay(events, settings, own, report)
    check_wander.replay_accesses(replay, [access for access in accesses if generation.holds(access["edge"])], report)
    if replay.pending is not None:
        report.error("wander", f"generation {generation.number}: snapshot requested at edge "
                     f"{replay.pending['request']} was never read")
    return replay


def check(run, events, settings, expected, report):
    path = Path(run) / "events.txt"
    accesses = read_host_log(path)
    items = check_analysis.read_log(run)
    found = generations(events, report)
    for generation in found:
        generation.notes = [(edge, kind) for edge, kind, _ in events.notes if generation.holds(edge)]
    if len(found) < 2:
        report.error("pulse", "the run has no rst_n pulse")
        return

    reads = ResetReads(register_table(settings.channels), report)
    sources = {}
    lengths = set()
    for generation in found:
        if generation.pulse is not None:
            lengths.add(min(generation.pulse[0], 3))
        if not generation.windows:
            report.error("pulse", f"generation {generation.number} read no reset value")
        reads.check(generation, accesses)
        checker, blocks = analysis(generation, items, settings, events, expected, report)
        replay = wander_replay(generation, accesses, settings, events, expected, report)
        _, counts = calibration_runs(run, generation, accesses, sources, report)

        # Each generation must give results on every unit, so that a leftover would show
        samples = replay.snapshot.samples
        missing = []
        if not checker.contexts_with_results:
            missing.append("a context result")
        if not checker.banks_with_hits:
            missing.append("a histogram hit")
        if not any(checker.co_counts):
            missing.append("a coincidence")
        if samples < (3 if generation is found[-1] else 1):
            missing.append(f"wander samples ({samples} in the last snapshot)")
        if not counts or not all(min(line) > 0 for line in counts):
            missing.append("calibration hits on every line")
        for what in missing:
            report.error("coverage", f"generation {generation.number}: no {what}")
        pulse = "" if generation.pulse is None else \
            f" after a pulse of {generation.pulse[0]} clock{'s' if generation.pulse[0] > 1 else ''}"
        report.note(f"generation {generation.number} from edge {generation.origin}{pulse}: {blocks} result blocks, "
                    f"contexts with results {sorted(checker.contexts_with_results)}, banks with hits "
                    f"{sorted(checker.banks_with_hits)}, coincidences {checker.co_counts}, wander samples {samples}")

    for kind in (1, 2, 3):
        if kind not in lengths:
            report.error("coverage", f"no rst_n pulse of {'3 or more' if kind == 3 else kind} clock{'s' * (kind > 1)}")
    for number, access in reads.first:
        report.note(f"generation {number}: first read 0x{access['address']:05x} answered at edge {access['edge']}, "
                    f"0x{access['data']:08x}")
    for edge, kind, args in events.notes:
        if kind == "FIRST":
            report.note(f"first accesses after the rst_n pulse before edge {edge}: kind {args[0]}, read taken in clock "
                        f"{args[1]}, write in clock {args[2]} (-1 for none)")
    report.note(f"reset reads: {reads.compared} values compared against the register tables")

#!/usr/bin/env python3
"""Check an hl_msr bus-level testbench log against the measurement model."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_check import Report  # noqa: E402
from hl_model import measure  # noqa: E402
from hl_model.histogram import BusEvent  # noqa: E402
from hl_model.records import TIME_MASK  # noqa: E402

PERIOD = 4096
MSR_BASE = 0x01000
# The context's own horizon lags bus_horizon by a few clocks, so START and STOP act on the horizon of a
# clock from a few before the request to the answer
HORIZON_BACK = 6
CONFIG_MASKS = {0x04: 0x7, 0x08: 0x10F, 0x0C: 0x10F, 0x10: 0x10F, 0x14: 0x1FFFFFF, 0x18: 0xFFFFFF,
                0x1C: 0xFFFFFFFF, 0x20: 0xFFFF, 0x24: 0xFFFFFFFF, 0x28: 0xFFFF}


class Context:
    def __init__(self, index):
        self.index = index
        self.config = defaultdict(int)
        self.run = None
        self.done = None
        self.sequence = 0


def read_back(config, offset):
    value = config[offset] & CONFIG_MASKS[offset]
    if offset == 0x28 and value & 0x8000:
        value |= 0xFFFF0000
    return value


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check an hl_msr testbench log.")
    parser.add_argument("log")
    args = parser.parse_args(argv)
    path = Path(args.log)
    if not path.exists():
        print(f"FAIL check_msr: {path} is missing")
        return 1
    lines = [text.split() for text in path.read_text().splitlines() if text.strip()]
    header = [fields for fields in lines if fields[0] == "P"]
    ends = [fields for fields in lines if fields[0] == "END"]
    if not header or not ends:
        print("FAIL check_msr: the log has no header or did not finish")
        return 1
    report = Report(limit=20)
    base = int(header[0][3], 16)

    def horizon(clock):
        return (base + PERIOD * clock) & TIME_MASK

    events = [BusEvent(time=int(fields[4], 16), channel=int(fields[2]), falling=int(fields[3]), order=number)
              for number, fields in enumerate(fields for fields in lines if fields[0] == "B")]
    print(f"check: seed {header[0][1]}, {len(events)} bus events")

    contexts = [Context(index) for index in range(8)]
    block = None
    runs = 0
    lags = []
    modes = defaultdict(int)

    def finish(context, values):
        """Model the run whose snapshot is being read."""
        run = context.run
        start = values[0x74] | (values[0x78] << 32)
        end = values[0x7C] | (values[0x80] << 32)
        low, high = (horizon(run["start"][0] - HORIZON_BACK) + measure.START_LEAD_CLOCKS * PERIOD,
                     horizon(run["start"][1]) + measure.START_LEAD_CLOCKS * PERIOD)
        if not (start - low) & TIME_MASK <= (high - low) & TIME_MASK:
            report.error("start", f"context {context.index}: start time 0x{start:x} is not 21 clocks past the horizon "
                         f"of clocks {run['start'][0] - HORIZON_BACK} to {run['start'][1]}")
        lags.append((horizon(run['start'][0]) + measure.START_LEAD_CLOCKS * PERIOD - start) % (1 << 58) // PERIOD)
        host = bool(values[0x40] >> 3 & 1)
        if host:
            if run["stop"] is None:
                report.error("stop", f"context {context.index}: ended by the host without a STOP")
            else:
                low, high = horizon(run["stop"][0] - HORIZON_BACK), horizon(run["stop"][1])
                # A stop written before the start time has passed ends the run at its start time
                before_start = end == start and (start - high) & TIME_MASK < 1 << 57
                if not before_start and not (end - low) & TIME_MASK <= (high - low) & TIME_MASK:
                    report.error("stop", f"context {context.index}: end time 0x{end:x} is not the horizon of clocks "
                                 f"{run['stop'][0] - HORIZON_BACK} to {run['stop'][1]}")
            result = measure.run_context(events, run["settings"], start, end)
        else:
            result = measure.run_context(events, run["settings"], start, None)
            if result.limit and run["stop"] is not None:
                latest = horizon(run["stop"][1])
                if (result.end - start) & TIME_MASK > (latest - start) & TIME_MASK:
                    report.error("stop", f"context {context.index}: N is reached after its STOP took effect")
        if not result.limit and not result.host:
            report.error("model", f"context {context.index}: the model's run has not ended")
        context.done = (run, result)
        context.run = None
        context.sequence += 1
        modes[run["settings"].mode] += 1

    def check_block(context, reads):
        nonlocal runs
        values = {address & 0xFF: data for address, data in reads}
        if context.run is not None:
            runs += 1
            finish(context, values)
        expected = {}
        for offset in CONFIG_MASKS:
            expected[offset] = read_back(context.config, offset)
        if context.done is None:
            for offset in range(0x30, 0x8C, 4):
                expected[offset] = 0
        else:
            run, result = context.done
            expected.update(result.registers(context.sequence))
            expected[0x30] = 0x2 | (result.limit << 2) | (result.host << 3) | (int(result.overrange > 0) << 5)
            expected[0x34] = result.count
            expected[0x38] = 0
            expected[0x3C] = result.overrange
        for offset, value in values.items():
            if offset in expected:
                mode = measure.MODE_NAMES[run['settings'].mode] if context.done else 'reset'
                report.expect("register", f"context {context.index} ({mode}) offset 0x{offset:02x}", value,
                              expected[offset])

    for fields in lines:
        kind = fields[0]
        if kind == "M":
            if block:
                check_block(*block)
            block = (contexts[int(fields[2])], [])
            continue
        if kind == "S":
            if int(fields[2]) - int(fields[1]) > 33:
                report.error("reset", f"soft reset from clock {fields[1]} to {fields[2]}, longer than 32 clocks")
            if block:
                check_block(*block)
                block = None
            for context in contexts:
                context.run = None
                context.done = None
                context.sequence = 0
            continue
        if kind not in ("W", "R"):
            continue
        request, done, address, data, error = (int(fields[1]), int(fields[2]), int(fields[3], 16),
                                               int(fields[4], 16), int(fields[5]))
        index, offset = (address - MSR_BASE) >> 8, address & 0xFF
        if kind == "W" and block:
            check_block(*block)
            block = None
        mapped = offset in CONFIG_MASKS or offset == 0x00 or 0x30 <= offset <= 0x88
        if error != int(not mapped):
            report.error("response", f"{kind} 0x{address:05x}: error {error}, expected {int(not mapped)}")
            continue
        if not mapped:
            continue
        context = contexts[index]
        if kind == "W":
            if offset in CONFIG_MASKS:
                context.config[offset] = data
            elif offset == 0x00:
                if data & 1 and context.run is None:
                    config = context.config
                    settings = measure.ContextSettings.from_registers(
                        config[0x04], config[0x08], config[0x0C], config[0x10], config[0x14], config[0x18],
                        config[0x1C] | (config[0x20] << 32), config[0x24] | (config[0x28] << 32))
                    context.run = {"start": (request, done), "stop": None, "settings": settings}
                    context.done = None
                elif data & 2 and context.run is not None and context.run["stop"] is None:
                    context.run["stop"] = (request, done)
        elif block and block[0] is context:
            block[1].append((address, data))
    if block:
        check_block(*block)

    if lags:
        print(f"check: START takes the horizon of {min(lags)} to {max(lags)} clocks before its request")
    print(f"check: {runs} runs checked, " + ", ".join(f"{measure.MODE_NAMES[mode]} {count}"
                                                       for mode, count in sorted(modes.items())))
    end_errors = int(ends[0][2])
    if end_errors:
        report.error("testbench", f"the testbench reported {end_errors} errors")
    print(f"check: {report.compared} values compared")
    if report.errors:
        print(f"FAIL check_msr: {report.errors} errors")
        return 1
    print("PASS check_msr")
    return 0


if __name__ == "__main__":
    sys.exit(main())

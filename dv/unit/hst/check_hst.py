#!/usr/bin/env python3
"""Check an hl_hst unit testbench log against the histogram model."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from hl_check import Report  # noqa: E402
from hl_model import histogram  # noqa: E402
from hl_model.histogram import BankCounters, BankSettings, BusEvent, CounterSettings  # noqa: E402
from hl_model.records import TIME_MASK  # noqa: E402

PERIOD = 4096
LEAD = histogram.INTERVAL_LEAD
BANK_BASE = 0x02000
CO_BASE = 0x02800
BIN_BASE = 0x40000
# Clocks after a close request by which BUSY must have cleared
BUSY_LIMIT = 200
COUNTER_NAMES = {0x28: "hits", 0x30: "underflow", 0x38: "overflow", 0x40: "saturated", 0x48: "lost",
                 0x50: "no_start"}
UNKNOWN = None


class Bank:
    def __init__(self, number):
        self.number = number
        self.control = 0
        self.mask = 0
        self.offset = 0
        self.running = False
        self.closing = None
        self.relaxed = False
        self.unknown = False
        self.settings = None
        self.clear_window = None
        self.clear_window_loose = False
        self.zero()

    def zero(self):
        self.bins = {}
        self.counters = BankCounters()
        self.opened = 0
        self.closed = 0

    def clearing(self, clock):
        return self.clear_window is not None and self.clear_window[0] <= clock <= self.clear_window[1]

    def clearing_states(self, first, last):
        """CLEARING values the bank may show over a range of clocks; the clear after rst_n has loose ends."""
        states = {int(self.clearing(clock)) for clock in range(first, last + 1)}
        if self.clear_window is not None and self.clear_window_loose:
            start, end = self.clear_window
            if any(abs(clock - start) <= 2 or abs(clock - end) <= 2 for clock in range(first, last + 1)):
                states = {0, 1}
        return states

    def idle(self, clock):
        return not self.running and self.closing is None and not self.clearing(clock)


class Unit:
    def __init__(self, channels, banks, bins, base, report):
        self.channels = channels
        self.bank_count = banks
        self.bin_count = bins
        self.base = base
        self.report = report
        self.events = []
        self.irqs = []
        self.causes = []
        self.reset(0)

    def reset(self, clock):
        self.banks = [Bank(number) for number in range(self.bank_count)]
        for bank in self.banks:
            bank.clear_window = (clock, clock + self.bin_count // 2)
            bank.clear_window_loose = True
        self.co_running = False
        self.co_closing = None
        self.co_window = 0
        self.co_masks = [0] * 16
        self.co_counts = [0] * 16
        self.co_opened = 0
        self.co_closed = 0
        self.co_settings = None
        self.snapshot = 0
        self.pending_relaxed = set()

    def horizon(self, clock):
        return (self.base + PERIOD * clock) & TIME_MASK

    def soft_reset(self, start, finish):
        expected = start + self.bin_count // 2 + 1
        if finish != expected:
            self.report.error("reset", f"soft reset at clock {start}: reset_busy fell in clock {finish}, "
                              f"expected {expected} (high for BINS / 2 clocks from the clock after the pulse)")
        for bank in self.banks:
            bank.control &= ~1
            bank.running = False
            bank.closing = None
            bank.relaxed = False
            bank.unknown = False
            bank.clear_window = None
            bank.zero()
        self.co_running = False
        self.co_closing = None
        self.co_counts = [0] * 16
        self.co_opened = 0
        self.co_closed = 0
        self.snapshot = 0
        self.causes.append(("reset", start, finish + 2, False))

    # Bank intervals
    def open_bank(self, bank, clock):
        bank.running = True
        bank.opened = (self.horizon(clock) + LEAD) & TIME_MASK
        bank.settings = BankSettings.from_registers(bank.control, bank.mask, bank.offset)
        bank.relaxed = bank.number in self.pending_relaxed
        self.pending_relaxed.discard(bank.number)

    def close_bank(self, bank, clock):
        bank.running = False
        bank.closed = (self.horizon(clock) + LEAD) & TIME_MASK
        bank.closing = clock
        if bank.relaxed:
            bank.expected_total = bank.counters.total() + sum(
                1 for kind, _ in histogram.bank_order(
                    histogram.interval_events(self.events, bank.opened, bank.closed), bank.settings, bank.opened)
                if kind == "stop")
            bank.observed = {}
        histogram.run_bank(self.events, bank.settings, bank.opened, bank.closed, bank.bins, bank.counters,
                           self.bin_count)
        bank.idle_cause = [f"bank {bank.number} idle", clock, None, True]
        self.causes.append(bank.idle_cause)

    def open_counters(self, clock):
        self.co_running = True
        self.co_opened = (self.horizon(clock) + LEAD) & TIME_MASK
        self.co_settings = ([CounterSettings.from_register(mask) for mask in self.co_masks], self.co_window)

    def close_counters(self, clock):
        self.co_running = False
        self.co_closed = (self.horizon(clock) + LEAD) & TIME_MASK
        self.co_closing = clock
        masks, window = self.co_settings
        for counter in range(16):
            found = histogram.count_coincidences(self.events, masks[counter], window, self.co_opened, self.co_closed)
            self.co_counts[counter] = (self.co_counts[counter] + found) & histogram.COUNTER_MASK
        self.co_idle_cause = ["coincidence idle", clock, None, True]
        self.causes.append(self.co_idle_cause)

    # Register accesses
    def access(self, write, request, done, address, data, error):
        report = self.report
        expect_error = False
        expected = UNKNOWN
        if BIN_BASE <= address < 0x80000:
            bank_number = (address - BIN_BASE) >> 16
            index = ((address - BIN_BASE) & 0xFFFF) >> 2
            if write or bank_number >= self.bank_count or index >= self.bin_count:
                expect_error = True
                expected = 0
            else:
                bank = self.banks[bank_number]
                if bank.running or bank.closing is not None or bank.clearing(request):
                    if bank.clearing(request) != bank.clearing(done):
                        expected = UNKNOWN
                        expect_error = error
                    else:
                        expect_error = True
                        expected = 0
                elif bank.unknown:
                    expected = UNKNOWN
                elif bank.relaxed and hasattr(bank, "observed"):
                    bank.observed[("bin", index)] = data
                    expected = UNKNOWN
                else:
                    expected = bank.bins.get(index, 0)
            self.check(write, address, data, error, expect_error, expected)
            return
        if CO_BASE <= address < 0x03000:
            self.coincidence(write, request, done, address, data, error)
            return
        if BANK_BASE <= address < CO_BASE:
            bank_number = (address - BANK_BASE) >> 8
            register = address & 0xFF
            if bank_number >= self.bank_count:
                self.check(write, address, data, error, True, UNKNOWN)
                return
            self.bank_access(self.banks[bank_number], write, request, done, register, address, data, error)
            return
        self.check(write, address, data, error, True, UNKNOWN)

    def check(self, write, address, data, error, expect_error, expected):
        kind = "write" if write else "read"
        if error != int(expect_error):
            self.report.error("response", f"{kind} 0x{address:05x}: error {error}, expected {int(expect_error)}")
            return
        if not write and expected is not UNKNOWN:
            self.report.expect("register", f"read 0x{address:05x}", data, expected)

    def wide(self, address, write, data, error, value):
        """A _LO/_HI pair through the unit's snapshot register."""
        if write:
            self.check(write, address, data, error, False, UNKNOWN)
            return
        if address & 4:
            expected = self.snapshot
        else:
            expected = UNKNOWN if value is UNKNOWN else value & 0xFFFFFFFF
            self.snapshot = UNKNOWN if value is UNKNOWN else (value >> 32) & 0xFFFFFFFF
        self.check(write, address, data, error, False, expected)

    def bank_access(self, bank, write, request, done, register, address, data, error):
        clock = request
        if register == 0x00:
            if write:
                if bank.closing is not None:
                    self.report.error("testbench", f"bank {bank.number} written at clock {clock} before it was "
                                      "seen idle")
                if bank.running:
                    if not data & 1:
                        bank.control &= ~1
                        self.close_bank(bank, clock)
                elif bank.clearing(clock):
                    pass
                elif bank.closing is None:
                    bank.control = data & 0x3FFF
                    if data & 1:
                        self.open_bank(bank, clock)
                self.check(write, address, data, error, False, UNKNOWN)
            else:
                self.check(write, address, data, error, False, bank.control | int(bank.running))
            return
        if register in (0x04, 0x08):
            mask = (1 << self.channels) - 1 if register == 0x04 else 0xFFFFFFFF
            if write:
                if bank.idle(clock):
                    if register == 0x04:
                        bank.mask = data & mask
                    else:
                        bank.offset = data & mask
                self.check(write, address, data, error, False, UNKNOWN)
            else:
                self.check(write, address, data, error, False, bank.mask if register == 0x04 else bank.offset)
            return
        if register == 0x0C:
            if write and data & 1 and bank.idle(clock):
                bank.zero()
                bank.unknown = False
                bank.relaxed = False
                bank.clear_window = (clock + 1, clock + self.bin_count // 2)
                bank.clear_window_loose = False
                self.causes.append((f"bank {bank.number} clear", clock + self.bin_count // 2 - 1,
                                    clock + self.bin_count // 2 + 3, False))
            self.check(write, address, data, error, not write, UNKNOWN)
            return
        if register == 0x10:
            if write:
                self.check(write, address, data, error, False, UNKNOWN)
                return
            self.check(write, address, data, error, False, UNKNOWN)
            run = data & 1
            busy = (data >> 1) & 1
            clearing = (data >> 2) & 1
            if run != int(bank.running):
                self.report.error("status", f"bank {bank.number} RUN {run} at clock {request}, model {int(bank.running)}")
            states = bank.clearing_states(request, done)
            if clearing not in states:
                self.report.error("status", f"bank {bank.number} CLEARING {clearing} at clocks {request} to {done}, "
                                  f"model {sorted(states)}")
            if bank.closing is not None:
                if not busy:
                    bank.closing = None
                    bank.idle_cause[2] = done + 1
                elif done > bank.closing + BUSY_LIMIT:
                    self.report.error("status", f"bank {bank.number} BUSY {done - bank.closing} clocks after the close")
            elif busy and not bank.running:
                self.report.error("status", f"bank {bank.number} BUSY while closed and idle at clock {request}")
            self.report.compared += 1
            return
        if register in (0x18, 0x1C):
            self.wide(address, write, data, error, bank.opened)
            return
        if register in (0x20, 0x24):
            self.wide(address, write, data, error, UNKNOWN if bank.running else bank.closed)
            return
        if 0x28 <= register <= 0x54:
            name = COUNTER_NAMES[register & ~4]
            value = getattr(bank.counters, name)
            if bank.running or bank.closing is not None or bank.unknown:
                value = UNKNOWN
            elif bank.relaxed and hasattr(bank, "observed") and not write:
                bank.observed[(name, register & 4)] = data
                value = UNKNOWN
            self.wide(address, write, data, error, value)
            return
        self.check(write, address, data, error, True, UNKNOWN)

    def finish_relaxed(self, bank):
        """A run beyond the loss-free rate: exact if nothing was lost, else the counters must add up."""
        observed = bank.observed
        words = {}
        for (name, high), value in observed.items():
            if name != "bin":
                words.setdefault(name, [0, 0])[1 if high else 0] = value
        counts = {name: low | (high << 32) for name, (low, high) in words.items()}
        lost = counts.get("lost")
        if lost is None:
            self.report.error("testbench", f"bank {bank.number}: relaxed run without a read of LOST")
            return
        if lost == 0:
            for name, value in counts.items():
                self.report.expect("register", f"bank {bank.number} {name} after a burst run", value,
                                   getattr(bank.counters, name))
            for (name, index), value in observed.items():
                if name == "bin":
                    self.report.expect("register", f"bank {bank.number} bin {index} after a burst run", value,
                                       bank.bins.get(index, 0))
            print(f"check: bank {bank.number}: burst run lost nothing and matches the model")
        else:
            total = sum(counts.get(name, 0) for name in COUNTER_NAMES.values())
            if total != bank.expected_total:
                self.report.error("loss", f"bank {bank.number}: counters add up to {total}, "
                                  f"the interval has {bank.expected_total} stops")
            binned = sum(value for (name, _), value in observed.items() if name == "bin")
            if binned != counts.get("hits", 0):
                self.report.error("loss", f"bank {bank.number}: bins add up to {binned}, HITS {counts.get('hits')}")
            print(f"check: bank {bank.number}: burst run lost {lost} stops, counters and bins add up")
            bank.unknown = True
        bank.relaxed = False
        del bank.observed

    def coincidence(self, write, request, done, address, data, error):
        clock = request
        if address == 0x02800:
            if write:
                if self.co_running:
                    if not data & 1:
                        self.close_counters(clock)
                elif self.co_closing is not None:
                    self.report.error("testbench", f"coincidence counters written at clock {clock} before idle")
                elif data & 1:
                    self.open_counters(clock)
                self.check(write, address, data, error, False, UNKNOWN)
            else:
                self.check(write, address, data, error, False, int(self.co_running))
            return
        if address == 0x02804 or 0x02880 <= address < 0x028C0:
            idle = not self.co_running and self.co_closing is None
            if address == 0x02804:
                if write and idle:
                    self.co_window = data & 0xFFFF
                value = self.co_window
            else:
                counter = (address - 0x02880) >> 2
                if write and idle:
                    self.co_masks[counter] = data & (((1 << self.channels) - 1) | 0x30000)
                value = self.co_masks[counter]
            self.check(write, address, data, error, False, UNKNOWN if write else value)
            return
        if address == 0x02808:
            if write and data & 1 and not self.co_running and self.co_closing is None:
                self.co_counts = [0] * 16
                self.co_opened = 0
                self.co_closed = 0
            self.check(write, address, data, error, not write, UNKNOWN)
            return
        if address == 0x0280C:
            self.check(write, address, data, error, False, UNKNOWN)
            if write:
                return
            run, busy = data & 1, (data >> 1) & 1
            if run != int(self.co_running):
                self.report.error("status", f"CO_STATUS RUN {run} at clock {request}")
            if self.co_closing is not None:
                if not busy:
                    self.co_closing = None
                    self.co_idle_cause[2] = done + 1
                elif done > self.co_closing + BUSY_LIMIT:
                    self.report.error("status", "coincidence BUSY too long after the close")
            elif busy and not self.co_running:
                self.report.error("status", f"CO_STATUS BUSY while idle at clock {request}")
            return
        live = self.co_running or self.co_closing is not None
        if address in (0x02810, 0x02814):
            self.wide(address, write, data, error, self.co_opened)
            return
        if address in (0x02818, 0x0281C):
            self.wide(address, write, data, error, UNKNOWN if self.co_running else self.co_closed)
            return
        if address in (0x02820, 0x02824):
            self.wide(address, write, data, error, UNKNOWN if live else 0)
            return
        if 0x02900 <= address < 0x02980:
            counter = (address - 0x02900) >> 3
            self.wide(address, write, data, error, UNKNOWN if live else self.co_counts[counter])
            return
        self.check(write, address, data, error, True, UNKNOWN)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check an hl_hst unit testbench log.")
    parser.add_argument("log")
    args = parser.parse_args(argv)
    path = Path(args.log)
    if not path.exists():
        print(f"FAIL check_hst: {path} is missing")
        return 1
    report = Report(limit=15)
    lines = [text.split() for text in path.read_text().splitlines() if text.strip()]
    header = [fields for fields in lines if fields[0] == "P"]
    ends = [fields for fields in lines if fields[0] == "END"]
    if not header or not ends:
        print("FAIL check_hst: the log has no header or did not finish")
        return 1
    _, seed, channels, banks, bins, base = header[0]
    unit = Unit(int(channels), int(banks), int(bins), int(base, 16), report)
    print(f"check: seed {seed}, {banks} banks of {bins} bins, {channels} channels")

    # Every bus event first, numbered in bus order
    for fields in lines:
        if fields[0] == "B":
            unit.events.append(BusEvent(time=int(fields[4], 16), channel=int(fields[2]), falling=int(fields[3]),
                                        order=len(unit.events)))
    print(f"check: {len(unit.events)} bus events")

    accesses = 0
    for fields in lines:
        kind = fields[0]
        if kind in ("W", "R"):
            request, done, address, data, error = (int(fields[1]), int(fields[2]), int(fields[3], 16),
                                                   int(fields[4], 16), int(fields[5]))
            # A burst run is judged once its read-back is over
            for bank in unit.banks:
                inside = (0x40000 + 0x10000 * bank.number <= address < 0x50000 + 0x10000 * bank.number
                          or 0x02000 + 0x100 * bank.number <= address < 0x02100 + 0x100 * bank.number)
                if hasattr(bank, "observed") and bank.closing is None and (kind == "W" or not inside):
                    unit.finish_relaxed(bank)
            unit.access(kind == "W", request, done, address, data, error)
            accesses += 1
        elif kind == "S":
            unit.soft_reset(int(fields[1]), int(fields[2]))
        elif kind == "RESET":
            unit.reset(int(fields[1]))
        elif kind == "RELAXED":
            unit.pending_relaxed.add(int(fields[2]))
        elif kind == "I":
            unit.irqs.append(int(fields[1]))
        elif kind == "X":
            print(f"check: clock {fields[1]}: {' '.join(fields[2:])}")
    for bank in unit.banks:
        if hasattr(bank, "observed"):
            unit.finish_relaxed(bank)

    # Interrupt pulses against their causes
    pulses = sorted(unit.irqs)
    used = set()
    for name, first, last, required in [tuple(cause) for cause in unit.causes]:
        window = [pulse for pulse in pulses if pulse >= first and (last is None or pulse <= last) and pulse not in used]
        if name.endswith("idle"):
            window = window[:1]
        if (required or name.endswith("clear")) and not window:
            report.error("irq", f"no HISTOGRAM pulse for {name} from clock {first}")
        used.update(window)
    stray = [pulse for pulse in pulses if pulse not in used]
    if stray:
        report.error("irq", f"{len(stray)} HISTOGRAM pulses with no cause, first at clock {stray[0]}")

    end_errors = int(ends[0][2])
    if end_errors:
        report.error("testbench", f"the testbench reported {end_errors} errors")
    print(f"check: {accesses} register accesses, {report.compared} values compared, {len(pulses)} interrupt pulses")
    if report.errors:
        print(f"FAIL check_hst: {report.errors} errors")
        return 1
    print("PASS check_hst")
    return 0


if __name__ == "__main__":
    sys.exit(main())

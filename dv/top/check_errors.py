"""Register map checks of the top-level error tests: every answer against the map of the specification."""

from pathlib import Path

from hl_check import read_host_log

TESTS = ("errors-reg", "errors-dma", "errors-cal", "errors-analysis", "errors-wander")
CHANNELS = 16
BANKS = 4
RESP_OKAY = 0
RESP_SLVERR = 2

# Global registers by access; write-only registers are mapped but have no read value
GLOBAL_WRITE_ONLY = {0x08, 0x0C, 0x30, 0x84, 0x88, 0x8C}
GLOBAL_READ = (set(range(0x00, 0x1C, 4)) | set(range(0x20, 0x74, 4)) | {0x80, 0x90}) - GLOBAL_WRITE_ONLY
CAL_READ = set(range(0x804, 0x840, 4)) | {0x800 + 0x40 + 4 * channel for channel in range(CHANNELS)}
CAL_WRITE_ONLY = {0x800}
MSR_READ = set(range(0x04, 0x2C, 4)) | set(range(0x30, 0x8C, 4))
MSR_WRITE_ONLY = {0x00}
BANK_READ = {0x00, 0x04, 0x08, 0x10} | set(range(0x18, 0x58, 4))
BANK_WRITE_ONLY = {0x0C}
CO_READ = {0x2800, 0x2804, 0x280C} | set(range(0x2810, 0x2828, 4)) | \
    {0x2880 + 4 * counter for counter in range(16)} | set(range(0x2900, 0x2980, 4))
CO_WRITE_ONLY = {0x2808}
WND_LAST = 0x74


def handles(test_name):
    return test_name in TESTS


def mapped(address):
    """'read' for a register with a read value, 'write-only', 'bin' for the bin range, or None when unmapped."""
    if address < 0x100:
        if address in GLOBAL_READ:
            return "read"
        return "write-only" if address in GLOBAL_WRITE_ONLY else None
    if address < 0x800:
        return "read" if (address - 0x100) // 0x40 < CHANNELS else None
    if address < 0x900:
        if address in CAL_READ:
            return "read"
        return "write-only" if address in CAL_WRITE_ONLY else None
    if 0x1000 <= address < 0x1800:
        offset = address & 0xFF
        if offset in MSR_READ:
            return "read"
        return "write-only" if offset in MSR_WRITE_ONLY else None
    if 0x2000 <= address < 0x2800:
        bank, offset = (address - 0x2000) >> 8, address & 0xFF
        if bank >= BANKS:
            return None
        if offset in BANK_READ:
            return "read"
        return "write-only" if offset in BANK_WRITE_ONLY else None
    if 0x2800 <= address < 0x3000:
        if address in CO_READ:
            return "read"
        return "write-only" if address in CO_WRITE_ONLY else None
    if 0x3000 <= address < 0x3100:
        return "read" if address - 0x3000 <= WND_LAST else None
    if 0x40000 <= address < 0x80000:
        return "bin" if (address - 0x40000) >> 16 < BANKS else None
    return None



def check(run, events, settings, expected, report):
    items = read_host_log(Path(run) / "events.txt", notes=True)
    refused = answered = swept = 0
    sweeping = False
    for item in items:
        if item["kind"] == "X":
            if item["name"] == "SWEEP":
                sweeping = True
            elif item["name"] == "SWEEP_END":
                sweeping = False
            continue
        kind = mapped(item["address"])
        swept += int(sweeping and item["kind"] == "R")
        where = f"{'write' if item['kind'] == 'W' else 'read'} of 0x{item['address']:05x} at edge {item['edge']}"
        if item["response"] is None:
            report.error("errors", f"{where} has no response in the log")
            continue
        if kind is None or (kind == "bin" and item["kind"] == "W"):
            refused += 1
            if item["response"] != RESP_SLVERR:
                report.error("errors", f"{where}: response {item['response']}, the address is unmapped")
            elif item["kind"] == "R" and kind == "bin" and item["data"] != 0:
                report.error("errors", f"{where}: SLVERR with data 0x{item['data']:08x}")
            continue
        if item["kind"] == "R" and kind == "write-only":
            continue
        if item["kind"] == "R" and kind == "bin" and not sweeping:
            continue
        answered += 1
        if item["response"] != RESP_OKAY:
            report.error("errors", f"{where}: response {item['response']}, the register is mapped")
    report.note(f"errors: {refused} accesses to unmapped addresses answered SLVERR, {answered} mapped accesses "
                f"answered OKAY, {swept} reads in the address sweep")
    if events.test == "errors-reg" and (refused < 80 or swept < 300):
        report.error("coverage", f"errors-reg: only {refused} unmapped accesses and {swept} swept reads")

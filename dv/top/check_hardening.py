"""Counter load and histogram close checks of the top-level hardening tests."""

import sys
from pathlib import Path

TOP = Path(__file__).resolve().parent
sys.path.insert(0, str(TOP.parent / "model"))
sys.path.insert(0, str(TOP))

import check_analysis  # noqa: E402
from hl_model.histogram import COUNTER_MASK  # noqa: E402

TESTS = ("load_back", "hst_close", "load_guard")
HST_BASE = 0x02000
BIN_BASE = 0x40000
REG_COARSE_LO = 0x00020
# Clocks from the coarse count of a read's clock to the read seen in the log
COARSE_READ_LAG = 8


def handles(test_name):
    return test_name in TESTS


def coarse_reads(run, settings, report):
    """COARSE_LO reads against the count the load gives their clock."""
    compared = 0
    for item in check_analysis.read_log(run):
        if item[0] != "R" or item[2] != REG_COARSE_LO:
            continue
        edge, value = item[1], item[3]
        counts = [settings.count(edge - lag)[0] & 0xFFFFFFFF for lag in range(COARSE_READ_LAG + 1)]
        compared += 1
        if value not in counts:
            report.error("load", f"COARSE_LO read {value} at edge {edge}, the model gives {counts[-1]} to {counts[0]}")
    if not settings.loads:
        report.error("load", "the run loads no count")
    if not settings.refused_loads:
        report.error("load", "the run has no refused load")
    for edge in settings.refused_loads:
        report.note(f"load: refused at edge {edge}")
    for edge, value in settings.loads:
        report.note(f"load: count {value} from sample {edge}")
    report.note(f"load: {compared} coarse count reads compared")


def guard_cases(settings, report):
    """Every kind of busy unit refused a load of its own, and loads went both ways."""
    alone = {tuple(reasons) for _, verdict, reasons, _ in settings.load_verdicts if verdict == "refused"}
    proved = [reasons for _, verdict, reasons, settled in settings.load_verdicts
              if verdict == "refused" and len(reasons) == 1 and reasons[0] in settled and reasons[0].startswith("bank")]
    for kind in ("bank", "coincidence counters", "context", "wander unit"):
        if not any(len(reasons) == 1 and reasons[0].startswith(kind) for reasons in alone):
            report.error("coverage", f"load_guard: no load refused with the {kind} alone busy")
    if not proved:
        report.error("coverage", "load_guard: no load refused by a bank still busy after its close")
    unsure = [edge for edge, verdict, _, _ in settings.load_verdicts if verdict == "unknown"]
    if unsure:
        report.error("load", f"load_guard: the loads at edges {unsure} are not decided by the host's accesses")
    directions = {"back" if value < settings.count(start - 5)[0] else "forward" for start, value in settings.loads}
    if directions != {"back", "forward"}:
        report.error("coverage", f"load_guard: accepted loads go only {sorted(directions)}")


def lost_in_reads(run, report):
    """Stops lost in every interval whose counters were read at the first access after the close."""
    items = check_analysis.read_log(run)
    lossy = []
    for position, item in enumerate(items):
        if item[0] == "X" and item[2] == "HST_READ":
            bank = int(item[3][0])
            for following in items[position + 1:position + 4]:
                if following[0] == "R" and following[2] == HST_BASE + 0x100 * bank + 0x48:
                    lossy.append((bank, following[3]))
                    break
    report.note(f"hst_close: lost stops at the first counter read of each bank: {lossy}")
    if not any(value for _, value in lossy):
        report.error("coverage", "hst_close: no interval lost a stop before its close")


def check(run, events, settings, expected, report):
    check_analysis.check(run, events, settings, expected, report)
    if events.test in ("load_back", "load_guard"):
        coarse_reads(run, settings, report)
    if events.test == "load_guard":
        guard_cases(settings, report)
    if events.test == "hst_close":
        lost_in_reads(run, report)
    return COUNTER_MASK

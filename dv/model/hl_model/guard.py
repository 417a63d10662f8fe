"""Counter load guard of the analysis units, seen from the host."""

from dataclasses import dataclass, field

from . import wander
from .histogram import BINS, INTERVAL_LEAD
from .records import TIME_MASK

REG_SOFT_RESET = 0x0000C
REG_LOAD = 0x00030
RESET_ANALYSIS = 1 << 4
MSR_BASE = 0x01000
CONTEXTS = 8
CTX_CONTROL = 0x00
CTX_STATUS = 0x30
HST_BASE = 0x02000
BANKS = 4
HB_CTRL = 0x00
HB_COMMAND = 0x0C
HB_STATUS = 0x10
HB_CLOSE_LO = 0x20
HB_CLOSE_HI = 0x24
CO_CTRL = 0x02800
CO_COMMAND = 0x02808
CO_STATUS = 0x0280C
WND_CTRL = wander.BASE + wander.CTRL
WND_SNAPSHOT = wander.BASE + wander.SNAPSHOT
WND_STATUS = wander.BASE + wander.STATUS

# A clear runs BINS / 2 clocks from the clock after its request, which reaches the unit within the answer limit
CLEAR_CLOCKS = BINS // 2
ANSWER_LIMIT = 64
# Clocks from the close request until the horizon passes CLOSE
CLOSE_CLOCKS = INTERVAL_LEAD // 4096
# A load is decided on the units' state at the edge its write is accepted, edge n of the interface
# specification's Coarse counter section

IDLE = "idle"
ACTIVE = "active"
MAYBE = "maybe"


@dataclass
class Unit:
    name: str
    state: str = IDLE
    # Banks only: the end of a clear that may still run, None when none does
    clearing_until: int = None
    # Banks only: the edge of the write that closed the interval, while the bank may still be busy
    closed_edge: int = None


@dataclass
class Load:
    edge: int
    done: int
    states: dict
    verdict: str = None
    reasons: list = field(default_factory=list)
    # Units that a status read or a CLOSE read back after the load proved busy
    settled: list = field(default_factory=list)
    # Banks closed before the load with their close write's edge and the CLOSE read back
    closes: dict = field(default_factory=dict)


class LoadGuard:
    """Replays the host's accesses and tells for every counter load whether an analysis unit had a run in
    progress or an event waiting.

    The writes say when a run surely runs (an interval opened and not closed, a wander run enabled). A run
    that the host ended, or a context that can end at its limit, may still be busy: a status read that shows
    it idle settles it from then on, and a status read issued after the load that still shows it busy proves
    it busy at the load, because only a host write makes a unit busy again. For a bank closed just before
    the load, the CLOSE read back gives the clock of the close request, and with it the clocks in which
    the bank is surely still busy (see finalize). A load that none of these decides is "unknown".
    """

    def __init__(self, origins=()):
        self.units = {}
        for bank in range(BANKS):
            self.units[("bank", bank)] = Unit(f"bank {bank}")
        self.units[("co", 0)] = Unit("coincidence counters")
        for index in range(CONTEXTS):
            self.units[("context", index)] = Unit(f"context {index}")
        self.units[("wander", 0)] = Unit("wander unit")
        self.origins = sorted(origins)
        self.loads = []

    def reset(self, edge):
        for key, unit in self.units.items():
            unit.state = IDLE
            unit.clearing_until = edge + CLEAR_CLOCKS if key[0] == "bank" else None
            unit.closed_edge = None

    @staticmethod
    def unit_of(address):
        """The unit and kind of a control or status access, or None."""
        if HST_BASE <= address < HST_BASE + 0x100 * BANKS:
            bank, offset = (address - HST_BASE) >> 8, address & 0xFF
            kind = {HB_CTRL: "control", HB_COMMAND: "command", HB_STATUS: "status"}.get(offset)
            return (("bank", bank), kind) if kind else None
        if address in (CO_CTRL, CO_COMMAND, CO_STATUS):
            kind = {CO_CTRL: "control", CO_COMMAND: "command", CO_STATUS: "status"}[address]
            return ("co", 0), kind
        if MSR_BASE <= address < MSR_BASE + 0x100 * CONTEXTS:
            index, offset = (address - MSR_BASE) >> 8, address & 0xFF
            kind = {CTX_CONTROL: "control", CTX_STATUS: "status"}.get(offset)
            return (("context", index), kind) if kind else None
        if address in (WND_CTRL, WND_SNAPSHOT, WND_STATUS):
            kind = {WND_CTRL: "control", WND_SNAPSHOT: "command", WND_STATUS: "status"}[address]
            return ("wander", 0), kind
        return None

    @staticmethod
    def busy_in(key, data):
        """Whether a status word shows the unit busy in the sense of the load rule."""
        if key[0] in ("bank", "co"):
            return bool(data & 0x3)
        if key[0] == "context":
            return bool(data & 0x1)
        return data != 0

    def write(self, key, kind, edge, data):
        unit = self.units[key]
        if unit.clearing_until is not None and edge > unit.clearing_until:
            unit.clearing_until = None
        if key[0] in ("bank", "co") and kind == "control":
            if data & 1:
                # A write that sets RUN is taken only by an idle unit, and a bank that still clears ignores it
                if unit.state == IDLE and unit.clearing_until is None:
                    unit.state = ACTIVE
                elif unit.state != ACTIVE:
                    unit.state = MAYBE
                unit.closed_edge = None
            elif unit.state == ACTIVE:
                unit.state = MAYBE
                unit.closed_edge = edge
        elif key[0] == "bank" and kind == "command" and data & 1 and unit.state == IDLE:
            unit.clearing_until = edge + ANSWER_LIMIT + CLEAR_CLOCKS
        elif key[0] == "context" and kind == "control":
            if data & 1 and unit.state == IDLE:
                # A context ends by itself at its count limit
                unit.state = MAYBE
            elif data & 2 and unit.state != IDLE:
                unit.state = MAYBE
        elif key[0] == "wander" and kind == "control":
            if data & 1:
                unit.state = ACTIVE
            elif unit.state != IDLE:
                unit.state = MAYBE
        elif key[0] == "wander" and kind == "command" and data & 1 and unit.state == IDLE:
            unit.state = MAYBE

    def status(self, key, edge, data):
        """A status read: a unit that only the host can end is active while it shows a run, every other busy
        state ends by itself."""
        unit = self.units[key]
        if not self.busy_in(key, data):
            unit.state = IDLE
        elif key[0] in ("bank", "co"):
            unit.state = ACTIVE if data & 0x1 else MAYBE
        elif key[0] == "wander":
            unit.state = ACTIVE if data & wander.STATUS_RUNNING else MAYBE
        else:
            unit.state = MAYBE
        if key[0] == "bank":
            if not data & 0x4:
                unit.clearing_until = None
            elif unit.clearing_until is None:
                unit.clearing_until = edge + CLEAR_CLOCKS

    def replay(self, accesses):
        """accesses: host log items (kind, edge, address, data and for writes done), in log order.
        Returns the loads with their verdicts."""
        origins = list(self.origins)
        timeline = sorted(accesses, key=lambda item: item["edge"])
        for position, item in enumerate(timeline):
            while origins and origins[0] <= item["edge"]:
                self.reset(origins.pop(0))
            address, data = item["address"], item["data"]
            if item["kind"] == "W":
                if address == REG_SOFT_RESET and data & RESET_ANALYSIS:
                    for unit in self.units.values():
                        unit.state = IDLE
                        unit.clearing_until = None
                        unit.closed_edge = None
                elif address == REG_LOAD and data & 1:
                    load = Load(item["edge"], item["done"], {key: unit.state for key, unit in self.units.items()})
                    self.settle(load, timeline[position + 1:])
                    self.loads.append(load)
                else:
                    found = self.unit_of(address)
                    if found:
                        self.write(found[0], found[1], item["edge"], data)
            elif item["kind"] == "R" and item["response"] == 0:
                found = self.unit_of(address)
                if found and found[1] == "status":
                    self.status(found[0], item["edge"], data)
        return self.loads

    def settle(self, load, following):
        """Gather what the accesses after a load tell about the units that may have been busy at it: the first
        status read issued after the load, and for a bank closed before it, the CLOSE read back."""
        states = dict(load.states)
        by_status = {key for key, state in states.items() if state == MAYBE}
        by_close = {key for key in by_status if self.units[key].closed_edge is not None}
        close_words = {key: {} for key in by_close}
        for item in following:
            if not by_status and not by_close:
                break
            address = item["address"]
            if HST_BASE <= address < HST_BASE + 0x100 * BANKS and address & 0xFF in (HB_CLOSE_LO, HB_CLOSE_HI):
                key = ("bank", (address - HST_BASE) >> 8)
                if key in by_close and item["kind"] == "R" and item["response"] == 0:
                    close_words[key].setdefault(address & 0xFF, item["data"])
                    if len(close_words[key]) == 2:
                        load.closes[key] = (self.units[key].closed_edge,
                                            close_words[key][HB_CLOSE_LO] | close_words[key][HB_CLOSE_HI] << 32)
                        by_close.discard(key)
                continue
            found = self.unit_of(address)
            if not found:
                continue
            key, kind = found
            if item["kind"] == "W" and kind in ("control", "command"):
                by_status.discard(key)
                by_close.discard(key)
            elif (key in by_status and item["kind"] == "R" and kind == "status" and load.done is not None
                  and item["edge"] > load.done):
                if item["response"] == 0 and self.busy_in(key, item["data"]):
                    states[key] = ACTIVE
                    load.settled.append(self.units[key].name)
                by_status.discard(key)
        load.states = states
        self.finalize(load)

    def finalize(self, load, horizon=None):
        """The verdict of a load. With horizon (the bus horizon of a clock, from the counts before the load), a
        bank whose CLOSE was read back is busy at least until the horizon has passed CLOSE: CLOSE lies
        CLOSE_CLOCKS clocks of horizon past the clock of the close request, and an event of the interval can
        reach the unit until then."""
        states = dict(load.states)
        for key, (closed_edge, close) in load.closes.items():
            if horizon is None or states[key] != MAYBE:
                continue
            for clock in range(closed_edge, closed_edge + ANSWER_LIMIT + 1):
                if (horizon(clock) + INTERVAL_LEAD) & TIME_MASK == close:
                    if load.edge < clock + CLOSE_CLOCKS:
                        states[key] = ACTIVE
                        if self.units[key].name not in load.settled:
                            load.settled.append(self.units[key].name)
                    break
        busy = [self.units[key].name for key, state in states.items() if state == ACTIVE]
        unsure = [self.units[key].name for key, state in states.items() if state == MAYBE]
        if busy:
            load.verdict = "refused"
            load.reasons = busy
        elif unsure:
            load.verdict = "unknown"
            load.reasons = unsure
        else:
            load.verdict = "idle"
            load.reasons = []
        return load

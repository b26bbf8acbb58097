# =============================================================================
# el_track_model.py
# Edge-by-edge model of the error logger's tracker
# =============================================================================
"""Written from the error logger interface specification, section 5 (pick,
entries, leak, candidates, events), section 8.4 (injection) and the meeting
rules of section 9. The changes at one edge follow section 5.3: a leak tick
first, then the report, then a candidate outcome, then an unpark.

The caller gives every edge's inputs as they stand in the cycle that ends at
that edge; step() returns what the tracker shows in the cycle that the edge
starts."""

from dataclasses import dataclass, field

FREE, COUNTING, PENDING, PARKED = range(4)
SRC_DATA, SRC_TAG, SRC_INJECT = range(3)
REASON_THRESHOLD, REASON_UE = 0, 1
INSERTED, DUPLICATE, REFUSED = range(3)

COUNT_MAX = 15
UPDATE_DELAY = 3


@dataclass
class Report:
    uncorrectable: int
    set: int
    way: int
    macro: int = 0
    word: int = 0
    bit_index: int = 0

    @property
    def line(self):
        return (self.set, self.way)


@dataclass
class Taken:
    report: Report
    repeat: int
    tag_port: int
    injected: int


@dataclass
class Entry:
    state: int = FREE
    set: int = 0
    way: int = 0
    count: int = 0

    @property
    def line(self):
        return (self.set, self.way)


@dataclass
class Event:
    tag_port: int
    injected: int
    untracked: int
    replaced: int
    repeat: int
    report: Report


@dataclass
class Candidate:
    set: int
    way: int
    reason: int
    entry: int


@dataclass
class Inputs:
    """Inputs in the cycle that ends at the edge."""

    take: Taken | None = None
    cand_ready: int = 0
    cand_done: int = 0
    cand_result: int = INSERTED
    unpark: int = 0
    leak_restart: int = 0
    threshold: int = 4
    retire_ue: int = 1
    leak_period: int = 0


@dataclass
class Outputs:
    event: Event | None = None
    untracked: int = 0
    untracked_count: int = 0
    cand: Candidate | None = None


@dataclass
class TrackModel:
    entries_n: int = 32
    entries: list = field(default_factory=list)
    last_source: int = SRC_INJECT
    edge: int = 0
    in_flight: list = field(default_factory=list)
    leak_origin: int = 0
    warm: bool = False
    order: list = field(default_factory=list)
    reasons: dict = field(default_factory=dict)
    offered: int | None = None
    busy: int | None = None
    untracked_count: int = 0
    last_untracked: tuple | None = None

    def __post_init__(self):
        self.power_on()

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def power_on(self):
        """State at the end of a power-on reset, at edge self.edge."""
        self.entries = [Entry() for _ in range(self.entries_n)]
        self.last_source = SRC_INJECT
        self.in_flight = []
        self.leak_origin = self.edge
        self.order = []
        self.reasons = {}
        self.offered = None
        self.busy = None
        self.untracked_count = 0
        self.last_untracked = None

    def warm_reset(self, active):
        """The warm reset clears only the leak period's count. While it is
        active no edge ticks; its last edge is the new origin."""
        self.warm = active

    # -------------------------------------------------------------------------
    # Pick, section 5.1
    # -------------------------------------------------------------------------
    def pick(self, valids):
        """Source taken in a cycle with the three valids, or None."""
        for step in range(1, 4):
            source = (self.last_source + step) % 3
            if valids[source]:
                return source
        return None

    # -------------------------------------------------------------------------
    # One edge
    # -------------------------------------------------------------------------
    def tick_at(self, edge, period):
        if period == 0:
            return False
        since = edge - self.leak_origin
        return since > 0 and since % period == 0

    def step(self, inputs, source=None):
        self.edge += 1
        edge = self.edge
        out = Outputs()

        # Leak tick
        if self.warm:
            tick = False
            self.leak_origin = edge
        elif inputs.leak_restart:
            tick = False
            self.leak_origin = edge
        else:
            tick = self.tick_at(edge, inputs.leak_period)

        # Report due at this edge, taken three edges ago
        due = None
        if self.in_flight and self.in_flight[0][0] == edge:
            due = self.in_flight.pop(0)[1]
        if source is not None:
            self.last_source = source
            self.in_flight.append((edge + UPDATE_DELAY, inputs.take))

        hit = None
        if due is not None:
            for index, entry in enumerate(self.entries):
                if entry.state != FREE and entry.line == due.report.line:
                    hit = index

        if tick:
            for index, entry in enumerate(self.entries):
                entry.count = max(entry.count - 1, 0)
                if entry.state in (COUNTING, PARKED) and entry.count == 0 and index != hit:
                    entry.state = FREE

        new_pending = None
        if due is not None:
            new_pending = self.apply(due, hit, inputs, out)

        # Candidate outcome
        if inputs.cand_done:
            assert self.busy is not None
            entry = self.entries[self.busy]
            if inputs.cand_result == INSERTED:
                entry.state = FREE
                entry.count = 0
            else:
                entry.state = PARKED
            self.busy = None

        if inputs.unpark:
            for entry in self.entries:
                if entry.state == PARKED:
                    entry.state = COUNTING

        # Candidates, oldest first, one in the insert stage at a time
        if self.offered is not None and inputs.cand_ready:
            self.busy = self.offered
            self.offered = None
        if new_pending is not None:
            self.order.append(new_pending)
        if self.offered is None and self.busy is None and self.order:
            self.offered = self.order.pop(0)
        if self.offered is not None:
            entry = self.entries[self.offered]
            out.cand = Candidate(entry.set, entry.way, self.reasons[self.offered], self.offered)

        out.untracked_count = self.untracked_count
        return out

    # -------------------------------------------------------------------------
    # Report update, sections 5.2 and 5.5
    # -------------------------------------------------------------------------
    def apply(self, taken, hit, inputs, out):
        report = taken.report
        ue = report.uncorrectable
        retire = ue and inputs.retire_ue
        added = 0 if ue else taken.repeat
        reason = REASON_UE if retire else REASON_THRESHOLD
        logged = False
        replaced = 0
        untracked = 0
        new_pending = None

        if hit is not None:
            entry = self.entries[hit]
            before = entry.state
            entry.count = min(COUNT_MAX, entry.count + added)
            if before == COUNTING and (retire or entry.count >= inputs.threshold):
                entry.state = PENDING
                new_pending = hit
            logged = bool(ue) and before in (COUNTING, PENDING)
        else:
            target = None
            free = [i for i, e in enumerate(self.entries) if e.state == FREE]
            if free:
                target = free[0]
            else:
                for state in (COUNTING, PARKED):
                    group = [(e.count, i) for i, e in enumerate(self.entries) if e.state == state]
                    if group:
                        target = min(group)[1]
                        replaced = 1
                        break
            if target is None:
                untracked = 1
                self.untracked_count = min(self.untracked_count + 1, 2**32 - 1)
                out.untracked = 1
                if self.last_untracked != report.line:
                    logged = True
                    self.last_untracked = report.line
            else:
                entry = self.entries[target]
                entry.set, entry.way = report.line
                entry.count = added
                if retire or added >= inputs.threshold:
                    entry.state = PENDING
                    new_pending = target
                else:
                    entry.state = COUNTING
                logged = True

        if new_pending is not None:
            self.reasons[new_pending] = reason
        if logged:
            out.event = Event(taken.tag_port, taken.injected, untracked, replaced,
                              taken.repeat, report)
        return new_pending

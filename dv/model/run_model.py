# =============================================================================
# run_model.py
# Sessions, outcomes and status of a run, with abort
# =============================================================================
"""Transaction model of a ``RUN`` command on the slice, with or without an
``ABORT``, written from the interface specification: the operation stream and
session timing (sections 4.1, 5.1 and 5.2), collection and analysis (sections
5.4 and 5.5), the command rules (section 6.3), the run (section 6.4) and the
abort (section 6.6).

Times are cycles of the test request. A session's first operation is its
start, and the sessions of mask groups follow each other with no idle cycle.
A retest starts once its group's merge and chain update are done, which the
specification does not time, so the testbench hands in the start it saw.

An ``ABORT`` write performed in cycle ``A``, the first cycle of its access
phase, puts the abort marker on the request in ``A + 2``, so the session in
the engine issues its last operation in ``A + 1``. The fates of the sessions
are the following.

============  =================================================================
Fate          Meaning
============  =================================================================
normal        Ends with its own marker, is analyzed and its outcomes recorded
cut           Stopped in the engine, ``A - start + 2`` operations, then the
              marker
held          Due in ``A + 2`` after a normal end in ``A + 1``: its abort marker
              alone in ``A + 2``
maybe         May have been prepared but not reached the engine: its abort
              marker alone once the last abort marker is back, or never seen
retest_after  Retest of spares applied before the abort: a whole session once
              the abort markers are back, with no spares and no further
              retest, or, if it was already prepared, its abort marker alone
not_run       Never seen, outcomes unchanged
============  =================================================================
"""

from dataclasses import dataclass, field
from itertools import combinations

try:
    from . import repair_model as rm
    from .collect_model import (
        ABORTED, IRR_CHILD, IRR_MUST, IRR_PARENT, IRR_SEARCH, NO_FAULT, REPAIRED, Report,
        run_bank)
    from .march_model import FailReport, MacroModel, geometry, session_ops
except ImportError:
    import repair_model as rm
    from collect_model import (
        ABORTED, IRR_CHILD, IRR_MUST, IRR_PARENT, IRR_SEARCH, NO_FAULT, REPAIRED, Report,
        run_bank)
    from march_model import FailReport, MacroModel, geometry, session_ops

IRREPARABLE = (IRR_PARENT, IRR_CHILD, IRR_MUST, IRR_SEARCH)
NUM_SLOTS = 8
ABORT_DELAY = 2

NORMAL = "normal"
CUT = "cut"
HELD = "held"
MAYBE = "maybe"
RETEST_AFTER = "retest_after"
NOT_RUN = "not_run"

RUNNING, AFTER_CUT, STOPPED = range(3)

# A session complete before the abort gets its new spares only when its
# markers were on fail_i at least this many cycles before the ABORT write was
# performed
SPARES_LEAD = 3

# Interrupt and summary bits, as in the register header
IRQ_DONE = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_IRREPARABLE = 1 << 2
SUMMARY_FAULT = 1 << 0
SUMMARY_REPAIRED = 1 << 1
SUMMARY_IRREPARABLE = 1 << 2
SUMMARY_RETESTS_SHIFT = 8


class ModelAmbiguity(Exception):
    """The specification leaves the result of this stimulus open."""


# -----------------------------------------------------------------------------
# Bank outcome and covers
# -----------------------------------------------------------------------------
def bank_outcome(reports, ar, ac, macro=0):
    """Analysis outcome of a bank fed by ``reports`` (op index -> FailReport)."""
    stream = [Report(True, rep.row, rep.count, tuple(rep.ios[:min(rep.count, 4)]))
              for _, rep in sorted(reports.items())]
    stream.append(Report.marker())
    return run_bank(stream, ar, ac, macro).outcome()


def minimum_covers(points, ar, ac):
    """Every cover of ``points`` with the fewest spares, as (rows, ios) pairs."""
    points = set(points)
    if not points:
        return [(frozenset(), frozenset())]
    rows = sorted({r for r, _ in points})
    best = None
    found = []
    for count in range(min(ar, len(rows)) + 1):
        for chosen in combinations(rows, count):
            left = frozenset(c for r, c in points if r not in chosen)
            if len(left) > ac:
                continue
            total = count + len(left)
            if best is None or total < best:
                best, found = total, []
            if total == best:
                found.append((frozenset(chosen), left))
    return found


# -----------------------------------------------------------------------------
# Sessions
# -----------------------------------------------------------------------------
@dataclass
class Session:
    """One planned session of a run and what the model expects of it."""

    group: int
    retest: bool
    ops: list
    start: int = None
    fate: str = NORMAL
    issued: int = None
    marker: int = None
    reports: dict = field(default_factory=dict)
    outcomes: dict = field(default_factory=dict)
    applied: dict = field(default_factory=dict)

    @property
    def length(self):
        return len(self.ops)

    @property
    def last(self):
        """Cycle of the last operation of a complete session."""
        return self.start + self.length - 1

    def expected_reports(self, latency):
        """(cycle, slot) -> FailReport of every failing read issued."""
        result = {}
        for slot, reports in self.reports.items():
            for index, rep in reports.items():
                result[(self.start + index + latency, slot)] = rep
        return result


class RunModel:
    """One run over the slice, from the image and faults at its start.

    ``image`` (a :class:`repair_model.RepairImage`) is updated in place with
    every outcome and applied spare. ``faults`` maps a macro to its list of
    :class:`march_model.Fault`. The macro models keep their array contents
    from session to session of the run.
    """

    def __init__(self, image, program, bg_mask, faults, repair, latency):
        self.image = image
        self.program = program
        self.bg_mask = bg_mask
        self.faults = faults
        self.repair = repair
        self.latency = latency
        self.macros = {}
        self.sessions = []
        self.abort = None
        self.settled = False

    def macro(self, number):
        if number not in self.macros:
            words, bits, _ = geometry(number // NUM_SLOTS)
            self.macros[number] = MacroModel(words, bits, self.faults.get(number, ()),
                                             self.image.register(number))
        return self.macros[number]

    def stream(self, group):
        words, _, _ = geometry(group)
        return session_ops(self.program, self.bg_mask, words)

    # -------------------------------------------------------------------------
    # Issued operations
    # -------------------------------------------------------------------------
    def _issue(self, session, count):
        """Run ``count`` operations of a session through its eight macros."""
        session.issued = count
        for slot in range(NUM_SLOTS):
            model = self.macro(session.group * NUM_SLOTS + slot)
            model.idle()
            reports = {}
            for index, op in enumerate(session.ops[:count]):
                failing = model.access(op)
                if failing:
                    reports[index] = FailReport.from_failing(op.addr >> 2, failing)
            session.reports[slot] = reports

    def _analyze(self, session, apply):
        """Outcomes of a normal session; spares applied when ``apply`` is set."""
        added = False
        for slot in range(NUM_SLOTS):
            number = session.group * NUM_SLOTS + slot
            ar, ac = self.image.free_spares(number)
            outcome = bank_outcome(session.reports[slot], ar, ac, number)
            session.outcomes[slot] = outcome
            image = self.image.macros[number]
            image.outcome = outcome.status
            if apply and outcome.status == REPAIRED:
                rows, ios = outcome.cover
                if rows or ios:
                    if len(rows) > 1 or len(ios) > 1:
                        raise ModelAmbiguity(
                            f"macro {number}: {len(rows)} rows and {len(ios)} I/Os placed at "
                            "once, the slot order among them is not specified")
                    self.image.apply(number, sorted(rows), sorted(ios), REPAIRED)
                    session.applied[number] = (sorted(rows), sorted(ios))
                    added = True
        if added:
            for slot in range(NUM_SLOTS):
                number = session.group * NUM_SLOTS + slot
                self.macro(number).set_repair(self.image.register(number))
        return added

    # -------------------------------------------------------------------------
    # Plan
    # -------------------------------------------------------------------------
    def plan(self, group_mask, first, abort=None, retest_starts=()):
        """Sessions of the run and their fates.

        ``first`` is the cycle of the run's first operation, None when the
        abort came before it. ``abort`` is the cycle in which the ``ABORT``
        write is performed. ``retest_starts`` lists the first-operation cycles seen for
        retest sessions, in order. Held and maybe sessions are settled later
        with :meth:`settle`.
        """
        self.abort = abort
        groups = [g for g in range(rm.NUM_GROUPS) if (group_mask >> g) & 1]
        if self.repair and len(groups) > 2:
            raise ModelAmbiguity("with repair, a retest may run before a third mask group "
                                 "or after it")
        retest_starts = list(retest_starts)
        pending = [(g, False) for g in groups]
        retests = []
        previous = None
        stage = RUNNING
        while pending or retests:
            if pending:
                group, retest = pending.pop(0)
            else:
                retests.sort()
                group, retest = retests.pop(0), True
            session = Session(group, retest, self.stream(group))
            self.sessions.append(session)

            # Start cycle
            if previous is None:
                session.start = first
            elif not retest and not previous.retest and previous.fate in (NORMAL, CUT):
                session.start = previous.start + previous.length
            elif retest and retest_starts:
                session.start = retest_starts.pop(0)

            # Fate
            if abort is None:
                session.fate = NORMAL
            elif stage != RUNNING:
                if retest:
                    session.fate = RETEST_AFTER
                else:
                    session.fate = MAYBE if stage == AFTER_CUT else NOT_RUN
            elif session.start is not None and session.last <= abort + 1:
                session.fate = NORMAL
            elif session.start is not None and session.start <= abort + 1:
                session.fate = CUT
            elif (previous is not None and not retest and previous.fate == NORMAL
                  and session.start == abort + ABORT_DELAY):
                session.fate = HELD
            elif retest:
                session.fate = RETEST_AFTER
            else:
                session.fate = MAYBE
            if session.fate == CUT:
                stage = AFTER_CUT
            elif session.fate != NORMAL:
                stage = STOPPED

            # Operations, analysis and retests
            if session.fate == NORMAL:
                self._issue(session, session.length)
                if session.start is not None:
                    session.marker = session.last
                if self._analyze(session, self._applies(session)):
                    retests.append(group)
            elif session.fate == CUT:
                self._issue(session, abort - session.start + ABORT_DELAY)
                session.marker = abort + ABORT_DELAY
                self._mark_aborted(session)
            elif session.fate == HELD:
                self._mark_aborted(session)
            previous = session
        return self.sessions

    def _applies(self, session):
        """Whether a normal session's new spares are applied.

        After an abort they are applied only when the session's markers were
        on ``fail_i`` :data:`SPARES_LEAD` or more cycles before the cycle in
        which the ``ABORT`` write was performed.
        """
        if not self.repair:
            return False
        if self.abort is None:
            return True
        return session.last + self.latency <= self.abort - SPARES_LEAD

    def _mark_aborted(self, session):
        for slot in range(NUM_SLOTS):
            self.image.macros[session.group * NUM_SLOTS + slot].outcome = ABORTED

    def settle(self, seen):
        """Settle held, maybe and after-abort retest sessions from what was seen.

        ``seen`` maps a session's index to (start, operations, marker cycle),
        or to None when the session never appeared. Returns a list of
        problems with the rules of section 6.6.
        """
        problems = []
        first_retest = True
        for index, session in enumerate(self.sessions):
            if session.fate not in (HELD, MAYBE, RETEST_AFTER):
                continue
            got = seen.get(index)
            label = f"group {session.group}{' retest' if session.retest else ''}"
            if got is None:
                if session.fate == HELD:
                    problems.append(f"{label}: prepared session due in cycle {session.start} "
                                    "never got its abort marker")
                elif session.fate == RETEST_AFTER:
                    problems.append(f"{label}: its spares were applied, but it was not "
                                    "retested after the abort")
                continue
            start, count, marker = got
            session.start = start if start is not None else marker
            session.marker = marker
            if session.fate == RETEST_AFTER and count == session.length:
                self._issue(session, count)
                self._analyze(session, False)
                session.fate = NORMAL
                first_retest = False
                continue
            if count:
                problems.append(f"{label}: {count} operations before its abort marker, expected "
                                + ("none" if session.fate != RETEST_AFTER else
                                   f"none or a whole retest of {session.length}"))
            if session.fate == RETEST_AFTER and not first_retest:
                problems.append(f"{label}: aborted, though only a retest prepared at the abort "
                                "may be")
            first_retest = False
            self._issue(session, min(count, session.length))
            self._mark_aborted(session)
            session.fate = HELD
        self.settled = True
        return problems

    # -------------------------------------------------------------------------
    # Results of the run
    # -------------------------------------------------------------------------
    def appeared(self):
        """Sessions that reach the test request."""
        return [s for s in self.sessions if s.fate in (NORMAL, CUT, HELD)]

    def aborted(self):
        return self.abort is not None

    def analyzed(self):
        return [s for s in self.sessions if s.fate == NORMAL]

    def irreparable(self):
        return any(o.status in IRREPARABLE for s in self.analyzed() for o in s.outcomes.values())

    def summary(self):
        """Expected ``SUMMARY`` register."""
        value = 0
        if any(o.status != NO_FAULT for s in self.analyzed() for o in s.outcomes.values()):
            value |= SUMMARY_FAULT
        if any(s.applied for s in self.sessions):
            value |= SUMMARY_REPAIRED
        if self.irreparable():
            value |= SUMMARY_IRREPARABLE
        retests = sum(1 for s in self.appeared() if s.retest)
        return value | (min(retests, 255) << SUMMARY_RETESTS_SHIFT)

    def irq_status(self):
        """Expected ``IRQ_STATUS`` after the run, cleared before it."""
        return IRQ_DONE | (IRQ_IRREPARABLE if self.irreparable() else 0)

    def passed(self):
        return not self.aborted() and not self.irreparable()

    def cycles(self, before):
        """Expected ``CYCLES``: the last complete session's length, else ``before``."""
        done = self.analyzed()
        if not done:
            return before
        return done[-1].length + self.latency

    def last_group(self, before):
        """Expected ``STATUS.GROUP``: group of the last session with an operation."""
        issued = [s for s in self.appeared() if s.issued]
        return issued[-1].group if issued else before

    def last_return(self):
        """Cycle in which the last marker of the run is back on ``fail_i``."""
        markers = [s.marker for s in self.appeared() if s.marker is not None]
        return max(markers) + self.latency if markers else None


# -----------------------------------------------------------------------------
# Self-check on hand-made cases
# -----------------------------------------------------------------------------
def _selfcheck():
    try:
        from .march_model import FAULT_STUCK1, Fault, parse_program
    except ImportError:
        from march_model import FAULT_STUCK1, Fault, parse_program
    program = parse_program("""
        up col w0
        up col r0
    """)
    lat = 7
    ops = 2048

    # Cut in group 1's session, group 2 may have been prepared
    image = rm.RepairImage()
    image.valid = True
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3)]}
    model = RunModel(image, program, 1, faults, False, lat)
    sessions = model.plan(0b110, 100, abort=100 + 1500)
    assert [s.fate for s in sessions] == [CUT, MAYBE]
    assert sessions[0].issued == 1502 and sessions[0].marker == 1602
    assert list(sessions[0].reports[0]) == [ops // 2 + 40]
    assert model.settle({1: None}) == []
    assert image.macros[8].outcome == ABORTED and image.macros[16].outcome == 0
    assert not model.passed() and model.cycles(5) == 5 and model.last_group(0) == 1

    # Abort in the cycle after the first group's last operation: the second is held
    image = rm.RepairImage()
    model = RunModel(image, program, 1, faults, False, lat)
    sessions = model.plan(0b110, 0, abort=ops - 2)
    assert [s.fate for s in sessions] == [NORMAL, HELD]
    assert sessions[0].outcomes[0].status == REPAIRED
    assert model.settle({1: (None, 0, ops)}) == []
    assert image.macros[8].outcome == REPAIRED and image.macros[16].outcome == ABORTED
    assert model.cycles(0) == ops + lat and model.last_group(0) == 1
    assert model.summary() == SUMMARY_FAULT

    # A held session may issue no operation
    model = RunModel(rm.RepairImage(), program, 1, faults, False, lat)
    model.plan(0b110, 0, abort=ops - 2)
    assert len(model.settle({1: (ops + 20, 2, ops + 22)})) == 1

    # One operation later the second group is cut after one operation
    image = rm.RepairImage()
    model = RunModel(image, program, 1, faults, False, lat)
    sessions = model.plan(0b110, 0, abort=ops - 1)
    assert [s.fate for s in sessions] == [NORMAL, CUT] and sessions[1].issued == 1
    assert model.last_group(0) == 2

    # Repair with the abort in the retest: the spares stay, the group is aborted
    image = rm.RepairImage()
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3), Fault(FAULT_STUCK1, 10, 4 * 9)]}
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b10, 0, abort=ops + 3000, retest_starts=[ops + 2000])
    assert [s.fate for s in sessions] == [NORMAL, CUT] and sessions[1].retest
    assert image.macros[8].rows[0] == rm.Slot(True, 10, False)
    assert image.macros[8].outcome == ABORTED
    assert sessions[1].reports[0] == {}
    assert model.summary() == SUMMARY_FAULT | SUMMARY_REPAIRED | (1 << SUMMARY_RETESTS_SHIFT)

    # Abort long after the first group's results were taken: it is retested after
    image = rm.RepairImage()
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b110, 0, abort=ops - 1 + lat + 600)
    assert [s.fate for s in sessions] == [NORMAL, CUT, RETEST_AFTER]
    assert image.macros[8].rows[0] == rm.Slot(True, 10, False)
    assert model.settle({2: (ops + 1000, ops, 2 * ops + 999)}) == []
    assert image.macros[8].outcome == NO_FAULT and image.macros[16].outcome == ABORTED
    assert model.cycles(0) == ops + lat and model.last_group(0) == 1
    assert model.summary() == SUMMARY_FAULT | SUMMARY_REPAIRED | (1 << SUMMARY_RETESTS_SHIFT)

    # Markers back three cycles before the abort: spares and a retest, two: neither
    for lead, fates in ((3, [NORMAL, CUT, RETEST_AFTER]), (2, [NORMAL, CUT])):
        image = rm.RepairImage()
        model = RunModel(image, program, 1, faults, True, lat)
        sessions = model.plan(0b110, 0, abort=ops - 1 + lat + lead)
        assert [s.fate for s in sessions] == fates
        assert image.macros[8].rows[0].en == (lead == 3)

    # Abort while the marker returns: analyzed, nothing applied, no retest
    image = rm.RepairImage()
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b10, 0, abort=ops + 2)
    assert [s.fate for s in sessions] == [NORMAL]
    assert image.macros[8].outcome == REPAIRED and not image.macros[8].rows[0].en

    # A single cell has two minimum covers, a row pair one
    assert len(minimum_covers({(1, 2)}, 4, 4)) == 2
    assert minimum_covers({(1, 2), (1, 5)}, 4, 4) == [(frozenset({1}), frozenset())]
    print("run_model: all self-checks passed")


if __name__ == "__main__":
    _selfcheck()

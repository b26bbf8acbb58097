# =============================================================================
# run_model.py
# Sessions, outcomes and status of a run, with abort
# =============================================================================
"""Transaction model of a ``RUN`` command on the slice, with or without an
``ABORT``, written from the interface specification: the operation stream and
session timing (sections 4.1, 5.1 and 5.2), collection and analysis (sections
5.4 and 5.5), the command rules (section 6.3), the run (section 6.4), the
abort (section 6.6) and a preparation whose chain update fails (section 7.2).

Times are cycles of the test request. A session's first operation is its
start, and the sessions of mask groups follow each other with no idle cycle.
A retest starts once its group's merge and chain update are done, which the
specification does not time, so the testbench hands in the start it saw. The
same holds for a mask group whose chain is out of step, because its
preparation shifts the chain. A group whose chain update fails in its
preparation starts no session and is left out of the run as if it had not
been in the mask. A session without operations (``BG_MASK = 0``) is its
marker alone and gives ``CYCLES = L``.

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
retest_after  Retest owed at the abort: a whole session once the abort
              markers are back, with no spares and no further retest
not_run       Never seen, outcomes unchanged
============  =================================================================

An ``ABORT`` never stops a retest. A retest running when it is performed
runs to its end with its own marker (fate normal), is analyzed, and gets no
spares because its markers return after ``A - 3``. Every later ``ABORT`` of
the run has no effect, so the model takes only the first.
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
ERR_NONE = 0
ERR_CHAIN = 6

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
        """Cycle of the last operation of a complete session, or of its lone marker."""
        return self.start + max(self.length, 1) - 1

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
        self.broken = ()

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
    def plan(self, group_mask, first, abort=None, retest_starts=(), broken=(), out_of_step=()):
        """Sessions of the run and their fates.

        ``first`` is the cycle of the run's first operation (or lone marker),
        None when the abort came before it. ``abort`` is the cycle in which
        the first ``ABORT`` write is performed. ``retest_starts`` lists the
        first-operation cycles seen for retest sessions, in order. ``broken``
        holds the groups whose chain update fails in their preparation, and
        ``out_of_step`` the groups whose chain is shifted in their
        preparation, whose start is then not timed. Held, maybe and
        after-abort retest sessions are settled later with :meth:`settle`.
        """
        self.abort = abort
        self.broken = tuple(g for g in broken if (group_mask >> g) & 1)
        groups = [g for g in range(rm.NUM_GROUPS)
                  if (group_mask >> g) & 1 and g not in self.broken]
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
            elif (not retest and not previous.retest and previous.fate in (NORMAL, CUT)
                  and previous.start is not None and previous.length
                  and group not in out_of_step):
                session.start = previous.start + previous.length
            elif retest and retest_starts:
                session.start = retest_starts.pop(0)

            # Fate
            started = session.start is not None and session.start <= abort + 1 \
                if abort is not None else False
            if abort is None:
                session.fate = NORMAL
            elif retest:
                session.fate = NORMAL if started else RETEST_AFTER
            elif stage != RUNNING:
                session.fate = MAYBE if stage == AFTER_CUT else NOT_RUN
            elif session.start is not None and session.last <= abort + 1:
                session.fate = NORMAL
            elif started:
                session.fate = CUT
            elif (previous is not None and not previous.retest and previous.fate == NORMAL
                  and session.start == abort + ABORT_DELAY):
                session.fate = HELD
            else:
                session.fate = MAYBE
            if session.fate == CUT:
                stage = AFTER_CUT
            elif session.fate not in (NORMAL, RETEST_AFTER) and stage == RUNNING:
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
        optionally followed by the marker's abort flag, or to None when the
        session never appeared. Returns a list of problems with the rules of
        section 6.6.
        """
        problems = []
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
            start, count, marker = got[:3]
            flagged = len(got) > 3 and bool(got[3])
            session.start = start if start is not None else marker
            session.marker = marker
            if session.fate == RETEST_AFTER:
                if count != session.length or flagged:
                    problems.append(f"{label}: {count} operations"
                                    f"{' and an abort marker' if flagged else ''}"
                                    f", expected the whole retest of {session.length}, which "
                                    "no ABORT stops")
                self._issue(session, min(count, session.length))
                self._analyze(session, False)
                session.fate = NORMAL
                continue
            if count:
                problems.append(f"{label}: {count} operations before its abort marker, expected "
                                "none")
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

    def error(self):
        """Expected ``ERROR.CODE`` after the run."""
        return ERR_CHAIN if self.broken else ERR_NONE

    def irq_status(self):
        """Expected ``IRQ_STATUS`` after the run, cleared before it."""
        value = IRQ_DONE | (IRQ_IRREPARABLE if self.irreparable() else 0)
        return value | (IRQ_ERROR if self.broken else 0)

    def passed(self):
        return not self.aborted() and not self.irreparable() and not self.broken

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

    # Abort in the retest: the retest runs to its end and is analyzed
    image = rm.RepairImage()
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3), Fault(FAULT_STUCK1, 10, 4 * 9)]}
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b10, 0, abort=ops + 3000, retest_starts=[ops + 2000])
    assert [s.fate for s in sessions] == [NORMAL, NORMAL] and sessions[1].retest
    assert sessions[1].issued == ops and sessions[1].marker == 2 * ops + 1999
    assert image.macros[8].rows[0] == rm.Slot(True, 10, False)
    assert image.macros[8].outcome == NO_FAULT
    assert sessions[1].reports[0] == {}
    assert model.settle({}) == []
    assert model.aborted() and not model.passed() and model.cycles(0) == ops + lat
    assert model.summary() == SUMMARY_FAULT | SUMMARY_REPAIRED | (1 << SUMMARY_RETESTS_SHIFT)

    # A faulty spare row found by a retest that an abort does not stop: no new slot
    image = rm.RepairImage()
    faults = {11: [Fault(FAULT_STUCK1, 40, 4 * io + 1) for io in range(6)]
              + [Fault(FAULT_STUCK1, 256, 4 * 7 + 1)]}
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b10, 0, abort=ops + 2500, retest_starts=[ops + 2000])
    assert [s.fate for s in sessions] == [NORMAL, NORMAL]
    assert sessions[0].applied == {11: ([40], [])}
    assert list(sessions[1].reports[3].values())[0].ios[:1] == (7,)
    assert image.macros[11].outcome == REPAIRED
    assert [slot.en for slot in image.macros[11].rows + image.macros[11].ios] == \
        [True] + [False] * 7

    # A retest owed at an abort that cut the next group runs whole, never as a marker
    image = rm.RepairImage()
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3), Fault(FAULT_STUCK1, 10, 4 * 9)]}
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b110, 0, abort=ops + 1900)
    assert [s.fate for s in sessions] == [NORMAL, CUT, RETEST_AFTER]
    assert len(model.settle({2: (None, 0, ops + 1902 + lat + 5, 1)})) == 1
    model = RunModel(rm.RepairImage(), program, 1, faults, True, lat)
    model.plan(0b110, 0, abort=ops + 1900)
    assert model.settle({2: (ops + 3000, ops, 2 * ops + 2999, 0)}) == []
    assert model.image.macros[8].outcome == NO_FAULT

    # Abort in the first retest: the second group's spares count, its retest runs after
    image = rm.RepairImage()
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3), Fault(FAULT_STUCK1, 10, 4 * 9)],
              16: [Fault(FAULT_STUCK1, 20, 4 * 2), Fault(FAULT_STUCK1, 20, 4 * 5)]}
    model = RunModel(image, program, 1, faults, True, lat)
    sessions = model.plan(0b110, 0, abort=2 * ops + 100, retest_starts=[2 * ops, 3 * ops + 50])
    assert [(s.group, s.retest, s.fate) for s in sessions] == \
        [(1, False, NORMAL), (2, False, NORMAL), (1, True, NORMAL), (2, True, RETEST_AFTER)]
    assert model.settle({3: (3 * ops + 50, ops, 4 * ops + 49, 0)}) == []
    assert image.macros[8].outcome == NO_FAULT and image.macros[16].outcome == NO_FAULT
    assert model.summary() == SUMMARY_FAULT | SUMMARY_REPAIRED | (2 << SUMMARY_RETESTS_SHIFT)

    # A group whose chain update fails is left out; the next one follows back to back
    image = rm.RepairImage()
    faults = {8: [Fault(FAULT_STUCK1, 10, 4 * 3)], 24: [Fault(FAULT_STUCK1, 30, 4 * 6)]}
    model = RunModel(image, program, 1, faults, False, lat)
    sessions = model.plan(0b1110, 0, broken=(2,))
    assert [(s.group, s.start) for s in sessions] == [(1, 0), (3, ops)]
    assert model.error() == ERR_CHAIN and not model.passed()
    assert model.irq_status() == IRQ_DONE | IRQ_ERROR
    assert image.macros[16].outcome == 0 and image.macros[24].outcome == REPAIRED
    model = RunModel(rm.RepairImage(), program, 1, faults, False, lat)
    sessions = model.plan(0b1110, 0, broken=(2,), out_of_step=(3,))
    assert [(s.group, s.start) for s in sessions] == [(1, 0), (3, None)]
    model = RunModel(rm.RepairImage(), program, 1, faults, False, lat)
    assert model.plan(0b100, None, broken=(2,)) == [] and model.cycles(9) == 9
    assert model.last_group(4) == 4 and model.summary() == 0

    # Marker-only session: CYCLES = L, STATUS.GROUP unchanged, every macro NO_FAULT
    image = rm.RepairImage()
    model = RunModel(image, program, 0, {}, True, lat)
    sessions = model.plan(0b1000, 500)
    assert sessions[0].length == 0 and sessions[0].marker == 500
    assert model.cycles(ops + lat) == lat and model.last_group(7) == 7
    assert image.macros[24].outcome == NO_FAULT and model.passed()
    assert model.last_return() == 500 + lat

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

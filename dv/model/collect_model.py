# =============================================================================
# collect_model.py
# Transaction model of fault collection and analysis
# =============================================================================
"""Outcome of one collection bank, report by report.

The model follows the handling order of the architecture, section 5.1, with
8 parent and 24 child entries at Rs = Cs = 4. It keeps the stored faults and
committed must-repair lines, decides early irreparability, and hands the rest
to the exhaustive solver for the final outcome and minimum spare count.
"""

from dataclasses import dataclass, field

try:
    from .solver import solve
except ImportError:
    from solver import solve

# -----------------------------------------------------------------------------
# Outcome codes, as in the interface specification, section 6.4
# -----------------------------------------------------------------------------
NOT_RUN = 0
NO_FAULT = 1
REPAIRED = 2
IRR_PARENT = 3
IRR_CHILD = 4
IRR_MUST = 5
IRR_SEARCH = 6
ABORTED = 7

STATUS_NAMES = {
    NOT_RUN: "NOT_RUN",
    NO_FAULT: "NO_FAULT",
    REPAIRED: "REPAIRED",
    IRR_PARENT: "IRR_PARENT",
    IRR_CHILD: "IRR_CHILD",
    IRR_MUST: "IRR_MUST",
    IRR_SEARCH: "IRR_SEARCH",
    ABORTED: "ABORTED",
}
# Early outcomes; the first failing step of a report decides (section 5.4)
EARLY = (IRR_PARENT, IRR_CHILD, IRR_MUST)

NUM_PARENTS = 8
NUM_CHILDREN = 24
REPORT_IOS = 4
COUNT_SAT = 5


# -----------------------------------------------------------------------------
# Fail reports
# -----------------------------------------------------------------------------
@dataclass
class Report:
    """One fail report as seen at the collection input."""

    valid: bool = False
    row: int = 0
    count: int = 0
    ios: tuple = ()
    eos: bool = False
    abort: bool = False

    @classmethod
    def of_word(cls, row, failing_ios, eos=False):
        ios = tuple(sorted(set(failing_ios)))
        return cls(valid=bool(ios), row=row, count=min(len(ios), COUNT_SAT),
                   ios=ios[:REPORT_IOS], eos=eos)

    @classmethod
    def marker(cls, abort=False):
        return cls(eos=True, abort=abort)

    def pack(self):
        """Bit image of bgw_fail_t: valid, row, count, io[3:0], eos, abort."""
        io_bits = 0
        for k, io in enumerate(self.ios[:REPORT_IOS]):
            io_bits |= (io & 0xFF) << (8 * k)
        word = int(self.valid)
        word = (word << 9) | (self.row & 0x1FF)
        word = (word << 3) | (self.count & 0x7)
        word = (word << 32) | io_bits
        word = (word << 1) | int(self.eos)
        word = (word << 1) | int(self.abort)
        return word


# -----------------------------------------------------------------------------
# Collection bank
# -----------------------------------------------------------------------------
@dataclass
class Parent:
    row: int
    io: int
    line_only: bool = False
    row_must: bool = False
    io_must: bool = False


@dataclass
class Child:
    parent: int
    on_row: bool
    point: tuple


@dataclass
class Bank:
    """One collection bank of the model.

    ``count_flagged`` selects whether a parent's own fault still counts
    towards its lines once one of them is committed. The specification does
    not say, and both choices are sound, so the testbench can ask for either.
    """

    ar: int
    ac: int
    macro: int = 0
    count_flagged: bool = True
    parents: list = field(default_factory=list)
    children: list = field(default_factory=list)
    must_rows: set = field(default_factory=set)
    must_ios: set = field(default_factory=set)
    any_fault: bool = False
    early: int = 0
    reports: int = 0
    flags: set = field(default_factory=set)

    # stored fault points ----------------------------------------------------
    def _points(self):
        points = []
        for p in self.parents:
            if p.line_only:
                continue
            if not self.count_flagged and (p.row_must or p.io_must):
                continue
            points.append((p.row, p.io))
        points += [c.point for c in self.children]
        return points

    def stored(self):
        """Every stored fault point, parents with a committed line included."""
        points = {(p.row, p.io) for p in self.parents if not p.line_only}
        return points | {c.point for c in self.children}

    def _parent_on_row(self, row):
        for i, p in enumerate(self.parents):
            if not p.line_only and p.row == row:
                return i
        return None

    def _parent_on_io(self, io):
        for i, p in enumerate(self.parents):
            if not p.line_only and p.io == io:
                return i
        return None

    # commits ------------------------------------------------------------------
    def _commit(self, on_row, line):
        committed = self.must_rows if on_row else self.must_ios
        if line in committed:
            return
        committed.add(line)
        if len(committed) > (self.ar if on_row else self.ac):
            self._flag(IRR_MUST)
            return
        index = self._parent_on_row(line) if on_row else self._parent_on_io(line)
        if index is not None:
            if on_row:
                self.parents[index].row_must = True
            else:
                self.parents[index].io_must = True
        elif len(self.parents) >= NUM_PARENTS:
            self._flag(IRR_PARENT)
        elif on_row:
            self.parents.append(Parent(line, 0, line_only=True, row_must=True))
        else:
            self.parents.append(Parent(0, line, line_only=True, io_must=True))
        axis = 0 if on_row else 1
        self.children = [c for c in self.children if c.point[axis] != line]

    def _flag(self, code):
        """Keep the early conditions of a report in the order its steps raise them."""
        if code not in self.flags:
            self.flags.append(code)

    # storage ------------------------------------------------------------------
    def _store(self, point):
        row, io = point
        index = self._parent_on_row(row)
        on_row = True
        if index is None:
            index = self._parent_on_io(io)
            on_row = False
        if index is None:
            if len(self.parents) >= NUM_PARENTS:
                self._flag(IRR_PARENT)
            else:
                self.parents.append(Parent(row, io))
        elif len(self.children) >= NUM_CHILDREN:
            self._flag(IRR_CHILD)
        else:
            self.children.append(Child(index, on_row, point))

    # one report ---------------------------------------------------------------
    def report(self, rep):
        """Handle one report; the first early condition its steps raise decides."""
        if not rep.valid:
            return
        self.reports += 1
        self.any_fault = True
        if self.early or rep.row in self.must_rows:
            return
        self.flags = []
        self._handle(rep)
        if self.flags:
            self.early = self.flags[0]

    def _handle(self, rep):
        stored = self.stored()
        new = [(rep.row, io) for io in rep.ios
               if io not in self.must_ios and (rep.row, io) not in stored]
        if rep.count > self.ac:
            self._commit(True, rep.row)
            return

        points = self._points()
        row_count = sum(1 for r, _ in points if r == rep.row) + len(new)
        commit_row = row_count > self.ac
        commit_ios = [io for _, io in new
                      if sum(1 for _, c in points if c == io) + 1 > self.ar]
        if commit_row:
            self._commit(True, rep.row)
        for io in commit_ios:
            self._commit(False, io)
        if commit_row:
            return
        for point in new:
            if point[1] not in self.must_ios:
                self._store(point)

    # analysis -----------------------------------------------------------------
    def outcome(self):
        """Expected result of the analyzer for this bank."""
        if not self.any_fault:
            return Outcome(NO_FAULT, 0, Outcome.no_solution())
        if self.early:
            return Outcome(self.early, None, None)
        rest = {f for f in self.stored()
                if f[0] not in self.must_rows and f[1] not in self.must_ios}
        sol = solve(rest, self.ar - len(self.must_rows),
                    self.ac - len(self.must_ios))
        if not sol.repairable:
            return Outcome(IRR_SEARCH, None, None)
        rows = set(sol.rows) | self.must_rows
        ios = set(sol.ios) | self.must_ios
        return Outcome(REPAIRED, len(rows) + len(ios), (rows, ios))


@dataclass
class Outcome:
    status: int
    spares: object
    cover: object

    @staticmethod
    def no_solution():
        return (set(), set())

    def __str__(self):
        name = STATUS_NAMES[self.status]
        if self.status == REPAIRED:
            rows, ios = self.cover
            return f"{name} {self.spares} spares rows={sorted(rows)} ios={sorted(ios)}"
        return name


def run_bank(reports, ar, ac, macro=0, count_flagged=True):
    """Feed a report stream up to its marker and return the closed bank."""
    bank = Bank(ar, ac, macro, count_flagged)
    for rep in reports:
        bank.report(rep)
    return bank


# -----------------------------------------------------------------------------
# Report streams from a fault map
# -----------------------------------------------------------------------------
ROW_FAST = "row_fast"
COL_FAST = "col_fast"
COMPLEMENT = "complement"


def word_order(order, words, down):
    """Word addresses of one element, interface specification section 5.1."""
    rows = words // 4
    if order == ROW_FAST:
        seq = [(i % rows) * 4 + i // rows for i in range(words)]
    elif order == COMPLEMENT:
        seq = [i // 2 if i % 2 == 0 else (words - 1) - i // 2
               for i in range(words)]
    else:
        seq = list(range(words))
    return seq[::-1] if down else seq


def element_reports(cells, order, down, words):
    """Reports of one read element over the cells that fail in it.

    ``cells`` maps a word address to the failing I/Os of that word in this
    element. Only failing words produce a report, and they come in the
    element's address order.
    """
    reports = []
    for addr in word_order(order, words, down):
        if cells.get(addr):
            reports.append(Report.of_word(addr >> 2, cells[addr]))
    return reports


# -----------------------------------------------------------------------------
# Random fault maps near the spare limits
# -----------------------------------------------------------------------------
@dataclass
class MapCase:
    """One macro's faults, free spares and the report stream that tests it."""

    name: str
    macro: int
    ar: int
    ac: int
    faults: set
    reports: list

    def describe(self):
        return (f"{self.name} macro={self.macro} ar={self.ar} ac={self.ac} "
                f"faults={sorted(self.faults)}")


def geometry(macro):
    """(words, rows, I/Os) of a macro: data below 128, tag and state above."""
    return (2048, 512, 72) if macro >= 128 else (1024, 256, 144)


def build_reports(rng, cells, words, passes=None, marker_alone=None):
    """Report stream of a map over several read elements, then the marker.

    ``cells`` lists (row, io, mux) failing cells. Each cell fails in a random
    non-empty subset of the read elements, so one fault is reported again and
    again, and the element orders mix row fast, column fast and complement.
    """
    if passes is None:
        passes = rng.randint(1, 4)
    fails_in = {cell: [rng.random() < 0.7 for _ in range(passes)]
                for cell in cells}
    for cell, mask in fails_in.items():
        if not any(mask):
            mask[rng.randrange(passes)] = True
    reports = []
    for k in range(passes):
        words_cells = {}
        for (row, io, mux), mask in fails_in.items():
            if mask[k]:
                words_cells.setdefault(row * 4 + mux, set()).add(io)
        order = rng.choice([ROW_FAST, COL_FAST, COL_FAST, COMPLEMENT])
        reports += element_reports(words_cells, order, rng.random() < 0.5,
                                   words)
    if marker_alone is None:
        marker_alone = rng.random() < 0.5
    if reports and not marker_alone:
        reports[-1].eos = True
    else:
        reports.append(Report.marker())
    return reports


def cells_of(rng, faults, spread=0.15):
    """Failing cells of a fault map: one mux a fault, sometimes more."""
    cells = []
    for row, io in sorted(faults):
        muxes = {rng.randrange(4)}
        while rng.random() < spread:
            muxes.add(rng.randrange(4))
        cells += [(row, io, mux) for mux in sorted(muxes)]
    return cells


def random_map(rng, index=0):
    """A fault map near the spare limits, with its report stream."""
    macro = rng.randrange(128) if rng.random() < 0.85 else rng.randrange(128, 136)
    words, num_rows, num_ios = geometry(macro)
    if rng.random() < 0.65:
        ar, ac = 4, 4
    else:
        ar, ac = rng.randint(0, 4), rng.randint(0, 4)

    # Address window: clustered maps share lines by chance
    row_span = rng.choice([12, 24, 64, num_rows])
    io_span = rng.choice([12, 24, 48, num_ios])
    row_base = rng.randrange(num_rows - row_span + 1)
    io_base = rng.randrange(num_ios - io_span + 1)

    def any_row():
        return row_base + rng.randrange(row_span)

    def any_io():
        return io_base + rng.randrange(io_span)

    # Dense small windows and crosses search deepest and fill the stores
    pick = rng.random()
    if pick < 0.2:
        return _dense_map(rng, index, macro, ar, ac)
    if pick < 0.3:
        return _cross_map(rng, index, macro, ar, ac)

    # Hidden solution lines
    style = rng.choice(["mixed", "mixed", "scattered", "orthogonal", "must"])
    num_sol_rows = max(0, ar - (rng.random() < 0.3))
    num_sol_ios = max(0, ac - (rng.random() < 0.3))
    sol_rows = set()
    while len(sol_rows) < num_sol_rows:
        sol_rows.add(any_row())
    sol_ios = set()
    while len(sol_ios) < num_sol_ios:
        sol_ios.add(any_io())

    faults = set()
    for row in sol_rows:
        if style == "orthogonal":
            count = 1
        elif style == "must" or rng.random() < 0.15:
            count = rng.randint(ac + 1, ac + 4)
        else:
            count = rng.randint(1, max(1, ac))
        for _ in range(count):
            faults.add((row, any_io()))
    for io in sol_ios:
        if style == "orthogonal":
            count = 1
        elif style == "must" or rng.random() < 0.15:
            count = rng.randint(ar + 1, ar + 4)
        else:
            count = rng.randint(1, max(1, ar))
        for _ in range(count):
            faults.add((any_row(), io))
    if style == "scattered" and sol_rows and sol_ios:
        for _ in range(rng.randint(1, 4)):
            faults.add((rng.choice(sorted(sol_rows)), rng.choice(sorted(sol_ios))))

    # Faults beyond the hidden solution
    extra = rng.choice([0, 0, 0, 1, 1, 2, 3])
    for _ in range(extra):
        faults.add((any_row(), any_io()))
    if rng.random() < 0.02:
        faults = set()

    cells = cells_of(rng, faults)
    # Must rows sometimes fail in one word, so the count saturates
    if rng.random() < 0.3:
        for row in sol_rows:
            ios = [c for r, c in faults if r == row]
            if len(ios) > ac:
                mux = rng.randrange(4)
                cells = [cell for cell in cells if cell[0] != row]
                cells += [(row, io, mux) for io in ios]
    reports = build_reports(rng, cells, words)
    return MapCase(f"random{index}", macro, ar, ac, faults, reports)


def _finish(rng, index, macro, ar, ac, faults, style):
    words = geometry(macro)[0]
    reports = build_reports(rng, cells_of(rng, faults), words)
    return MapCase(f"{style}{index}", macro, ar, ac, faults, reports)


def _dense_map(rng, index, macro, ar, ac):
    """Faults scattered over a window of about ten rows and ten I/Os."""
    _, num_rows, num_ios = geometry(macro)
    rows = rng.randint(8, 12)
    ios = rng.randint(8, 12)
    row_base = rng.randrange(num_rows - rows + 1)
    io_base = rng.randrange(num_ios - ios + 1)
    count = rng.randint(ar + ac + 1, 2 * (ar + ac) + 6)
    faults = set()
    for _ in range(count):
        faults.add((row_base + rng.randrange(rows), io_base + rng.randrange(ios)))
    return _finish(rng, index, macro, ar, ac, faults, "dense")


def _cross_map(rng, index, macro, ar, ac):
    """Orthogonal parents, each with children along its row and its I/O."""
    _, num_rows, num_ios = geometry(macro)
    parents = rng.randint(max(1, ar + ac - 2), max(1, ar + ac)) + (rng.random() < 0.1)
    rows = rng.sample(range(num_rows), parents + 40)
    ios = rng.sample(range(num_ios), parents + 40)
    spare_rows = rows[parents:]
    spare_ios = ios[parents:]
    faults = set()
    for k in range(parents):
        faults.add((rows[k], ios[k]))
        for _ in range(rng.randint(0, max(0, ac - 1) + (rng.random() < 0.1))):
            faults.add((rows[k], rng.choice(spare_ios)))
        for _ in range(rng.randint(0, max(0, ar - 1) + (rng.random() < 0.1))):
            faults.add((rng.choice(spare_rows), ios[k]))
    return _finish(rng, index, macro, ar, ac, faults, "cross")


def survey(seed, count):
    """Model and solver over random maps, without a design."""
    import random
    rng = random.Random(seed)
    tally = {}
    repairable = overflow_repairable = 0
    for index in range(count):
        case = random_map(rng, index)
        bank = run_bank(case.reports, case.ar, case.ac, case.macro)
        expect = bank.outcome()
        sol = solve(case.faults, case.ar, case.ac)
        tally[expect.status] = tally.get(expect.status, 0) + 1
        alt = run_bank(case.reports, case.ar, case.ac, case.macro, False).outcome()
        if alt.status != expect.status:
            print(f"counting rules differ: {expect} / {alt}: {case.describe()}")
        if sol.repairable:
            repairable += 1
        if expect.status == REPAIRED:
            assert sol.repairable and expect.spares == sol.spares, case.describe()
        elif expect.status in (IRR_MUST, IRR_SEARCH):
            assert not sol.repairable, case.describe()
        elif expect.status in (IRR_PARENT, IRR_CHILD) and sol.repairable:
            overflow_repairable += 1
            print(f"overflow on a repairable map: {case.describe()}")
    names = {STATUS_NAMES[k]: v for k, v in sorted(tally.items())}
    print(f"seed {seed}: {count} maps, solver-repairable {repairable}, "
          f"overflow on repairable {overflow_repairable}, {names}")


def _self_test():
    # Single fault: one I/O spare or one row
    bank = run_bank([Report.of_word(7, [3]), Report.marker()], 4, 4)
    assert bank.outcome().status == REPAIRED and bank.outcome().spares == 1
    # No report at all
    assert run_bank([Report.marker()], 4, 4).outcome().status == NO_FAULT
    # Count above ac commits the row at once
    bank = run_bank([Report.of_word(9, [1, 2, 3])], 4, 2)
    assert bank.must_rows == {9} and not bank.children
    # A 0-I/O bank commits every failing row
    bank = run_bank([Report.of_word(9, [1]), Report.of_word(12, [1])], 4, 0)
    assert bank.must_rows == {9, 12}
    assert bank.outcome().status == REPAIRED and bank.outcome().spares == 2
    # Must rows beyond ar
    bank = run_bank([Report.of_word(r, [1, 2, 3, 4, 5]) for r in range(5)], 4, 4)
    assert bank.early == IRR_MUST
    # Nine orthogonal faults overflow the parents
    bank = run_bank([Report.of_word(r, [r]) for r in range(9)], 4, 4)
    assert bank.early == IRR_PARENT
    # Must line found by counting absorbs its children
    reps = [Report.of_word(5, [10]), Report.of_word(5, [11]),
            Report.of_word(5, [12]), Report.of_word(5, [13])]
    bank = run_bank(reps, 4, 4)
    assert len(bank.children) == 3 and not bank.must_rows
    bank.report(Report.of_word(5, [14]))
    assert bank.must_rows == {5} and not bank.children
    assert bank.parents[0].row_must
    # Repeated reports store nothing twice
    bank = run_bank([Report.of_word(5, [10, 11])] * 6, 4, 4)
    assert len(bank.parents) == 1 and len(bank.children) == 1
    # Packing
    rep = Report.of_word(0x1FF, [1, 2, 3, 4, 5, 6], eos=True)
    word = rep.pack()
    assert word >> 46 == 1 and (word >> 37) & 0x1FF == 0x1FF
    assert (word >> 34) & 7 == 5 and (word >> 2) & 0xFF == 1
    assert (word >> 26) & 0xFF == 4 and (word >> 1) & 1 == 1
    # Address orders
    assert word_order(ROW_FAST, 16, False)[:5] == [0, 4, 8, 12, 1]
    assert word_order(COMPLEMENT, 8, False) == [0, 7, 1, 6, 2, 5, 3, 4]
    print("collect model self-test passed")


if __name__ == "__main__":
    import sys
    _self_test()
    if len(sys.argv) > 1:
        survey(int(sys.argv[1]), int(sys.argv[2]) if len(sys.argv) > 2 else 2000)

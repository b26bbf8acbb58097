# =============================================================================
# solver.py
# Exhaustive spare allocation, the independent reference
# =============================================================================
"""Exact minimum cover of a fault set by spare rows and spare I/Os.

A fault is a (row, io) pair. A cover is a set of rows and a set of I/Os such
that every fault lies on a chosen row or a chosen I/O. The solver finds
whether a cover exists with at most ``ar`` rows and ``ac`` I/Os and, if so,
one with the fewest spares in total.
"""

from collections import Counter


class Solution:
    """Outcome of one solve: repairable flag, spare count and one cover."""

    def __init__(self, repairable, rows=(), ios=()):
        self.repairable = repairable
        self.rows = frozenset(rows)
        self.ios = frozenset(ios)

    @property
    def spares(self):
        return len(self.rows) + len(self.ios) if self.repairable else None

    def __repr__(self):
        if not self.repairable:
            return "Solution(irreparable)"
        return (f"Solution({self.spares} spares, rows={sorted(self.rows)}, "
                f"ios={sorted(self.ios)})")


# -----------------------------------------------------------------------------
# Forced lines
# -----------------------------------------------------------------------------
def _force(faults, rows, ios, ar_left, ac_left):
    """Take every line that no cover can avoid, until none is left.

    A row with more faults than the I/O spares left needs a spare row, and an
    I/O with more faults than the row spares left needs a spare I/O. Returns
    None when the forced lines alone exceed the spares.
    """
    faults = set(faults)
    rows = set(rows)
    ios = set(ios)
    while True:
        row_count = Counter(r for r, _ in faults)
        io_count = Counter(c for _, c in faults)
        must_rows = [r for r, n in row_count.items() if n > ac_left]
        must_ios = [c for c, n in io_count.items() if n > ar_left]
        if not must_rows and not must_ios:
            return faults, rows, ios, ar_left, ac_left
        if must_rows:
            if len(must_rows) > ar_left:
                return None
            rows.update(must_rows)
            ar_left -= len(must_rows)
            taken = set(must_rows)
            faults = {f for f in faults if f[0] not in taken}
        else:
            if len(must_ios) > ac_left:
                return None
            ios.update(must_ios)
            ac_left -= len(must_ios)
            taken = set(must_ios)
            faults = {f for f in faults if f[1] not in taken}


def _lower_bound(faults):
    """Greedy set of faults that share no line, each needing its own spare."""
    used_rows = set()
    used_ios = set()
    bound = 0
    for r, c in sorted(faults):
        if r not in used_rows and c not in used_ios:
            used_rows.add(r)
            used_ios.add(c)
            bound += 1
    return bound


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def solve(faults, ar, ac):
    """Return the minimum-spare Solution for ``faults`` with ``ar``, ``ac``."""
    faults = set(faults)
    if not faults:
        return Solution(True)
    best = [None]

    def search(faults, rows, ios, ar_left, ac_left):
        forced = _force(faults, rows, ios, ar_left, ac_left)
        if forced is None:
            return
        faults, rows, ios, ar_left, ac_left = forced
        used = len(rows) + len(ios)
        if not faults:
            if best[0] is None or used < best[0][0]:
                best[0] = (used, frozenset(rows), frozenset(ios))
            return
        if ar_left + ac_left == 0:
            return
        bound = used + _lower_bound(faults)
        if bound > ar_left + ac_left + used:
            return
        if best[0] is not None and bound >= best[0][0]:
            return
        # Branch on the fault whose lines hold the most faults
        row_count = Counter(r for r, _ in faults)
        io_count = Counter(c for _, c in faults)
        r, c = max(faults, key=lambda f: (row_count[f[0]] + io_count[f[1]], f))
        if ar_left:
            search({f for f in faults if f[0] != r}, rows | {r}, ios,
                   ar_left - 1, ac_left)
        if ac_left:
            search({f for f in faults if f[1] != c}, rows, ios | {c},
                   ar_left, ac_left - 1)

    search(faults, set(), set(), ar, ac)
    if best[0] is None:
        return Solution(False)
    _, rows, ios = best[0]
    return Solution(True, rows, ios)


def covers(faults, rows, ios):
    """True when every fault lies on one of ``rows`` or ``ios``."""
    rows = set(rows)
    ios = set(ios)
    return all(r in rows or c in ios for r, c in faults)


def brute_force(faults, ar, ac):
    """Minimum spare count by plain enumeration, for self-tests on small maps."""
    from itertools import combinations
    faults = set(faults)
    if not faults:
        return 0
    all_rows = sorted({r for r, _ in faults})
    all_ios = sorted({c for _, c in faults})
    best = None
    for nr in range(min(ar, len(all_rows)) + 1):
        for rows in combinations(all_rows, nr):
            left = {c for r, c in faults if r not in rows}
            if len(left) <= ac:
                total = nr + len(left)
                if best is None or total < best:
                    best = total
    return best


# -----------------------------------------------------------------------------
# Search tree of the architecture, counted node by node
# -----------------------------------------------------------------------------
def tree_nodes(stored, parents, ar, ac, stop_at_bound=True):
    """Count the nodes of the line-fail-count search over ``stored`` faults.

    ``stored`` lists the faults in stored order, parents first, and
    ``parents`` is the set of parent faults. Each node branches on the first
    uncovered fault, trying the line with the higher uncovered count first
    (the row on a tie). A forced line cuts the other branch, an exhausted
    spare type cuts its branch, and used spares plus uncovered parents at or
    above the best solution cut the node. Returns (nodes, best spares or None,
    node index at which the first solution was reached).
    """
    state = {"nodes": 0, "best": None, "first": None}
    root_bound = len(parents)

    def visit(rows, ios):
        state["nodes"] += 1
        uncovered = [f for f in stored if f[0] not in rows and f[1] not in ios]
        used = len(rows) + len(ios)
        if not uncovered:
            if state["best"] is None or used < state["best"]:
                state["best"] = used
                if state["first"] is None:
                    state["first"] = state["nodes"]
            return
        left_parents = sum(1 for f in uncovered if f in parents)
        if state["best"] is not None and used + left_parents >= state["best"]:
            return
        r, c = uncovered[0]
        ar_left = ar - len(rows)
        ac_left = ac - len(ios)
        row_n = sum(1 for f in uncovered if f[0] == r)
        io_n = sum(1 for f in uncovered if f[1] == c)
        row_forced = row_n > ac_left
        io_forced = io_n > ar_left
        try_row = ar_left > 0 and (not io_forced or row_forced)
        try_io = ac_left > 0 and not row_forced
        order = ["row", "io"] if row_n >= io_n else ["io", "row"]
        for kind in order:
            if stop_at_bound and state["best"] is not None \
                    and state["best"] <= root_bound:
                return
            if kind == "row" and try_row:
                visit(rows | {r}, ios)
            if kind == "io" and try_io:
                visit(rows, ios | {c})

    visit(frozenset(), frozenset())
    return state["nodes"], state["best"], state["first"]


# -----------------------------------------------------------------------------
# Self-test on hand-solved maps
# -----------------------------------------------------------------------------
def _self_test():
    import random

    # Hand-solved maps: (faults, ar, ac, expected minimum or None)
    hand = [
        ([], 4, 4, 0),
        ([(3, 7)], 4, 4, 1),
        ([(3, 7)], 0, 0, None),
        ([(3, 7)], 0, 1, 1),
        ([(1, 1), (1, 2), (1, 3), (1, 4), (1, 5)], 1, 4, 1),
        ([(1, 1), (1, 2), (1, 3), (1, 4), (1, 5)], 0, 4, None),
        ([(1, 1), (2, 1), (3, 1), (4, 1), (5, 1)], 4, 0, None),
        ([(1, 1), (2, 2), (3, 3), (4, 4), (5, 5), (6, 6), (7, 7), (8, 8)],
         4, 4, 8),
        ([(1, 1), (2, 2), (3, 3), (4, 4), (5, 5), (6, 6), (7, 7), (8, 8),
          (9, 9)], 4, 4, None),
        ([(1, 1), (1, 2), (2, 1), (2, 2)], 4, 4, 2),
        ([(1, 1), (1, 2), (2, 1), (2, 2)], 1, 1, None),
        ([(1, 1), (1, 2), (2, 1), (2, 2)], 2, 0, 2),
    ]
    for faults, ar, ac, expect in hand:
        got = solve(faults, ar, ac)
        assert got.spares == expect, (faults, ar, ac, got, expect)
        if got.repairable:
            assert covers(faults, got.rows, got.ios)
            assert len(got.rows) <= ar and len(got.ios) <= ac

    # Both maps of the search-cap finding: one 8-spare solution each
    dr1a = [(0, 6), (1, 1), (2, 4), (2, 5), (3, 4), (3, 5), (4, 3), (4, 8),
            (5, 3), (5, 5), (5, 7), (6, 7), (7, 3), (8, 3), (9, 1), (9, 6),
            (9, 7), (9, 8)]
    got = solve(dr1a, 4, 4)
    assert got.spares == 8, got
    assert got.rows == {0, 1, 4, 9} and got.ios == {3, 4, 5, 7}, got
    dr1b = [(1, 1), (1, 3), (2, 2), (2, 4), (3, 3), (4, 4)]
    dr1b += [(j, j) for j in range(5, 9)] + [(j, 10 + j) for j in range(5, 9)]
    dr1b += [(10 + i, i) for i in range(1, 5)]
    got = solve(dr1b, 4, 4)
    assert got.spares == 8, got
    assert got.ios == {1, 2, 3, 4} and got.rows == {5, 6, 7, 8}, got

    # Random maps against plain enumeration
    rng = random.Random(7)
    for _ in range(3000):
        n = rng.randint(0, 14)
        span = rng.randint(3, 10)
        faults = {(rng.randrange(span), rng.randrange(span)) for _ in range(n)}
        ar = rng.randint(0, 4)
        ac = rng.randint(0, 4)
        got = solve(faults, ar, ac)
        assert got.spares == brute_force(faults, ar, ac), (faults, ar, ac, got)
        if got.repairable:
            assert covers(faults, got.rows, got.ios)
            assert len(got.rows) <= ar and len(got.ios) <= ac
    print("solver self-test passed")


if __name__ == "__main__":
    _self_test()

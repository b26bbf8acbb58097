=====================
Redundancy analyzer
=====================

Each slot has one ``bgw_analyze``. It copies a frozen collection bank into
local registers, builds a row-match and an I/O-match mask for every stored
fault, and runs an exhaustive line-fail-count branch-and-bound search for the
allocation with the fewest spares. The tree is split into eight fixed subtrees,
which four two-stage node units search in parallel while sharing the best
solution found so far. The result lists the committed must-repair lines and the
lines chosen by the search, and is held until the repair unit takes it.

1 Operation
===========

1.1 Load
--------

The analyzer takes a bank when ``bank_valid_i`` is high and no result is held.
In that cycle (cycle 0) it registers the header, the must-repair flags and the
full coordinates of every entry. A row child takes its parent's row and its
``other`` field as I/O, and an I/O child takes its parent's I/O and its
``other`` field as row. In cycle 1 it pulses ``bank_release_o``, compares every
pair of faults on row and on I/O, and registers the two match masks of each
fault. Faults on a committed line are marked covered, and the spares left to the
search are computed as shown below.

.. code-block:: text

   rows_left = min(ar, Rs) - committed rows
   ios_left  = min(ac, Cs) - committed I/Os

The search starts in cycle 2. Outcomes that need no search are registered in
cycle 2 and shown from cycle 3.

1.2 Search tree
---------------

Faults are numbered in stored order: parent entry ``p`` (valid and not
line-only) is fault ``p``, and valid child entry ``c`` is fault ``Np + c``. A
node is the list of lines chosen so far. A node with no uncovered fault is a
solution. Otherwise let ``f`` be the lowest-numbered uncovered fault, ``nr`` and
``ni`` the numbers of uncovered faults on its row and on its I/O (``f``
included), and ``R`` and ``C`` the rows and I/Os still free. The branches are
defined as follows.

- The row is forced when ``nr > C``, and the I/O is forced when ``ni > R``.
- The row branch exists when ``R > 0`` and the row is forced or the I/O is not.
- The I/O branch exists when ``C > 0`` and the row is not forced.
- The row branch is tried first when ``nr >= ni``, and the I/O branch otherwise.

When both lines are forced only the row branch exists, and the I/O is forced
again one level down. A node has at most ``Rs`` rows and ``Cs`` I/Os, so the tree
holds at most ``C(Rs+Cs+2, Rs+1) - 1`` nodes, which is 251 at Rs = Cs = 4.

A child is also cut by the bound. Its need is the number of uncovered parents,
or 1 when only children are uncovered, because parents pairwise share no line
and so each one needs its own spare. The child is cut when its need exceeds the
spares left, or when its spares used plus its need do not beat the best
solution (section 1.3). These cuts never remove the solution that is returned.

1.3 Subtrees and the best solution
----------------------------------

The eight contexts are numbered 0 to 7 in depth-first order. Context ``k``
starts at the root and, at depths 0, 1 and 2, takes the first branch where bit
``2 - d`` of ``k`` is 0 and the second branch where it is 1. A context whose
branch does not exist has an empty subtree. A solution reached above depth 3
belongs to the lowest context below it, and the others on that path stop. From
depth 3 each context runs its own depth-first search with a stack, always
continuing with the first branch and pushing the second.

The best solution is kept as cost (spares chosen by the search) and owner
context. A new solution beats it when its cost is lower, or equal with a lower
owner. A context only records or expands a candidate that beats the best, so
within one context the first solution found in depth-first order is kept. The
tie-break rule is therefore the following.

   Among the allocations with the fewest spares, the analyzer returns the one
   that a sequential depth-first search of the tree of section 1.2 reaches
   first.

The result depends only on the bank and the spares, never on the order in which
the contexts find their solutions. Context ``k`` stops early when the best cost
equals the root need and the owner is ``k`` or lower, because no later context
can then win. The search ends when all eight contexts have stopped.

1.4 Result
----------

The outcome is chosen in the order of the table below, the first matching row
applying.

=================  =================================================  ==========
Status             Condition                                          finished
=================  =================================================  ==========
``IRR_PARENT``     ``parent_overflow`` set in the header              1
``IRR_CHILD``      ``child_overflow`` set                             1
``IRR_MUST``       ``must_overflow`` set, or committed rows above     1
                   ``min(ar, Rs)``, or committed I/Os above
                   ``min(ac, Cs)``
``NO_FAULT``       No valid parent entry                              1
``REPAIRED``       Every fault lies on a committed line               1
``REPAIRED``       The search found an allocation                     1, 0 at cap
``IRR_SEARCH``     The search found no allocation                     1, 0 at cap
=================  =================================================  ==========

A repaired result lists the committed rows in parent-entry order, then the
search's rows in the order chosen from the root. The rows fill slots 0 upward
with ``row_en`` set, and the I/Os are listed the same way. Unused slots and
every slot of another outcome have enable 0 and address 0. ``macro`` is copied
from the header. ``result_valid_o`` and ``result_o`` stay unchanged until
``result_ready_i`` is seen high, and the next bank is loaded one cycle later at
the earliest.

2 Node units
============

Each node unit serves contexts ``2u`` and ``2u + 1`` in alternate cycles, so
every context advances one node every two cycles and each unit completes one
node per cycle. The two stages are listed below.

=====  =========================================================================
Stage  Work
=====  =========================================================================
A      Find the first uncovered fault, select its two match masks, and AND them
       with the uncovered set
B      Count both lines, apply the forced and exhausted cuts, build both
       children, count their uncovered parents, compare with the best, record a
       solution, and choose the next node (first child, stack top, or stop)
=====  =========================================================================

The stack holds ``Rs + Cs - 3`` nodes per context (5 at Rs = Cs = 4). A node
holds its uncovered set, its row and I/O counts and the fault index of every
chosen line. The four candidates of one cycle are compared in pairs with each
other and with the best solution at once, the winner of the former comparison
tree (pairs of units, then the two pair winners) is decoded from these results,
and it is written into the best-solution register in that cycle. The node units,
the best solution and the cycle count are cleared in every load cycle, also when
no search follows, because nothing reads them outside a search. Because a context's next
stage B comes two cycles after its last, it always sees its own previous
solution.

Synthesis of one analyzer at Rs = Cs = 4 for the ASAP7 slow corner (RVT
cells) gave 41,432 cells, of which 6,219 are registers, and an estimated period
of 1,217 ps against the 1,667 ps clock. The longest path runs from stage B
through the candidate compare into the best-solution register. This is a
synthesis estimate with a layout model, not a routed result.

3 Cycle budget and cap
======================

A subtree whose root has ``r`` rows and ``3 - r`` I/Os holds at most
``C(Rs+Cs-1, Rs-r+1) - 1`` nodes. At Rs = Cs = 4 that is 20, 34, 34 and 20 for
``r`` from 0 to 3, which with the 7 nodes above depth 3 makes up the 251. Every
node a context processes is a distinct node of its path or its subtree, and a
solution or a cut child is decided when its parent is processed, so a context
processes at most 3 + 34 = 37 nodes.

The worst context is an odd one, whose first stage A is in cycle 3. Its 37th
stage B falls in cycle 76, the search end is seen in cycle 77, and the result is
valid in cycle 78. The search therefore runs for at most 76 cycles (cycles 2 to
77). The cap stops the search after ``SearchCap = 3 * 76 / 2 = 114`` cycles, so
the worst tree ends 38 cycles before the cap and the ``finished`` flag is 0
only if the analysis logic has failed. The RTL derives both figures from
``Rs`` and ``Cs`` and stops elaboration if the worst tree exceeds this default.
``SearchCap`` is a parameter so that the unit test can build a smaller cap and
reach it. A capped search ends ``SearchCap + 2`` cycles after the bank is
first seen and reports the best solution held at that point, or
``IRR_SEARCH`` when there is none.

The latencies counted from the cycle in which ``bank_valid_i`` is first seen
high are listed below.

==================================  ===========  ===========
Case                                Rs = Cs = 4  Rs = Cs = 2
==================================  ===========  ===========
Bank release (``bank_release_o``)   1            1
Outcome without a search            3            3
Worst tree                          78           14
Search stopped at the cap           116          20
==================================  ===========  ===========

With collection taking at most 3 cycles after the marker, the worst tree gives
a result 81 cycles after the marker reaches the slot's fail input, and the cap
119, both within the 160-cycle budget at collar depth 3.

4 Sizes
=======

The sizes that follow from the parameters are listed below.

======================  ===========  ===========
Item                    Rs = Cs = 4  Rs = Cs = 2
======================  ===========  ===========
Faults (parents)        32 (8)       8 (4)
Contexts, node units    8, 4         8, 4
Stack depth             5            1
Tree nodes              251          19
Largest subtree         34           2
Search cycles, worst    76           12
Search cap              114          18
======================  ===========  ===========

5 Assertions
============

The module carries the concurrent assertions listed below.

====================  ==========================================================
Assertion             Property
====================  ==========================================================
``ResultRows_A``      A valid result enables no more rows than ``ar``
``ResultIos_A``       A valid result enables no more I/Os than ``ac``
``ResultCovers_A``    A repaired result covers every stored fault
``ResultHeld_A``      ``result_valid_o`` stays high until ``result_ready_i``
``ResultStable_A``    ``result_o`` is stable while held
``ReleaseOnce_A``     ``bank_release_o`` is a one-cycle pulse
``ReleaseLoad_A``     The bank is released only in the load cycle
``ReleaseHeld_A``     No bank is released while a result is held
``CapNotHit_A``       The search never reaches a cap at or above the worst tree
``PushRoom_A``        A context never pushes onto a full stack
``NodeUncovered_A``   A node being expanded has an uncovered fault
``RowsBound_A``       A node never holds more rows than are free
``IosBound_A``        A node never holds more I/Os than are free
``PhaseCopy_A``       The copy of the phase for the node select agrees
====================  ==========================================================

6 Unit test
===========

The smoke test (``dv/tests/unit/test_analyze_smoke.py`` on the wrapper
``tb_analyze_unit``) runs the outcomes that need no search, small hand-solved
maps covering the branch order, exhausted spares, a committed row and an
unsolvable map, and at Rs = Cs = 4 both maps of the search-cap finding, which
must return their only 8-spare repair with ``finished`` set. It runs at
Rs = Cs = 4 and, with its two cap maps left out, at Rs = Cs = 2.

No bank reaches the product's cap, so the cap test
(``dv/tests/unit/test_analyze_cap.py``, suite ``analyze_cap``) builds the
wrapper with ``SearchCap = 12``. It sends 400 random maps of the collection
model near the spare limits, and checks each finished result against the
exhaustive solver and each capped one for its latency, its status, no line
enabled without a solution, and a repair that covers every stored fault within
the free spares. It then alternates the first map of the search-cap finding,
which is capped, with maps that finish at once. With seed 1, 148 of the 400
maps reach the cap, 17 of them with a solution.

=================
Fault collection
=================

Each slot has one ``bgw_collect``. It takes one fail report per cycle with no
backpressure and stores the faults of the macro under test in a parent CAM and
a child CAM, commits must-repair lines as they appear, and detects early
irreparability. Two banks are kept, so that the analyzer reads the bank of one
session while the next session fills the other. The unit is split into the
bank control and storage (``bgw_collect``), the lookup against the bank
(``bgw_collect_match``) and the decision for one report
(``bgw_collect_decide``).

1 Operation
===========

1.1 Pipeline
------------

A report passes three register stages, listed below. A report or marker on
``fail_i`` in cycle ``t`` is written into its bank at the end of cycle
``t + 2``, and ``eos_o`` pulses in cycle ``t + 3``, when the closed bank is
already frozen and shown on the bank outputs.

=====  ==========  ============================================================
Cycle  Stage       Work
=====  ==========  ============================================================
t      Input       ``fail_i`` is registered
t + 1  Lookup      Compare with the bank, line fail counts, overlap with the
                   report one stage ahead
t + 2  Update      Forwarding, commits, placement, allocation, overflow, write
t + 3  Output      ``eos_o`` and ``eos_abort_o``, bank state after the marker
=====  ==========  ============================================================

The lookup reads the bank before the update of the report one stage ahead.
That report's outcome is registered and applied in the update stage, so
back-to-back reports on one row (column-fast order) or one I/O (row-fast
order) see each other exactly as if they were handled one at a time. The
lookup produces the fail count of the report's row and of each of its I/Os,
and two sets of cross terms: children at the report's row and the I/Os of the
report ahead, and children at the row of the report ahead and the report's
I/Os. The update stage then corrects the counts by small amounts (faults
stored by the report ahead, children freed by its commits) instead of adding
up the bank again, which keeps the loop from one report's commit to the next
report's count inside one cycle. The outcome is gated with the forwarding
condition before it is registered, so the gate is off the update path.

The lookup reads the bank that will be open when the report reaches the
update stage. A report directly behind a marker therefore already compares
against the bank that the marker opens, and it is never forwarded from the
closing bank. The free spares of that bank travel with the report, taken
from ``spares_i`` when they are written in the lookup cycle.

1.2 Update stage timing
-----------------------

The update stage is built so that only short logic follows the forwarded
outcome of the report ahead. The measures are listed below.

=========================  ====================================================
Measure                    Effect
=========================  ====================================================
Registered bank selects    The open, lookup and shown banks are decoded from
                           the next bank state and registered. Each select
                           has copies for separate groups of bank fields, and
                           the overflow flags of the open bank are kept in a
                           register of their own.
Corrected counts           Every count that a correction can produce is
                           compared with ``ar`` and ``ac`` at the start of
                           the cycle (row count -4 to +8, I/O count 0 to +2).
                           The corrections, as one-hot counts, select one
                           result.
Free-entry ranks           Free entries and the children on each of the
                           report's I/Os are ranked at the start of the cycle
                           by a parallel prefix, in both banks, as
                           thermometer codes saturated at four. The I/O
                           commits only add up these parts.
Parent ranks and limits    Requests, free parent entries and committed lines
                           are counted as thermometer codes, so every grant
                           and overflow check compares single bits.
Row commit applied last    Placement and child allocation are worked out as
                           if the row were not committed, and a row commit
                           clears them at the end.
Flat overflow              The write enables take any failing step as one
                           OR, without the priority that names the flag.
=========================  ====================================================

The rank of a child entry is split by the I/O of the freeing commit. This is
exact because the valid I/Os of a report differ, so no child sits on two of
them (assertion ``FreedLinesApart``).

1.3 Report handling
-------------------

A report is handled in the order below. A report of a bank with an overflow
flag, and a report while no bank is open, is ignored.

1. The report is dropped if its row is a committed must-repair row.
2. Its I/Os on committed must-repair I/Os are dropped.
3. Its faults already stored are dropped. A fault of the report one stage
   ahead counts as stored.
4. If ``count`` is above ``ac``, or saturated at 5, the row is committed and
   nothing else is done. ``count`` is taken as delivered, including I/Os that
   steps 2 and 3 dropped.
5. Otherwise the row count is the number of stored faults on the row plus the
   new faults, and the count of each I/O with a new fault is the number of
   stored faults on it plus one. The row is committed when its count is above
   ``ac`` and the report has a new fault, and each such I/O when its count is
   above ``ar``. Both can happen in one report.
6. When the row is committed, no fault of the report is stored. Otherwise the
   new faults off the committed I/Os are placed.

A stored fault is a valid parent entry that is not line-only, with or without
its must flags, or a valid child entry. A parent whose row or I/O is committed
therefore still counts on its other line. Every count so formed is a lower
bound of the faults on that line, so each commit is necessary for any repair.

1.4 Placement
-------------

Faults are placed one at a time by ascending I/O. A fault on the row of a
parent becomes a row child of that parent. Otherwise a fault on the I/O of a
parent becomes an I/O child of that parent. Otherwise it becomes a parent. A
parent created by a report is in place for that report's later faults, which
become its row children even where they sit on the I/O of another parent.
Line-only entries are never parents for placement, because faults on their
line are dropped in step 1 or 2.

1.5 Commits and absorption
--------------------------

A committed row sets ``row_must`` of the parent on that row, or takes a new
line-only entry with ``row_must`` set. A committed I/O does the same with
``io_must``. The unused address of a line-only entry is zero. Every child on a
committed line is freed, including children of other parents. Parent entries
are never freed while the bank is open.

Children freed by a report's own I/O commits are free for that report's new
children. New entries take the lowest free indices. Parent entries are taken
in the order: line-only row, line-only I/Os by ascending I/O, then the new
parent. Child entries are taken by ascending I/O of the fault.

1.6 Early irreparability
------------------------

The steps of one report are checked in the order row commit, I/O commits by
ascending I/O, then placements by ascending I/O. The first step that fails
sets one flag in the header, as listed below, and the report stores nothing.
Every later report of that session is ignored.

=====================  ======================================================
Flag                   Failing step
=====================  ======================================================
``must_overflow``      A commit brings the committed rows above ``ar`` or the
                       committed I/Os above ``ac`` (checked first in a step)
``parent_overflow``    A commit needs a line-only entry, or a fault needs a
                       parent entry, and none is free
``child_overflow``     A fault needs a child entry and none is free
=====================  ======================================================

``any_fault`` is set by every valid report that reaches an open bank without
an overflow flag. This equals the rule that a fault is stored or a line is
committed, because a dropped or duplicate fault was stored or committed
before, and an overflowing report sets it too.

2 Banks
=======

2.1 States
----------

Each bank is free, pending, open or frozen. At most one bank is pending and
at most one is open. The transitions, all taken at the end of a cycle, are
listed below.

=================  =========================================================
Transition         Condition
=================  =========================================================
Free to pending    ``spares_valid_i`` while no bank is pending. Bank 0 is
                   taken when both are free. The bank is cleared and the
                   spares are written.
Pending to open    The update stage holds a marker, or no bank is open.
                   A bank made pending therefore opens one cycle later when
                   no bank is open.
Open to frozen     The update stage holds a normal marker
Open to free       The update stage holds an abort marker
Frozen to free     ``bank_release_i`` while the bank is shown
=================  =========================================================

``spares_valid_i`` while a bank is pending, or while no bank is free, is
ignored and flagged by an assertion. A report with
``valid = 1`` in the marker's cycle is stored into the closing bank before it
closes. ``ar``, ``ac`` and the macro number are read from the bank that holds
the report, so reports still in flight after the next session's ``Prepare``
use the spares of their own session.

2.2 Outputs
-----------

The outputs are listed below.

===================  =======================================================
Port                 Behavior
===================  =======================================================
``idle_free_o``      High while a bank is free and no bank is pending,
                     decoded from the bank state registers alone. Only a
                     spares write ends this state.
``eos_o``            One-cycle pulse per marker, three cycles after it was on
                     ``fail_i``, also when no bank was open
``eos_abort_o``      High with ``eos_o`` for an abort marker
``bank_valid_o``     High while a bank is frozen
``bank_hdr_o``       Header of the frozen bank shown, the older one when both
                     are frozen
``bank_parent_o``    Parent entries of that bank, as stored
``bank_child_o``     Child entries, ``other`` being the I/O of a row child
                     and the row of an I/O child
===================  =======================================================

The shown bank does not change while ``bank_valid_o`` stays high, except in
the cycle after a release, when the other frozen bank is shown.

3 Assertions
============

The concurrent assertions of ``bgw_collect`` are listed below. The storage
invariants are checked on both banks in every cycle.

=========================  ===================================================
Assertion                  Property
=========================  ===================================================
``OneOpenBank``            At most one bank open
``OnePendingBank``         At most one bank pending
``BankStateKnown``         Bank states never unknown
``ParentsShareNoLine``     No two parent entries hold the same row or I/O
``ChildHasParent``         A valid child names a valid parent that is not
                           line-only and shares its row or I/O
``NoDuplicateFault``       No fault is stored twice
``NoChildOnMustLine``      No child lies on a committed line
``MustWithinSpares``       Committed lines within ``ar`` and ``ac`` unless
                           ``must_overflow``
``SparesOnlyWhenIdle``     ``spares_valid_i`` only with ``idle_free_o``
``IdleFreeHeld``           ``idle_free_o`` stays high until a spares write
``ReleaseOnlyWhenValid``   ``bank_release_i`` only with ``bank_valid_o``
``AbortOnlyWithEos``       ``eos_abort_o`` only with ``eos_o``
``BankStable``             Shown bank stable while held
``ChildAllocFree``         A new child takes a free or freed entry
``OpenBank``               Registered open bank equals the decoded state
``OpenBankCopy``           Copies of the open bank select agree
``PresentBank``            Registered shown bank equals the decoded state
``PresentBankCopy``        Copies of the shown bank select agree
``LookupBank``             Registered lookup bank equals the decoded state
``LookupBankCopy``         Copies of the lookup bank select agree
``LookupSpares``           Spares taken at the lookup equal those of the open
                           bank at the update
``DeadBank``               Registered overflow state equals the open bank's
                           flags
``ReportIosAscending``     Assumed: the valid I/Os of a report ascend
=========================  ===================================================

The assertions of ``bgw_collect_match`` are listed below.

=======================  ===================================================
Assertion                Property
=======================  ===================================================
``OneParentOnRow``       At most one parent holds the report's row as a
                         fault
``OneParentOnIo``        At most one parent holds each I/O as a fault
``OneOverlapPerIo``      Each I/O matches at most one I/O of the report
                         ahead
``RowCountInRange``      Row count within the number of entries
``StoredFaultCounted``   A stored fault of the report is in the row count
=======================  ===================================================

The assertions of ``bgw_collect_decide`` are listed below.

=========================  =================================================
Assertion                  Property
=========================  =================================================
``OneOverflow``            At most one overflow flag
``ParentGrantOneHot``      A parent entry serves at most one request
``ParentRequestOneHot``    A request takes at most one parent entry
``ParentAllocFree``        Only free parent entries are taken
``ParentRequestServed``    Without overflow every parent request is served
``ChildEntryOneHot``       A child entry takes at most one fault
``ChildFaultOneHot``       A fault takes at most one child entry
``ChildAllocFree``         Only empty or freed child entries are taken
``ChildFaultServed``       Without overflow every new child is placed
``OverflowAny``            The flat overflow equals the OR of the flags
``FreedLinesApart``        Children freed on different I/Os are distinct
``KeepNotCommitted``       No fault is kept on a committed I/O
``RowCommitKeepsNothing``  A committed row stores no fault
``OneNewParent``           At most one new parent per report
=========================  =================================================

4 Results
=========

The unit was synthesized alone at the default size for the ASAP7 slow corner
with RVT cells. The results are listed below.

======================================  ========================================
Item                                    Result
======================================  ========================================
Cells, registers                        14,982 cells, 1,912 registers
Area                                    1,820 um2 per slot
Clock 1,667 ps                          Met by the layout estimate
Clock 1,150 ps                          Met by the layout estimate, with
                                        16,602 cells
======================================  ========================================

The directed cases of ``dv/tests/unit/test_collect_smoke.py`` run at
Rs = Cs = 4 and at Rs = Cs = 2. They cover duplicate suppression, must rows
and I/Os found by back-to-back reports, a must row that absorbs children of
two parents, placement order, the count corrections after a commit of the
report ahead, children freed by a report's own commit, the three overflows,
the abort marker, spares switched at the marker, the order of two frozen
banks, a reset in mid-session and the marker depth.

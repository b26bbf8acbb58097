==================================
Bangweulu-BISR microarchitecture
==================================

The block is built from seven units around one shared package. The register
file and scheduler start sessions on the March engine, which broadcasts one
test request per cycle to the collars. The collars return reduced fail reports
to eight collection units, whose frozen banks are analyzed by eight analyzers.
The repair unit keeps the repair image, shifts the repair chains and reads and
programs the fuse store. The TAP reaches the register file through a
handshake into the core clock domain.

1 Unit interfaces
=================

1.1 Scheduler and March engine
------------------------------

``start_valid_o``/``start_ready_i`` carry one session start with its group.
The engine accepts a start while idle, and also one start while a session
runs, which then begins in the cycle after the running session's last
operation. ``abort_o`` is a one-cycle pulse. It acts on the oldest accepted
session whose marker has not yet been issued, counting a start accepted in the
same cycle, and the next cycle carries that session's abort marker. Any other
accepted start is dropped without a marker. ``busy_o`` is high from the cycle
after a start is accepted through the cycle in which its marker is on
``req_o``.

1.2 Collection banks
--------------------

Each collection unit has two banks, each free, pending, open or frozen.
``spares_valid_i`` makes a free bank pending, clears its contents and writes
``spares_i`` into it. The pending bank opens at the marker that closes the open
bank, or at once when no bank is open. Reports are stored into the open bank.
A marker closes the open bank. A normal marker freezes it, and an abort marker
frees it. ``bank_valid_o`` is high while a frozen bank waits, the oldest first,
and ``bank_release_i`` frees it.

``idle_free_o`` is decoded from the bank state registers alone, high while a
bank is free and no bank is pending. Only a spares write ends that state, so
the flag stays high until the write arrives, also while a marker is on its way
through the collection pipeline. The scheduler issues ``Prepare`` for a session
only while ``idle_free_o`` is high on all eight slots.

1.3 Analysis result
-------------------

``bgw_analyze`` raises ``bank_release_o`` for one cycle once it has loaded a
frozen bank, and holds ``result_valid_o`` and ``result_o`` until
``result_ready_i``. A new bank is not loaded while a result is held.

1.4 Repair commands
-------------------

The scheduler issues one command at a time to ``bgw_repair`` over
``cmd_valid_i``/``cmd_ready_o``, with ``cmd_i``, ``cmd_group_i`` and
``cmd_apply_i`` held while valid. The repair unit pulses ``done_o`` for one
cycle when the command has finished, with ``status_o`` valid in that cycle.
The commands are listed below.

===========  ===============================================================
Command      Action
===========  ===============================================================
``Load``     Clear the image, mark every chain out of step, load all fuse
             entries, set the image valid, shift and update every chain
``Prepare``  Shift and update the group's chain if it is out of step, then
             write ``ar``, ``ac`` and the macro number of each slot into
             collection, all eight in the cycle after one in which every
             slot's ``idle_free_o`` is high
``Merge``    Take the eight analysis results of the group, record each
             outcome, and with ``cmd_apply_i`` place new spares into the next
             free slots and shift and update the chain if a spare was added
``Program``  Append every enabled, unfused slot to the fuse store
``Abort``    Record the outcome ``ABORTED`` for the group's eight macros
===========  ===============================================================

``spares_valid_o`` is a register output, and ``done_o`` of ``Prepare`` follows
the spares write by one cycle, so a session is never started before its spares
are in collection. Both sides of the spares handshake leave their unit from a
register, and no path of the handshake crosses more than one unit boundary.
The assertions of ``bgw_top`` on the handshake are listed below.

==============================  ================================================
Assertion                       Property
==============================  ================================================
``a_spares_all_slots``          The spares write goes to all eight slots or to
                                none
``a_spares_into_free_banks``    Every slot's ``idle_free_o`` is high in the
                                cycle of the write and in the cycle before it
==============================  ================================================

``status_o.new_spares`` reports that ``Merge`` added a spare,
``status_o.irreparable`` that a macro of the group ended irreparable and
``status_o.any_fault`` that a macro of the group had a fault. ``status_o.err``
with ``code`` and ``entry`` reports an error.

1.5 Repair window
-----------------

``win_req_o`` is held with ``win_macro_o`` and ``win_word_o`` until
``win_ack_i`` is high for one cycle with ``win_rdata_i``. The repair unit must
acknowledge within 14 cycles. One APB and one TAP window read can wait in
turn, so the register file meets the 32-cycle bound of the interface
specification.

1.6 TAP requests
----------------

``bgw_tap`` raises ``reg_req_o.valid`` in the core domain and holds the request
until ``reg_rsp_i.ready`` is high for one cycle with ``err`` and ``rdata``. The
register file treats the request like an APB access.

2 Session length
================

A session issues one operation per cycle, so its operations take
``ops = |BG_MASK| * sum over elements of (last_op + 1) * N`` cycles, with no
cycle added at element, direction, background or session boundaries. The
overhead is the return of the last operation's marker through the collar,
which the ``CYCLES`` register includes.

.. math::

   OVERHEAD(Depth) = L = Depth + ReadLatMax + 3 + Depth

The request passes ``Depth`` register stages on its way to the collar (a collar
with a shorter read latency adds ``ReadLatMax - ReadLat`` more), the read data
returns ``ReadLat`` cycles after the macro sees the read, the compare and
reduction take three stages, and the report passes ``Depth`` stages back. With
the slice's ``ReadLatMax`` of 2 the overhead is listed below.

=====  ========  ==========================  ==========================
Depth  Overhead  March C-, data group         March C-, tag group
=====  ========  ==========================  ==========================
1      7         10,247                      20,487
2      9         10,249                      20,489
3      11        10,251                      20,491
=====  ========  ==========================  ==========================

3 Unit descriptions
===================

Each unit is described in its own section under ``doc/design/``, listed below.

======================  =====================================================
File                    Unit
======================  =====================================================
``design/regs.rst``     Register file, scheduler and boot (``bgw_regs``)
``design/march.rst``    March engine (``bgw_march``)
``design/collar.rst``   Collar (``bgw_collar``)
``design/collect.rst``  Collection (``bgw_collect``)
``design/analyze.rst``  Analyzer (``bgw_analyze``)
``design/repair.rst``   Repair unit (``bgw_repair``)
``design/tap.rst``      Test access port (``bgw_tap``)
======================  =====================================================

4 Test plan
===========

The cocotb suites of ``dv/suites.mk`` are the stimulus of the test plan. Each
suite runs on the simulator (``make regress``, and CI's share of them in
``make test``) and again as a Verilator model built with coverage (``make
coverage``). The line and branch figures and the hit counts of the cover
points below are taken from the Verilator runs, summed over every suite,
instance and parameter set.

4.1 Coverage measures
---------------------

Verilator places a counter on every basic block of procedural code and on
every arm of a decision, and writes each counter with its file, its first
line and the lines it spans. The two measures are counted from these
counters as listed below.

========  ==================================================================
Measure   Counted
========  ==================================================================
Line      A source line of ``rtl/`` spanned by a block or arm counter. It is
          hit when one counter spanning it is not zero.
Branch    One arm of a decision: the ``if`` arm and the ``else`` arm of every
          ``if``, an ``else`` that is not written included, each arm of a
          ``?:``, each ``case`` item with the ``default``, and the first arm
          of an ``if``/``else if`` chain.
========  ==================================================================

A continuous assignment without ``?:``, a declaration and a concurrent
assertion carry no counter and are not counted. Code in a generate branch that
no suite elaborates has no counter either, which leaves out the RAM macro
branch of ``bgw_ram_sp``. The targets are 90% of the lines and 90% of the
branches of the RTL of both file lists. Points that no input can reach, and
simulation-only code, are left out only by a rule of
``dv/coverage/exclusions.txt``, which gives the reason for each.

4.2 Cover points
----------------

The cover points are bound into the units from ``dv/tb/bgw_cover_*.sv``, so
the RTL files stay untouched, and both simulators compile them. ``make
coverage`` fails when one of them is not hit. They are listed below.

=============================  ==================  ===============================================
Cover point                    Bound into          Event
=============================  ==================  ===============================================
``cg_element`` bins and cross  ``bgw_march``       An operation issued in each address order
                                                   (row fast, column fast, complement, reserved)
                                                   and each direction, and every pair of the two
``c_bg_*``                     ``bgw_march``       An operation issued under each of the four
                                                   backgrounds
``c_marker_depth_1/2/3``       ``bgw_collar``      A session marker returned through a collar
                                                   built at depth 1, 2 and 3
``c_collect_no_fault``         ``bgw_collect``     A bank handed to analysis with no fault
``c_collect_stored``           ``bgw_collect``     A bank handed to analysis with stored faults
``c_collect_*_overflow``       ``bgw_collect``     A bank closed early irreparable for each cause:
                                                   parent, child and must-repair overflow
``c_collect_abort_discard``    ``bgw_collect``     A bank discarded by an abort marker
``c_collect_absorb``           ``bgw_collect``     A must-repair commit that frees stored
                                                   children
``c_result_*``                 ``bgw_analyze``     Each analysis outcome taken by the repair
                                                   unit: no fault, repaired, and irreparable for
                                                   parent, child, must-repair and search
``c_load_*``                   ``bgw_fuse_load``   Each fuse entry kind at load: empty, row,
                                                   I/O, bad for kind 0 with bits set, kind 3,
                                                   parity, macro and address, and a good entry
                                                   without a free slot
``c_prog_*``                   ``bgw_fuse_prog``   Each entry written by programming: row, I/O,
                                                   one that straddles two words, a blown entry
                                                   that is retried, a second mismatch, a full
                                                   store
``c_tap_*`` (instructions)     ``bgw_tap``         Capture-DR under IDCODE, REG_ACCESS, STATUS,
                                                   BYPASS and a code outside these
``c_tap_access_issued``        ``bgw_tap``         A register access issued
``c_tap_logic_reset_pending``  ``bgw_tap``         Test-Logic-Reset entered while an access is
                                                   outstanding
``c_core_reset_*``             ``bgw_top``         The core reset alone asserted in a session,
                                                   with a TAP access outstanding, during fuse
                                                   programming and during a chain shift
``c_tap_reset_core_access``    ``bgw_top``         The TAP reset alone asserted while an access
                                                   is held in the core
``c_apb_after_core_reset``     ``bgw_top``         An APB access in the first cycle after the
                                                   core reset ends
``c_tap_after_tap_reset``      ``bgw_top``         TMS low in the first TCK cycle after the TAP
                                                   reset ends
``c_outcome_aborted``          ``bgw_top``         The outcome ``ABORTED`` recorded for a group
=============================  ==================  ===============================================

4.3 Running coverage
--------------------

``make coverage-top`` builds one model for each toplevel and parameter set of
its suites, runs them in parallel, and then merges the results. Its suites are
the unit suites and four suites on the slice harness: ``tap_tb``,
``tap_reset_tb``, ``repair_err_tb`` and ``review_d1``, the review tests on the
depth-1 slice model. It fails on a failed suite, a missing result or coverage
file, an RTL file of either file list under the line or the branch target, a
file without coverage points (a package of types and constants has none), an
exclusion rule that matches nothing and a cover point not hit. ``make
coverage-slice`` does the same over every suite. ``make coverage``, which CI
runs, does it over the unit suites alone, whose report lists the files and
cover points built only in the slice as not measured.
The results are written under ``build/coverage/``, as listed below.

=====================  ========================================================
File                   Contents
=====================  ========================================================
``NAME/``              Results, log and coverage data of suite ``NAME``
``model/``             The Verilator models and their build logs
``merged.dat``         Coverage of all suites, merged by ``verilator_coverage``
``merged.info``        The same in lcov format
``annotated/``         Sources annotated with the counts of their points
=====================  ========================================================

The slice model of ``make coverage-top`` places collars on groups 0 to 4 only
(``COV_COLLAR_GROUPS`` in ``dv/coverage/coverage.mk``), and the other groups
keep their macro models and repair chains, so its suites must test groups 0 to
4 only. Verilator writes the code of each collar instance separately, and one
collar's fail-reduction tree costs about 175 us a cycle without optimization,
so the whole slice gives about 730 MB of C++ and simulates below 20 cycles a
second. ``make coverage-slice`` builds the slice models with collars on all 17
groups.

4.4 Start state
---------------

Every cocotb suite starts the design under test from random contents and then
applies reset as the interface specification describes in section 3. Each
register and memory word of the design (``bgw_top`` and the collars on the
slice, the unit on a unit testbench, as named by ``START_PART_<toplevel>`` in
``dv/suites.mk``) is drawn from the suite's seed, or from ``START_SEED`` when it
is given, while the testbench and its models stay four-state. A register
without reset therefore holds an arbitrary value after reset, and no output or
decision may depend on it before it is written. The core reset and the
collars' reset take effect only at the second rising edge of ``clk_i`` with
``rst_ni`` low (interface specification, section 3.2), so ``tb_slice`` holds
both in effect from time 0 until ``clk_i`` has run three edges. The TAP reset
pin reads 0 from the start without a falling edge, so it takes effect only at
a ``tck_i`` edge, and a test must clock ``tck_i`` while it is asserted. The
slice tests that keep ``tck_i`` still leave the TAP domain unreset and never
use it. The draw is made once, so only the first test of a run starts from it,
and the later tests start from the state that the test before them left.

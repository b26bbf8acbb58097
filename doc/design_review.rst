==========================
Bangweulu-BISR plan review
==========================

The plan was reviewed twice before design work by reviewers who had only the
requirements and the plan. The first review worked concrete cases through the
plan and recomputed its budgets. The second read the plan and the requirements
only, so its cases were checked against the design as it stands. Each finding
below gives the failing case, its severity, the fix in the specification and
the design, and the test or run that covers it, named by the make target that runs it.

1 Findings of the first review
==============================

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A one-node-per-cycle search with a 138-cycle cap reached the only
       8-spare solution of an 18-fault map at node 223, and a tie on the
       first fault cost 125 dead nodes on a second map, so about 3.5% of
       random maps near the spare limits were lost.
     - High
     - The search is exhaustive within its budget. The worst tree is split
       into fixed subtrees searched in parallel at two or more nodes per
       cycle, forced lines cut branches, and the cap is a safety limit that
       the worst tree fits under.
     - ``make test-analyze``: ``search_cap_maps`` (both maps, optimal 8 spares, search finished) and ``full_tree``; ``make test-corner_d1`` and ``test-corner_d3``: ``analysis_latency_worst_map``
   * - DR-2
     - Free spares switched at session start while the bank switched at the
       marker, so a fault at the last address of one group was judged
       against the next group's spares.
     - High
     - ``ar``, ``ac`` and the macro number belong to the bank and switch
       with the marker.
     - ``make test-analyze``: ``bank_switch``; ``make test-collect_top`` (depth 3): ``bank_switch_back_to_back``
   * - DR-3
     - A second fuse load stacked entries on the image, and a run after a
       core reset without a load shifted empty chains over fused repairs.
     - High
     - Every load clears the image first. The image has a valid flag that a
       core reset clears, and runs and programming are refused while it is
       clear.
     - ``make test-repair_load_tb``: ``test_dr3_reload_and_refusal``
   * - DR-4
     - A partly programmed entry could read as a valid repair of another
       row or macro.
     - High
     - Every bit but the kind bits is programmed and read back first, and
       the kind bits last in a request of their own. A mismatch blows the
       whole entry to kind 3 and retries the slot once.
     - ``make test-repair_fuse_tb``: ``test_dr4_refused_bits``, ``test_dr4_reset_between_words``
   * - DR-5
     - After an abort, reports still in flight landed in the next session's
       bank.
     - High
     - The abort sends a marker with an abort flag down the test path, the
       bank it closes is discarded, and the block stays busy until the
       markers return.
     - ``make test-slice_d3``: ``test_abort_then_other_group``; ``make test-corner_d3``: ``abort_then_other_group_outcomes``; ``make test-analyze``: ``abort_marker``
   * - DR-6
     - Collars of different round-trip latency returned reports of two
       groups in the same cycle, and the OR merge mixed them.
     - High
     - Every collar of a slice has the same issue-to-report latency.
     - ``make test-slice_d1`` and ``test-slice_d3``: ``test_back_to_back_data_tag`` (data group 15, then the tag group, because a run takes groups in ascending order)
   * - DR-7
     - A program write during the boot's fuse load was accepted, so the boot
       ran a mixed program.
     - Medium
     - Busy covers boot, load, sessions, retests, chain shifts and
       programming, and protected writes while busy complete with
       ``PSLVERR``.
     - ``make test-slice_boot``: ``boot_program_write_refused``
   * - DR-8
     - A TAP access just after a core reset's release had two outcomes, one
       seen by each domain.
     - Medium
     - The core domain alone decides the outcome, and a request already
       high when the core's synchronizer has filled is answered with an
       error.
     - ``make test-tap_reset_tb``: ``test_dr8_core_reset_release``
   * - DR-9
     - APB and TAP shared the repair window index.
     - Medium
     - The macro number is part of the window address.
     - ``make test-tap_tb``: ``test_dr9_window_reads``

2 Findings of the second review
===============================

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - SR-1
     - An unprogrammable fuse word held an all-zero entry that ended the
       list, so verified entries after it never loaded.
     - High
     - A load reads all 204 entries and skips empty ones. Appending still
       starts after the last non-empty entry.
     - ``make test-repair_fuse_tb``: ``test_unprogrammable_word``
   * - SR-2
     - A TAP scan that captured "not done" could still issue its own access
       at Update-DR and overwrite the result the tester was waiting for.
     - Medium
     - Update-DR issues an access only if the same scan's Capture-DR saw
       ``done = 1`` and the issue bit is set.
     - ``make test-tap_reset_tb``: ``test_done_rule_and_pending_reset``
   * - SR-3
     - A reset of one domain cleared handshake payload that the other domain
       was about to sample.
     - Medium
     - The payload and response registers of the crossing have no reset and
       change only on issue and completion. After a core reset the core
       waits 64 cycles before it answers a request that is still high.
     - ``make test-tap_reset_tb``: ``test_tap_reset_alone``, ``test_core_reset_alone``. The sampling window itself is shorter than a cycle and is not reached in zero-delay simulation
   * - SR-4
     - An abort just after a session boundary discarded the completed bank
       of the earlier group and closed the aborted one as a normal session.
     - High
     - The marker carries an abort flag in the request and the report, and
       only a bank closed by a flagged marker is discarded.
     - ``make test-review_d3``: four abort placements around a group boundary, of which CI runs ``abort_before_last_op``
   * - SR-5
     - A reset during a single-word entry write left a valid entry for a
       wrong row.
     - High
     - The kind bits of every entry are programmed in a separate final
       request after the rest has been read back correctly.
     - ``make test-review_d3``: ``reset_between_body_and_kind``

3 Findings on the logic test subsystem
======================================

The logic test subsystem's plan was reviewed once before design work by a
reviewer who had only the requirements and the plan. Its findings are LR-1 to
LR-4. LR-5 was found during design, when the encoding rate of the planned
decompressor was computed before the phase-shifter table was fixed. Its fix
was then reviewed in the same way, from the requirements, the plan and the
change, and that review found LR-6 to LR-8. The covering tests are named by
their make targets.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - LR-1
     - Writing the LBIST mode handed the scan clock to the sequencer at once,
       so a busy slice lost its clock before the quiesce handshake, never
       acknowledged, and every run ended in a quiesce timeout.
     - High
     - Selecting LBIST mode changes no clock. The slice keeps its functional
       clock until the acknowledge, the hand-over is part of ``T0``, a start
       with the slice already taken skips the handshake, and the tester modes
       can be written only through the TAP.
     - ``make test-lbist_run_quiesce``: ``busy_slice_keeps_clock``; ``make test-lbist_run_edges``: ``second_run_skips_handshake``; ``make test-lbist_run_boot``: ``boot_run_twice``; ``make test-lbist_ctl_errors``: ``apb_tester_mode_refused``; ``make test-lbist_tester_modes``: ``apb_write_of_tester_mode_refused``
   * - LR-2
     - A core reset alone released a slice full of pseudo-random scan state
       with its clamps off, and could flip the clock multiplexer 0.1 ns after
       a tester clock edge and cut a pulse.
     - High
     - The multiplexer select, the functional owner and ``test_mode_o`` are
       reset only by ``slice_rst_ni``. A core reset turns the gates off
       through their latches and leaves a taken slice held with its clock
       stopped.
     - ``make test-lbist_ctl_core_reset``: ``core_reset_each_phase``; ``make test-lbist_tester_resets``: ``core_reset_in_mid_shift``; the clock monitor of ``tb_lbist`` in every test; ``make test-lb_occ_unit``
   * - LR-3
     - The boot run started with the mask words at zero and configuration
       writes refused, so a chain that captures X made the boot signature
       differ between boots of a good part.
     - Medium
     - Every configuration register's reset value is a parameter of
       ``bgw_lbist_top``, the mask words included.
     - ``make test-lbist_run_boot``: ``boot_run_twice`` (three boots, different X values on masked X chains)
   * - LR-4
     - A run length counted from the start included the slice's quiesce
       latency, so no constant ``T0`` fitted two runs that were acknowledged
       after 3 and after 200 cycles.
     - Medium
     - The run length and ``CYCLES`` count from the edge at which the
       acknowledge is seen, or at which the command is taken when the
       handshake is skipped.
     - ``make test-lbist_run_quiesce``: ``quiesce_latency_cycles`` (latencies 3 and 200, dividers 1 and 4, two shift lengths)
   * - LR-5
     - With three phase-shifter taps per chain, patterns whose care bits are
       80% of the injected variables encoded in 23 of 100 trials at a shift
       length of 32 and 5 of 10 at 256, far below the 99% budget, because
       the internal-form LFSR mostly shifts and three-bit outputs at nearby
       cycles are nearly dependent.
     - High
     - Each chain takes the XOR of five LFSR bits. The same check then
       encoded 497 of 500 patterns at 32 and 30 of 30 at 1,024. The chain
       input path becomes a five-input XOR, one XOR level more than the
       budget's three-input XOR within the core cycle.
     - ``make encode-rate``: 499 of 500 at a length of 32 and 50 of 50 at 1,024
   * - LR-6
     - Care bits at 80% of the variables placed over chains of unequal
       lengths crowd the last shift edges: with 64 chains of 32 cells and 192
       of 16 at a shift length of 32, the cells nearest the scan input took
       about 205 care bits against a rank of at most 184, and no pattern of
       300 encoded. Lengths drawn from 1 to the shift length encoded none.
     - High
     - The specification states the decompressor's bound (care bits in the
       first ``k`` cells at most ``8k + 56``) that pattern generation must
       keep, and gives the 99% figure for chains of the pattern's length.
     - ``make test-lbist_tester_modes``: ``compressed_encoded_patterns`` on the slice model's unequal chains at 60% of the variables. The bound itself is not measured in CI
   * - LR-7
     - At short shift lengths the budget's ``8N`` variables include 16 that
       reach no cell (the clearing edge and the last edge): equal-length
       patterns encoded in 29% at a length of 1, 80% at 8 and 97.8% at 16.
     - Medium
     - The specification gives the 99% figure from a length of 24 on.
     - None in CI. ``make encode-rate`` measures lengths of 32 and 1,024 only
   * - LR-8
     - The table drawn with only a two-chain check had two three-chain ties
       in LBIST mode, such as chain 46 at cell ``j`` always equal to the XOR
       of chains 220 and 225 at cell ``j - 15``, so a cone that needs all
       three cells at one could never be tested.
     - Low
     - The generator also refuses any chain whose shifted sequence is the
       XOR of two others within 1,024 cycles, and draws chains 190 and 225
       again.
     - ``make model-check``: the generator's checks rerun on the committed table

4 Findings on the error logger
==============================

The error logger's plan was reviewed once before design work by a reviewer
who had only the requirements and the plan. The budgets were recomputed and
held. The findings are EL-1 to EL-5, and each covering test runs at
``bgw_errlog_top`` against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - EL-1
     - Line A's request times out while the slice is still writing it back,
       line B is requested three cycles later, and the slice's late
       acknowledge for A two cycles after that completes B, which is still
       valid and read in the cache.
     - High
     - Every request carries the line's table index as a tag, echoed with the
       acknowledge. An acknowledge that matches no outstanding request is
       ignored and counted, and the specification states that a request can
       be withdrawn at its timeout.
     - ``make test-errlog_review``: ``late_acknowledge``
   * - EL-2
     - An uncorrectable tag report marks line L pending while the retire unit
       waits on a slow eviction of line K. The machine check warm-resets the
       logger, which clears the tracker and L's candidate, so L is never
       retired and is allocated again.
     - High
     - The tracker and an insert stage that never waits for the slice are
       sticky, so a candidate reaches the sticky table in a fixed number of
       cycles. Evictions are owed bits per table entry, served by a request
       machine that the warm reset clears.
     - ``make test-errlog_review``: ``warm_reset_keeps_candidates``
   * - EL-3
     - A hot line at a full table is refused, freed, allocated again at its
       next report and refused again, filling the log with allocation and
       refusal events. The same loop runs for a line over the way cap and a
       line whose eviction timed out. With a long leak period and every
       tracker entry at a count of 2, a new hot line is untracked and logged
       at every report.
     - High
     - A refused or already-retired line is parked in its entry and counts
       without candidates or events until a remove or a write of the way cap
       or the threshold. A full tracker replaces its lowest counting entry,
       and an untracked report is logged only when its line differs from the
       last untracked line logged.
     - ``make test-errlog_review``: ``full_table_hot_line``,
       ``way_cap_hot_line``, ``timed_out_line_reported``,
       ``full_tracker_new_hot_line``
   * - EL-4
     - Both ports report distinct lines every cycle, so each queue fills. An
       uncorrectable tag report is then counted and lost, and the first-error
       registers, fed only by tracker events, never see it, so firmware finds
       an uncorrectable count and no address after the machine check.
     - High
     - The first-error registers and ``fatal_o`` are fed from the ports'
       input registers, before any merge or loss, and an uncorrectable report
       at a full queue displaces the newest correctable entry, whose repeat
       count goes to the lost counter.
     - ``make test-errlog_review``: ``uncorrectable_at_full_queue``
   * - EL-5
     - A warm reset clears queued reports that the sticky counters already
       counted, so they are neither merged, processed nor lost. A 32-bit
       counter saturates after about 7 s at full rate, after which no report
       is counted.
     - Medium
     - At the warm reset's first edge the held reports are added to the
       port's lost counter, which the synchronized warm reset makes safe. The
       counters are 48 bits with a sticky saturated bit, and conservation is
       stated up to saturation.
     - ``make test-errlog_review``: ``warm_reset_conservation``;
       ``make test-errlog_sat`` at a counter width of 8; the full-rate run
       over 100,000 cycles is ``make test-errlog_long``

5 Findings on the laid-out design
=================================

The block was reviewed again after its layout, by reading the RTL and the
constraints against the specification and by cases run at the ports of
``bgw_top``. The findings are listed below. RR-1 to RR-3 were seen failing in
simulation. RR-4 to RR-6 are clock and reset crossings that zero-delay
simulation cannot show, so each is covered by a check that failed on the
design before its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - RR-1
     - The return of group g's chain is inverted. After ``FUSE_LOAD`` ends
       with ``CHAIN``, a ``RUN`` of group g shifts the chain twice with no
       update strobe and then starts the session all the same. Collection
       opens no bank for it, the merge waits for a result for ever, and
       neither ``DONE`` nor an ``ABORT`` ends the command.
     - High
     - A preparation whose chain update fails starts no session. The run
       goes on with its other groups and ends with the error and
       ``STATUS.PASS`` clear (interface specification, section 7.2).
     - ``make test-sched_d1``, ``test-sched_d3``: ``broken_chain_alone``,
       ``broken_chain_mid_mask``, ``broken_chain_with_retest``,
       ``broken_chain_then_abort``, ``broken_chain_abort_in_shift``,
       ``broken_chain_boot``
   * - RR-2
     - A session with ``BG_MASK = 0`` gives ``CYCLES`` = 23,957 at
       ``L`` = 10, the distance from the last stamp to its marker's return.
     - Medium
     - A marker-only session is stamped one ahead of the time base in its
       marker's cycle, so ``CYCLES = L``.
     - ``make test-sched_d1``, ``test-sched_d3``:
       ``marker_only_after_reset``, ``marker_only_after_run``,
       ``marker_only_after_core_reset``, ``marker_only_mask``
   * - RR-3
     - A soft repair of a must-repair row is placed in a faulty spare row,
       and an ``ABORT`` during its retest closes the retest with the abort
       marker. The faulty spare row stays active and untested. A second
       ``ABORT`` during the retests after an abort drops every retest still
       owed.
     - High
     - An ``ABORT`` never aborts a retest, and every further ``ABORT`` during
       an abort has no effect, so every soft repair is retested before
       ``BUSY`` clears (interface specification, section 6.6).
     - ``make test-sched_d1``, ``test-sched_d3``: ``retest_abort_*``,
       ``abort_at_retest_start``, ``second_abort_in_owed_retest``,
       ``second_abort_after_cut``, ``abort_before_owed_retest``,
       ``abort_with_retest_prepared``; ``make test-abort_d1``,
       ``test-abort_d3``
   * - RR-4
     - The error logger's warm-reset entry strobe is decoded from the flop
       that samples ``rst_ni``. That flop can still be resolving after the
       edge, and the strobe drives the lost-report increment of the 48-bit
       counters and the APB hold through paths of nearly a whole cycle, so a
       report can be counted twice or a held pop performed twice.
     - High
     - The warm reset passes three stages and the strobe is decoded from the
       second and third, which moves ``W0`` and ``W1`` one edge later (error
       logger interface specification, section 3.2).
     - ``make lint-sync`` on every top; ``make test-errlog_reset``,
       ``test-errlog_hunt`` and ``test-errlog_corner`` at the moved edges
   * - RR-5
     - ``rst_ni`` of ``bgw_top`` falls inside the cycle in which
       ``rep_update_o[g]`` is high. The asynchronous core reset clears the
       strobe before the edge at which the macros load, so some macros or
       bits take the new image and the rest the old one. The fuse program
       request and the collars' hold also change between edges.
     - High
     - The core reset asserts and releases at edges of ``clk_i``, and the
       slice's collar reset synchronizer must do the same (interface
       specification, sections 1.2 and 3.2).
     - ``make test-core_reset_d1``, ``test-core_reset_d3``: resets off the
       clock grid in every strobe, fuse programming and a functional hold,
       with an edge monitor on the outputs of the top and the collars
   * - RR-6
     - The TAP's status word crosses bit by bit through a two-flop
       synchronizer, so a capture near the core edge at which ``BUSY`` falls
       and ``DONE`` and ``PASS`` rise can load ``DONE`` without ``PASS``.
       The logic test top's ``MODE`` can read 00 or 11 between 01 and 10.
     - High
     - The status crosses as one held word with a toggle request and
       acknowledge (interface specification, section 8.4).
     - ``make test-tap_status_tb``, ``test-lbist_tap_status``, with a
       synchronizer model that resolves each changing bit one cycle late at
       random
   * - RR-7
     - No constraint file set a clock uncertainty, an output load or an
       input drive, so the signed-off margins allowed nothing for jitter or
       skew between separately built units, and slice-wide outputs were
       timed driving nothing.
     - Medium
     - Every synthesis and layout constraint file sets a setup and a hold
       uncertainty on each clock, drives the inputs with the port buffer and
       loads each output with its receiver and wire, each with its reason.
       Collection's and analysis's valid outputs became registers.
     - ``make synth``, ``make pnr``, ``make pnr-lbist``, ``make pnr-errlog``,
       the equivalence and gate-level targets

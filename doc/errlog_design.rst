===================================================
Bangweulu-BISR error logger: design
===================================================

The error logger is built from five units under ``bgw_errlog_top``, with the
types of ``bgw_el_pkg``. The interface specification is
``doc/errlog_interface.rst``. This document gives the links between the units
and how each unit meets its figures.

1 Units and resets
==================

The units and the reset each runs on are listed below. ``por_n`` is the
power-on reset after ``bgw_rst_sync``. ``warm_n`` is the warm reset from
``bgw_warm_sync``, which ``por_n`` also clears, so a unit on ``warm_n`` is
cleared by both.

=====================  ======================================================  ======================
Unit                   Role                                                    Reset
=====================  ======================================================  ======================
``bgw_el_ingress``     input register, counters, merge, 8-entry queue, one     queue on ``warm_n``,
                       instance per port                                       counters on ``por_n``
``bgw_el_track``       pick, 32-entry tracker, leak, candidates, events        ``por_n``, leak counter
                                                                               on ``warm_n``
``bgw_el_retire``      insert stage, table, lookup, request machine            request machine and
                                                                               owed bits on ``warm_n``
``bgw_el_log``         staging queue, event RAM, time base, first-error        ``por_n``
``bgw_el_regs``        APB slave, configuration, interrupts, ``fatal_o``       ``warm_n``, ``IRQ_STATUS``
                                                                               on ``por_n``
=====================  ======================================================  ======================

``bgw_warm_sync`` passes ``rst_ni`` through a ``bgw_sync`` without reset and
then a third register on ``por_n``, whose output is ``warm_n``. The third
register is held clear for one edge after ``por_n`` is released, so ``warm_n``
rises at ``R + 2`` as section 3.2 of the specification gives. ``warm_enter``
is high when the third register is set and its next value is clear. It is
decoded from settled registers only, because it reaches the sticky counters
and the APB hold through paths of nearly a whole cycle.

2 Links between units
=====================

Every link below is named by the signal of ``bgw_errlog_top``. A pulse is high
for one cycle and takes effect at the edge that ends that cycle.

2.1 Ingress
-----------

``in_valid_o`` and ``in_report_o`` are the input register (cycle 1 of a report
in cycle 0). The log takes the first-error registers from them and the
register file ``fatal_o`` and ``IRQ_STATUS.UNCORRECTABLE``, all at edge 2.

``item_valid_o`` and ``item_o`` show the queue's oldest entry. ``item_take_i``
is high in a cycle in which the tracker takes it, at the edge that ends the
cycle. It is a combinational function of the three sources' valids and the
pick pointer, and the ingress uses it in the same cycle for its merge and
full decisions (section 4.2 of the specification).

``lost_o`` pulses for each edge with a loss or a displacement, and
``saturate_o`` for each edge at which a counter saturates. ``counters_o``
holds the five counters, zero-extended to 48 bits.

``warm_enter_i`` is high in the cycle before ``W0``. At ``W0`` the ingress adds
its held reports to ``LOST`` (the input register's one, and the repeat counts
of the queue entries not taken at ``W0``).

2.2 Tracker
-----------

``*_take_o`` is the pick: at most one is high in a cycle, and only with its
source's valid. The tracker registers the picked report at that edge (edge 3
for a report in cycle 0) and updates its entries three edges later.

``cand_valid_o`` and ``cand_o`` offer the oldest pending entry, stable until
``cand_ready_i`` takes it at an edge. One candidate is in the insert stage at a
time, so the next is offered only after ``cand_done_i``. ``cand_done_i`` and
``cand_result_i`` are high in the cycle that ends at the result edge, and the
tracker frees (inserted) or parks (duplicate or refused) the candidate's
entry at that edge.

``unpark_i`` is the OR of the register file's pulse (a ``THRESHOLD`` or
``WAY_CAP`` write) and the retire unit's (a remove that cleared an entry),
each in the cycle that ends at the edge it takes effect.

``leak_restart_i`` pulses in the cycle that ends at the performing edge of a
``LEAK_PERIOD`` write.

``event_valid_o`` and ``event_o`` come from registers written at the update
edge, so the event is presented in the cycle that the update edge starts and
the log stamps it with the time base of that cycle. ``untracked_o`` pulses at
the same time for an untracked report.

``track_index_i`` selects the entry shown on ``track_entry_o``, combinationally.

2.3 Retire unit
---------------

``cand_ready_o`` is high when the insert stage is idle and the candidate is
the older arrival or arrived with a software command (the tracker first at a
tie). ``cmd_valid_i`` is high from the cycle after a ``CMD`` write's performing
edge until ``cmd_take_o``. ``cmd_done_o``, ``cmd_result_o`` and
``cmd_index_o`` are high in the cycle that ends at the result edge, as is
``unpark_o`` for a remove that cleared an entry.

``event_valid_o`` and ``event_o`` are presented in the cycle that starts at the
edge they record (the result edge or the withdrawal edge). ``refused_o``,
``timeout_o`` and ``stale_ack_o`` pulse in the cycle that ends at the edge of
their cause.

``table_index_i`` selects the entry shown on ``table_entry_o``,
``table_owed_o`` and ``table_outstanding_o``, combinationally.

2.4 Log
-------

``pop_i`` and ``first_clear_i`` pulse in the cycle that ends at the
performing edge. ``head_valid_o``, ``head_o``, ``count_o`` and ``time_o`` are
registers. ``written_o`` and ``dropped_o`` pulse in the cycle that ends at the
edge of their cause.

2.5 Register file
-----------------

The register file drives the configuration from registers, so every write
takes effect at its performing edge. ``leak_restart_o`` and ``unpark_o``
pulse in the cycle that ends at that edge. ``inject_valid_o`` is high from the
cycle after an ``INJECT1`` write's performing edge until ``inject_take_i``.

3 Unit sections
===============

Each unit is described in a section of its own under ``doc/errlog/``, listed
below with the modules it contains. The RAM wrapper ``bgw_ram_1r1w`` is
described with the log, and ``bgw_warm_sync`` with the resets above.

=======================  ============================================  ======================
Unit                     Modules                                       Section
=======================  ============================================  ======================
Ingress                  ``bgw_el_ingress``                            ``doc/errlog/ingress.rst``
Tracker                  ``bgw_el_track``, ``bgw_el_track_match``      ``doc/errlog/track.rst``
Retire unit              ``bgw_el_retire``, ``bgw_el_retire_req``      ``doc/errlog/retire.rst``
Log                      ``bgw_el_log``, ``bgw_ram_1r1w``              ``doc/errlog/log.rst``
Register file            ``bgw_el_regs``, ``bgw_el_regs_read``         ``doc/errlog/regs.rst``
=======================  ============================================  ======================


4 Test plan and cover points
============================

4.1 Testbench and coverage
--------------------------

The top-level suites run ``bgw_errlog_top`` in the harness ``tb_errlog`` and
compare every output and every register read in every cycle with the cycle
model of the interface specification. The unit suites check the tracker and
the retire unit against reference models of their own at two entry counts.
The invariants of ``dv/tb/bgw_el_props.sv`` are bound into the top in every
top-level suite run by the simulator.

``make coverage-errlog`` runs every CI suite of the logger again on Verilator
models with line, branch and cover-point coverage. It fails when a file of
``rtl/bgw_errlog.f`` is under 90% of its lines or of its branches, when a
cover point of the test plan or of a unit is not hit, or when a suite fails.
The package and the top give Verilator no line point and are listed as such.
No point is excluded (``dv/coverage/errlog_exclusions.txt`` is empty). The
invariants file is left out of the Verilator models, because Verilator
misreads the local variable of its lookup property.

4.2 Cover points
----------------

The cover points of the test plan are bound into the top
(``dv/tb/bgw_cover_errlog.sv``). They are listed below with one test of the
CI suites that hits each, found by running every test alone with coverage.

========================  ======================================================  ==========================================
Point                     What it shows                                           Test (suite)
========================  ======================================================  ==========================================
``c_merge``               A report merged into the newest queue entry             ``uncorrectable_at_full_queue`` (review)
``c_full_ce_lost``        A correctable report lost at a full queue               ``queue_full_loss`` (corner)
``c_ue_displace``         An uncorrectable report displacing a correctable entry  ``uncorrectable_at_full_queue`` (review)
``c_full_ue_lost``        An uncorrectable report lost at a queue of 8 of them    ``tracker_all_pending`` (corner)
``c_warm_loss``           Held reports added to ``LOST`` at ``W0``                ``report_before_warm_reset`` (corner)
``c_saturate``            A port counter saturating                               ``counters_saturate`` (sat)
``c_hit_correctable``     Tracker hit by a correctable report                     ``tick_and_report`` (corner)
``c_hit_uncorrectable``   Tracker hit by an uncorrectable report                  ``warm_reset_in_traffic`` (reset)
``c_alloc_free``          Allocation of a free entry                              ``latency_figures`` (top)
``c_replace_counting``    Replacement of a counting entry                         ``full_tracker_new_hot_line`` (review)
``c_replace_parked``      Replacement of a parked entry                           ``random_walk_11`` (random)
``c_untracked``           A report untracked, every entry pending                 ``tracker_all_pending`` (corner)
``c_untracked_repeat``    An untracked report on the last untracked line          ``random_walk_11`` (random)
``c_leak_hit``            A leak tick and a report on one entry at one edge       ``tick_and_report`` (corner)
``c_park``                A candidate's entry parked (duplicate or refused)       ``fatal_clear_at_report`` (corner)
``c_unpark``              Parked entries returned to counting                     ``threshold_write_unparks`` (corner)
``c_insert_written``      Insert outcome: line written                            ``latency_figures`` (top)
``c_insert_present``      Insert outcome: line already present                    ``commands_and_injection`` (top)
``c_insert_full``         Insert outcome: table full                              ``full_table_hot_line`` (review)
``c_insert_way_cap``      Insert outcome: way cap                                 ``commands_and_injection`` (top)
``c_remove_outstanding``  Remove of the line whose request is outstanding         ``remove_outstanding`` (corner)
``c_remove_idle``         Remove of a line without an outstanding request         ``commands_and_injection`` (top)
``c_remove_not_found``    Remove of a line not in the table                       ``commands_and_injection`` (top)
``c_ack``                 Acknowledge taken                                       ``latency_figures`` (top)
``c_ack_last_cycle``      Acknowledge in the request's last cycle                 ``ack_at_timeout`` (corner)
``c_timeout``             Request withdrawn at its timeout                        ``timed_out_line_reported`` (review)
``c_stale_ack``           Acknowledge not taken                                   ``remove_outstanding`` (corner)
``c_log_full_drop``       Event dropped at a full log                             ``log_full_drop`` (corner)
``c_stage_drop``          Event dropped at a full staging queue                   ``tracker_all_pending`` (corner)
``c_pop_at_write``        Pop at the edge an event is written                     ``pop_at_write_edge`` (corner)
``c_first_both_ports``    Both ports offering one severity to an empty register   ``inject_and_report`` (corner)
``c_first_later``         A report at a valid first-error register (overflow)     ``tick_and_report`` (corner)
``c_err_unmapped``        ``PSLVERR``: address not in the map                     ``register_access`` (top)
``c_err_read_only``       ``PSLVERR``: write of a read-only register              ``register_access`` (top)
``c_err_strobe``          ``PSLVERR``: write strobes other than ``4'hF``          ``register_access`` (top)
``c_err_threshold_zero``  ``PSLVERR``: ``THRESHOLD`` of zero                      ``register_access`` (top)
``c_err_way_cap_zero``    ``PSLVERR``: ``WAY_CAP`` of zero                        ``register_access`` (top)
``c_err_timeout_zero``    ``PSLVERR``: ``TIMEOUT`` of zero                        ``register_access`` (top)
``c_err_cmd_op3``         ``PSLVERR``: ``CMD`` operation 3                        ``register_access`` (top)
``c_err_cmd_busy``        ``PSLVERR``: ``CMD`` write while ``BUSY``               ``register_access`` (top)
``c_err_inject_busy``     ``PSLVERR``: ``INJECT1`` write while ``INJECT_BUSY``    ``inject_write_while_busy`` (cov)
``c_warm_candidate``      Warm reset with a candidate pending                     ``warm_reset_keeps_candidates`` (review)
``c_warm_request``        Warm reset with a request outstanding                   ``warm_reset_during_request`` (corner)
========================  ======================================================  ==========================================

An ``INJECT1`` write can meet ``INJECT_BUSY`` only when the injection waits
for three picks, after an injection that was taken alone and with a report at
both ports. The suite ``errlog_cov`` builds that case. It also holds a
transfer whose performing edge would be ``W0`` and the read of ``TIME_HI``
from the snapshot across a carry into bit 32, for which the test loads the
time base by a deposit into the design and the same value into the model.
The suite ``errlog_cov_sat`` reads a counter's high word from the snapshot
after the counter saturated between the two reads.

4.3 Mutants
-----------

The logger's mutant table (``dv/mutants/mutants_errlog.tsv``) holds 30
deliberate test bugs, one-line changes drawn by the mutant script with seed
``errlog`` from the five units, 15 of them on control lines. Each row names
the shortest test found to kill it, and ``make mutants-errlog`` applies every
row to a copy of the RTL and runs that test. None is waived.

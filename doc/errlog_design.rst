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


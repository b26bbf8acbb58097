=======
Tracker
=======

``bgw_el_track`` counts correctable errors per cache line in 32 entries with
leaky-bucket counts, and turns a line that reaches the threshold, or that
returns an uncorrectable error, into a retirement candidate. It takes at most
one report a cycle from the two ingress queues and the injection register,
updates its entries exactly three edges after the take, and gives the log an
event for every allocation, replacement, uncorrectable report and untracked
report. The whole unit is sticky and runs on the power-on reset, except the
leak period's counter, which the warm reset also clears.

1 Structure
===========

The unit is split into the two modules below. Both use the types of
``bgw_el_pkg``.

=========================  ====================================================
Module                     Contents
=========================  ====================================================
``bgw_el_track``           Pick, report stages, entries and their update, leak
                           period, candidate order, events, window
``bgw_el_track_match``     Hit, free entries after a tick, victim and the
                           choice of the entry a report updates
=========================  ====================================================

The number of entries is the parameter ``NumEntries`` (32, the package's
``NumTrack``). The formal proofs use 4. The ports that carry an entry number
(``cand_o.entry`` and ``track_index_i``) keep the package width of 5 bits, and
their unused high bits are zero.

2 Operation
===========

2.1 Pick
--------

The pick serves the data queue, the tag queue and the injection register
round robin, in that order, starting after the source taken last. A register
holds the last source, and it is reset to the injection so that the data
queue comes first after a power-on reset. The three take outputs depend only
on the three valids and that register, because the ingress uses its take in
the same cycle. An injection enters with a repeat count of 1, its own port bit
and the injected flag.

2.2 Report stages
-----------------

A report taken at edge ``t`` passes the three stages below and updates the
entries at edge ``t + 3``. A new report can enter at every edge, and the
stages never stall.

=====  ==========  ============================================================
Cycle  Stage       Work
=====  ==========  ============================================================
t      Hold        The taken report, its repeat count, port and injected flag
                   are held.
t + 1  Lookup      The report's line is compared with the line of every entry,
                   free or not, and with the line of the report one stage
                   ahead. Both results are registered.
t + 2  Update      The entry to update is chosen against the entries as they
                   stand in this cycle, and the entries, the candidate order
                   and the event register are written at edge ``t + 3``.
=====  ==========  ============================================================

Every decision is made once, in the update stage, against the present
entries, so a report sees every update before it without forwarding of
counts or states. Only the line compare is taken a cycle early, and it is
corrected in the update stage for the one edge in between:

- an entry that is free now does not hit,
- an entry written by an allocation at the last edge hits exactly when the
  report ahead had the same line.

An entry that the report ahead replaced therefore loses its old line, and a
line that the report ahead allocated is hit by the report behind it.

2.3 Entry choice
----------------

A report that hits an entry updates it. Otherwise the report allocates the
lowest-numbered entry that is free after a tick at the same edge. A tick
frees a counting or parked entry whose count is 1 or 0. With no free entry the
victim is replaced, and with every entry pending the report is untracked.

The victim is the counting entry with the lowest count, the lowest-numbered at
a tie, else the parked entry with the lowest count in the same order. It is
found from 15 thermometer rows. Row ``v`` marks the entries whose count is
``v`` or less. An entry of a class is at the class's minimum when it is
marked in every row that any entry of the class reaches, and the
lowest-numbered such entry is taken. A tick at the update edge does not
change the choice, because it lowers every count of 2 or more by one, and an
entry of count 1 or 0 would leave a free entry.

2.4 Order at one edge
---------------------

Several changes can reach the entries at one edge. They are applied in the
order below, each to the result of the one before.

=====  =====================  =================================================
Step   Change                 Effect
=====  =====================  =================================================
1      Leak tick              Every non-zero count is lowered by one, and a
                              counting or parked entry at zero is freed unless
                              the report hits it
2      Report                 Hit, allocation or replacement as in the
                              specification, with the counts of step 1
3      Candidate outcome      The candidate's entry is freed (inserted) or
                              parked (duplicate or refused)
4      Unpark                 Every parked entry returns to counting
=====  =====================  =================================================

A report on the candidate's entry at its result edge therefore updates the
pending entry before the outcome frees or parks it. An entry parked and
unparked at one edge is counting after it. A pending entry parked at a tick
with a count of zero stays parked until the next tick frees it. A freed entry
keeps the line it held and shows a count of zero.

2.5 Leak period
---------------

A 48-bit counter holds the number of the coming edge within the leak period,
starting at 1. The tick is taken at an edge when the counter equals
``leak_period_i`` and the period is not zero, and the counter then returns
to 1. The counter is set to 1 by the warm reset and by ``leak_restart_i``.
The warm reset is held by the power-on reset, so after a power-on reset the
period starts at ``R + 2``, where the warm reset releases. The ``N``-th edge after a
reset or a write is then the first tick. No tick is taken at the performing
edge of a ``LEAK_PERIOD`` write, because the period restarts there. A period
of zero holds the counter at 1.

The register file holds ``leak_period_i`` at its reset value during a warm
reset, so no tick is taken while the counter is held.

2.6 Candidates
--------------

A counting entry becomes pending at the update of a report that hits or
allocates it when the new count is at or above ``threshold_i`` (reason
threshold), or when the report is uncorrectable and ``retire_ue_i`` is set
(reason uncorrectable, which wins). At most one entry becomes pending at an
edge, so the pending order is a ring of ``NumEntries`` entry numbers with its
reasons. The candidate register shows the oldest. It is loaded only when the
insert stage holds no candidate, so the next one is offered from the result
edge of the one before. A candidate that becomes pending at an edge at which
the ring is empty and the insert stage is idle is loaded directly, and is
offered from that edge.

The candidate's line is read from its entry, which cannot change while the
entry is pending, because a pending entry is neither replaced nor freed by a
tick. The candidate register holds until ``cand_ready_i`` takes it, and the
taken entry number is kept until ``cand_done_i``.

2.7 Events and untracked reports
--------------------------------

The event register is written at the update edge, so the event is presented
in the cycle that the update edge starts. The events are listed below. Every
event has kind error, the report's fields and repeat count, its port and its
injected flag, and a reason, cause and index of zero.

=================================================  ==============================
Update                                             Event
=================================================  ==============================
Allocation of a free entry                         event
Replacement                                        event with ``REPLACED``
Uncorrectable hit on a counting or pending entry   event
Untracked, line not that of the last logged one    event with ``UNTRACKED``
Correctable hit, any hit on a parked entry         none
Untracked, line of the last untracked logged       none
=================================================  ==============================

Every untracked report pulses ``untracked_o`` in the cycle that the update
edge starts and adds one to ``UNTRACKED``, which stops at its maximum. The
line of the last untracked report logged is kept in a register with a valid
bit, both cleared by the power-on reset only.

2.8 Window
----------

``track_entry_o`` shows the entry selected by ``track_index_i``
combinationally. An index of ``NumEntries`` or more shows a free entry of
zeros.

3 Ports
=======

The ports are listed below. A pulse is high for one cycle and takes effect at
the edge that ends it.

=========================  ====  =====  ==================================================
Port                       Dir   Width  Description
=========================  ====  =====  ==================================================
``clk_i``                  in    1      Core clock
``por_ni``                 in    1      Power-on reset after its synchronizer
``warm_ni``                in    1      Warm reset after its synchronizer
``threshold_i``            in    4      ``THRESHOLD``
``retire_ue_i``            in    1      ``CTRL.RETIRE_UE``
``leak_period_i``          in    48     ``LEAK_PERIOD``
``leak_restart_i``         in    1      Pulse at a ``LEAK_PERIOD`` write
``unpark_i``               in    1      Pulse, every parked entry to counting
``data_valid_i``           in    1      Data queue entry offered
``data_item_i``            in    47     Data queue entry (``bgw_el_item_t``)
``data_take_o``            out   1      Data queue entry taken at the edge
``tag_valid_i``            in    1      Tag queue entry offered
``tag_item_i``             in    47     Tag queue entry (``bgw_el_item_t``)
``tag_take_o``             out   1      Tag queue entry taken at the edge
``inject_valid_i``         in    1      Injection waiting
``inject_report_i``        in    43     Injected report (``bgw_el_report_t``)
``inject_tag_port_i``      in    1      Port that the injection's events show
``inject_take_o``          out   1      Injection taken at the edge
``cand_valid_o``           out   1      Candidate offered, from a register
``cand_o``                 out   22     Line, reason and entry (``bgw_el_cand_t``)
``cand_ready_i``           in    1      Candidate taken at the edge, with ``cand_valid_o``
``cand_done_i``            in    1      Outcome of the taken candidate
``cand_result_i``          in    2      ``bgw_el_cand_result_e``
``event_valid_o``          out   1      Event presented, from a register
``event_o``                out   63     ``bgw_el_event_t``
``untracked_o``            out   1      Untracked report at the last edge
``untracked_count_o``      out   32     ``UNTRACKED``
``track_index_i``          in    5      Entry shown in the window
``track_entry_o``          out   21     ``bgw_el_track_entry_t``
=========================  ====  =====  ==================================================

4 State and resets
==================

The state of the unit and the reset of each part are listed below.

============================  ======  ===========================================
State                         Reset   Contents
============================  ======  ===========================================
Entries                       por     32 entries of state, set, way and count
Report stages                 por     Three report registers, the line match,
                                      the same-line bit and the last allocation
Last source                   por     Source of the last take
Pending order                 por     32 slots of entry number and reason,
                                      head, tail and a 6-bit count
Candidate                     por     Candidate register, busy bit and entry
Events                        por     Event register, untracked pulse,
                                      ``UNTRACKED``, last untracked line
Leak period counter           warm    48 bits
============================  ======  ===========================================

The report stages are sticky, so a report that the tracker takes at ``W0``
still updates the entries three edges later.

5 Assertions
============

The assertions of the unit are listed below. They are compiled for
simulation only.

=========================  ====================================================
Assertion                  Property
=========================  ====================================================
``a_lines_unique``         No line is held by two allocated entries
``a_no_candidate_lost``    The pending entries are exactly those in the ring,
                           the candidate register and the insert stage
``a_count_saturates``      A hit never lowers a count below its value after
                           the tick, so an addition saturates at 15
``a_one_take``             At most one take in a cycle
``a_take_valid``           A take only with its source's valid
``a_cand_stable``          The candidate holds until it is taken
``a_done_when_busy``       An outcome only for a taken candidate
``a_queue_bound``          The ring holds at most ``NumEntries`` slots
``a_one_hit``              At most one entry is hit
``a_one_alloc``            An allocation chooses exactly one entry
``a_alloc_not_pending``    An allocation never chooses a pending entry
=========================  ====================================================

6 Synthesis
===========

``make synth-errlog`` builds the logger with its units kept apart at the
1,667 ps core clock and the ASAP7 slow-corner libraries. The unit's figures
from that run are listed below.

=====================  ==============
Figure                 Value
=====================  ==============
Cells                  9,331
Registers              1,274
Area                   1,122.5 um2
=====================  ==============

By the layout estimate of the same run the clock is met, and none of the
logger's four latest paths is in this unit. Its longest logic is the update
stage, from the entries through the victim rows and the allocation to the
entries, and the 48-bit increment of the leak period counter.

7 Verification
==============

The suite ``el_track_unit`` (``make test-el_track_unit``) runs the tracker in
the testbench ``tb_el_track_unit``. A model of the tracker, written from the
specification's section on the tracker, gives the expected takes, entries,
candidates, events and ``UNTRACKED`` at every edge, with the order of section
2.4. Every cycle the testbench compares them with the tracker, and every
entry through the window. The stimulus plays
the two queues, the injection register, the insert stage with its outcomes,
the unpark pulses and the configuration writes.

The suite ``el_track_unit4`` (``make test-el_track_unit4``) runs the random
tests again with ``NumEntries`` of 4, the entry count of the formal proofs,
and also checks that the window shows zeros beyond the entries. The tests of
the suites are listed below.

=================================  ==============================================
Test                               Stimulus
=================================  ==============================================
``update_three_edges_after_take``  One report at an idle tracker, checked against
                                   the fixed edges of update and candidate
``pick_round_robin``               All three sources valid
``same_line_every_cycle``          One line on both ports every cycle
``replacement_back_to_back``       A full tracker and a new line every cycle
``parked_entries_replaced_last``   Every entry parked, then replacement and
                                   an unpark
``all_pending_untracked``          Every entry pending, untracked reports with
                                   repeated lines
``leak_ticks_with_reports``        Short leak periods on a few hot lines, with
                                   restarts
``untracked_count_saturates``      ``UNTRACKED`` preset two below its maximum,
                                   then four untracked reports
``random_hot_lines``               Random mix on 8 lines
``random_wide_pool``               Random mix on 60 lines
``random_untracked``               Random mix on 208 lines, candidates rarely
                                   taken
``random_warm_resets``             Random mix with warm resets
``random_power_on_resets``         Random mix with power-on resets
=================================  ==============================================

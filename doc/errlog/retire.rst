===========
Retire unit
===========

``bgw_el_retire`` holds the retired-line table of 64 lines in registers. Its
insert stage serves one command at a time, a tracker candidate or a software
insert, insert with eviction or remove, and writes the table exactly three
edges after the take. A separate request machine asks the slice to evict the
owed lines one at a time, oldest first, and the lookup port answers the
retired ways of a set every cycle. The table and the insert stage are sticky,
while the request machine and the owed bits are cleared by the warm reset.

1 Structure
===========

The unit is split into the two modules below. Both use the types of
``bgw_el_pkg``.

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``bgw_el_retire``        Table, arrival order, insert stage, table writes,
                         events, lookup, table window
``bgw_el_retire_req``    Owed bits and their order, request machine, timeout,
                         ``STALE_ACKS``
=======================  ======================================================

The number of table entries is the parameter ``NumEntries`` (64, the
package's ``NumRetire``). The formal proofs use 4. Every port that carries a
table index keeps the package width of 6 bits, and its unused high bits are
zero.

2 Operation
===========

2.1 Insert stage
----------------

A command taken at edge ``t`` passes the three stages below and gives its
result at edge ``t + 3``. The stage is idle again in cycle ``t + 3``, so the
next command can be taken at edge ``t + 4``.

=====  ==========  ============================================================
Cycle  Stage       Work
=====  ==========  ============================================================
t      Compare     The command's set and line are compared with every valid
                   entry. The set and line hit vectors are registered.
t + 1  Reduce      Duplicate and its entry, the set's way mask (the OR of the
                   one-hot ways of the set hits), the lowest free entry and
                   full are registered.
t + 2  Decide      The popcount of the way mask is compared with
                   ``way_cap_i``. The results are driven and the table is
                   written at edge ``t + 3``.
=====  ==========  ============================================================

The table is written only at result edges and by the unacknowledged mark of
a timeout, so the valid bits and lines that the compare and reduce stages
read are those of the decide cycle.

2.2 Checks and results
----------------------

An insert is checked in the order of the table below, and the first case that
applies gives the result. The results are driven in the decide cycle, which
ends at the result edge.

====================  ===============  ==============  ==============  ===========
Case                  Tracker          ``CMD``         Index           Event
====================  ===============  ==============  ==============  ===========
Line in the table     ``Duplicate``    ``PRESENT``     entry found     none
Table full            ``Refused``      ``FULL``        0               ``REFUSED``
Way cap reached       ``Refused``      ``WAY_CAP``     0               ``REFUSED``
Otherwise             ``Inserted``     ``OK``          entry written   ``RETIRE``
====================  ===============  ==============  ==============  ===========

The way cap is reached when the table holds ``way_cap_i`` or more ways of the
command's set. A written entry takes the lowest-numbered free entry with its
reason and a clear unacknowledged bit. Its owed bit is set for a tracker
candidate and for an insert with eviction, unless the warm reset holds the
owed bits cleared at that edge. ``refused_o`` pulses in the decide cycle of
every refusal.

A remove of a line in the table clears the whole entry and its owed bit at the
result edge and ends ``OK`` with the entry's index, and ``unpark_o`` pulses in
the decide cycle. A remove of a line not in the table ends ``NOT_FOUND`` with
index 0 and changes nothing.

2.3 Arrival order
-----------------

``cand_ready_o`` and ``cmd_take_o`` are high only while the stage is idle. A
register is set once ``cmd_valid_i`` has been high in a cycle in which
``cand_valid_i`` was low, which marks the command as the older arrival. With
both valid, the command is taken when that register is set and the candidate
otherwise, so a candidate that arrives in the same cycle as a command is
taken first. The register clears when the command is taken or withdrawn.

2.4 Owed order and requests
---------------------------

The owed entries are kept in order of their owed bits, oldest in slot 0, in a
list of ``NumEntries`` slots with a count. While ``retire_req_o`` is high,
slot 0 holds the outstanding entry. The list changes at an edge as follows:

1. A remove of an owed entry that is not outstanding takes its slot out, and
   the slots behind it move down by one.
2. The end of the outstanding request (acknowledge, timeout or remove) takes
   out slot 0.
3. A new owed entry is written behind the last slot.

The request rises at an edge when it was low in the cycle before and an owed
entry remains after step 1, with the entry in slot 0 as its tag and that
entry's line as its set and way. A remove at the same edge therefore takes its
own entry out of the choice. The payload is held in registers until the next
rise, so it is stable while the request is high. The request falls at the
edge after an acknowledge is taken, at a timeout or at the result edge of a
remove of the outstanding entry, and it is low for at least one cycle before
the next rise.

2.5 Timeout and stale acknowledges
----------------------------------

A counter holds the number of cycles the request has been high, 1 in its
first cycle. A request that is not acknowledged falls at the end of the cycle
in which the counter is ``timeout_i`` or more. An acknowledge in that cycle
is taken, and a remove of the outstanding entry at that edge wins over the
timeout, with no event. The comparison uses the present ``timeout_i``, so a
``TIMEOUT`` write takes effect on a request that is already up. At a timeout
the owed bit clears, the entry's unacknowledged bit is set, ``timeout_o``
pulses in the last cycle and a ``TIMEOUT`` event follows.

An acknowledge is taken in a cycle with ``retire_req_o`` high and
``retire_ack_tag_i`` equal to ``retire_tag_o``. Every other cycle with
``retire_ack_i`` high pulses ``stale_ack_o`` and adds one to ``STALE_ACKS``,
which stops at its maximum. The counter runs on the power-on reset and keeps
its count through a warm reset. An acknowledge in a cycle in which the warm
reset is asserted is not counted, because the port takes no acknowledge while
the request machine is in reset.

2.6 Events
----------

The events of the unit are listed below. The set and way are the line's, and
every field not listed is zero.

=============  ========================================================
Kind           Fields
=============  ========================================================
``RETIRE``     reason, index of the entry written, set, way
``REFUSED``    reason, cause (full or way cap), set, way
``TIMEOUT``    index of the entry withdrawn, set, way
=============  ========================================================

An event is written into a register at the edge it records and presented in
the cycle that edge starts. The log takes one event of this unit in a cycle,
and a timeout can fall on a result edge. In that case the ``RETIRE`` or
``REFUSED`` event is presented first and the ``TIMEOUT`` event is held and
presented one cycle later, so its stamp is one cycle late. The next cycle is
always free, because result edges are at least four edges apart and timeouts
at least two.

2.7 Lookup
----------

``lookup_set_i`` is registered at edge ``c + 1``. In cycle ``c + 1`` the set
is compared with every valid entry and the one-hot ways of the hits are ORed
into the mask, which is registered at edge ``c + 2``. A table write at edge
``e`` therefore shows in every mask from cycle ``e + 1``. Both registers run
on the power-on reset, so the mask is zero during it and keeps answering
through a warm reset.

2.8 Table window
----------------

``table_entry_o``, ``table_owed_o`` and ``table_outstanding_o`` show the entry
selected by ``table_index_i`` combinationally. An index of ``NumEntries`` or
more shows zero.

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
``way_cap_i``              in    4      ``WAY_CAP``
``timeout_i``              in    32     ``TIMEOUT``
``cand_valid_i``           in    1      Tracker candidate offered
``cand_i``                 in    -      Candidate line and reason (``bgw_el_cand_t``)
``cand_ready_o``           out   1      Candidate taken at the edge, with ``cand_valid_i``
``cand_done_o``            out   1      Candidate result, decide cycle
``cand_result_o``          out   2      ``bgw_el_cand_result_e``
``cmd_valid_i``            in    1      Software command waiting
``cmd_i``                  in    -      Operation and line (``bgw_el_cmd_t``)
``cmd_take_o``             out   1      Command taken at the edge
``cmd_done_o``             out   1      Command result, decide cycle
``cmd_result_o``           out   3      ``bgw_el_cmd_result_e``
``cmd_index_o``            out   6      Entry written, found or removed, else 0
``unpark_o``               out   1      Remove that cleared an entry, decide cycle
``event_valid_o``          out   1      Event presented, from a register
``event_o``                out   -      ``bgw_el_event_t``
``refused_o``              out   1      Insert refused, decide cycle
``timeout_o``              out   1      Request withdrawn at the end of this cycle
``stale_ack_o``            out   1      Acknowledge not taken in this cycle
``stale_count_o``          out   32     ``STALE_ACKS``
``retire_req_o``           out   1      Eviction request
``retire_set_o``           out   11     Set of the requested line
``retire_way_o``           out   4      Way of the requested line
``retire_tag_o``           out   6      Table index of the requested line
``retire_ack_i``           in    1      Eviction acknowledge
``retire_ack_tag_i``       in    6      Tag of the acknowledge
``lookup_set_i``           in    11     Set looked up
``lookup_mask_o``          out   16     Retired ways of the set two cycles before
``table_index_i``          in    6      Entry shown in the window
``table_entry_o``          out   -      ``bgw_el_table_entry_t``
``table_owed_o``           out   1      Owed bit of that entry
``table_outstanding_o``    out   1      That entry's request is up
=========================  ====  =====  ==================================================

4 State and resets
==================

The state of the unit and the reset of each part are listed below.

============================  ======  ===========================================
State                         Reset   Contents
============================  ======  ===========================================
Table                         por     64 entries of valid, line, reason, unacked
Insert stage                  por     Three command registers and the reduced
                                      hit vectors, way mask and entries
Arrival order                 por     Command older than the candidate
Events                        por     Event register and the held ``TIMEOUT``
Lookup                        por     Set and mask registers
``STALE_ACKS``                por     32 bits, saturating
Owed bits, order and count    warm    64 bits, 64 slots of 6 bits, 7-bit count
Request                       warm    Request, tag, line and cycle counter
============================  ======  ===========================================

The warm reset reaches the request machine at clock edges, so a timeout in
the cycle before ``W0`` still marks its entry and logs its event at ``W0``. A
command that the insert stage has taken completes through a warm reset.

5 Assertions
============

The assertions of the unit are listed below. They are compiled for
simulation only.

=========================  ====================================================
Assertion                  Property
=========================  ====================================================
``a_lines_unique``         No line is held by two valid entries
``a_way_cap_kept``         After an insert, the set holds at most the way cap
                           of the decide cycle
``a_owed_valid``           Owed bits only on valid entries
``a_outstanding_valid``    The outstanding entry is valid and owed
``a_served_once``          The entry of a request that fell is no longer owed
``a_outstanding_head``     The outstanding entry is slot 0 of the owed order
``a_count_owed``           The order's count equals the number of owed bits
``a_order_sound``          Every slot in use holds a distinct owed entry
``a_payload_stable``       Set, way and tag are stable while the request is up
``a_one_command``          At most one command in the insert stage
``a_cand_latency``         A candidate taken at ``t`` is done in cycle
                           ``t + 2``
``a_cmd_latency``          The same for a software command
``a_lookup_table``         The mask equals a reference built from the table of
                           the cycle before and the set of two cycles before
=========================  ====================================================

Only one outstanding request can exist, because the machine has one tag
register.

6 Synthesis
===========

``make synth-errlog`` builds the logger with its units kept apart at the
1,667 ps core clock and the ASAP7 slow-corner libraries. The unit's figures
from that run are listed below.

=====================  ==============
Figure                 Value
=====================  ==============
Cells                  14,012
Registers              2,057
Area                   1,767.1 um2
=====================  ==============

By the layout estimate of the same run, the unit's latest paths run from
``TIMEOUT`` through the timeout compare to the owed order (5.6 ps to spare),
from the owed count to the slot that takes a new entry (7.8 ps), and from
``retire_ack_tag_i`` to ``STALE_ACKS`` (43.9 ps).

7 Unit suites
=============

The suites below run the unit alone in ``dv/tb/tb_el_retire_unit.sv``. Every
output is compared in every cycle with a reference model of the unit written
from the interface specification, under random candidates, commands,
acknowledges, lookups, way caps, timeouts and warm resets, and one directed
test removes the oldest owed entry at the request's rising edge.

================================  =======  ===================================
Target                            Entries  Emphasis
================================  =======  ===================================
``make test-el_retire_unit``      4        Full table, way caps, removes
``make test-el_retire_unit64``    64       The product's table size
================================  =======  ===================================

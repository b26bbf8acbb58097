=======
Ingress
=======

``bgw_el_ingress`` takes the reports of one port. The top has two instances,
one for the data port and one for the tag port. Each registers its report,
counts it by kind, merges it into the newest queue entry or queues it, and
offers the oldest entry to the tracker. The input register and the queue run
on the warm reset, and the five counters on the power-on reset.

1 Ports
=======

The ports of the unit are listed below. The counter width is the parameter
``CounterW`` (8 to 48), and ``counters_o`` carries every counter
zero-extended to 48 bits.

==================  ====  ==========================  ===========================================
Port                Dir   Type                        Description
==================  ====  ==========================  ===========================================
``clk_i``           in    1                           Core clock
``por_ni``          in    1                           Power-on reset after its synchronizer
``warm_ni``         in    1                           Warm reset after its synchronizer
``warm_enter_i``    in    1                           High in the cycle before ``W0``
``enable_i``        in    1                           ``CTRL.DATA_EN`` or ``CTRL.TAG_EN``
``err_valid_i``     in    1                           Report valid at the port
``err_i``           in    ``bgw_el_report_t``         Report at the port
``in_valid_o``      out   1                           Input register valid
``in_report_o``     out   ``bgw_el_report_t``         Input register
``item_valid_o``    out   1                           Queue not empty
``item_o``          out   ``bgw_el_item_t``           Oldest queue entry
``item_take_i``     in    1                           Tracker takes the oldest entry at this edge
``lost_o``          out   1                           Pulse, reports lost at this edge
``saturate_o``      out   1                           Pulse, a counter saturates at this edge
``counters_o``      out   ``bgw_el_port_counters_t``  The five counters with their saturated bits
==================  ====  ==========================  ===========================================

2 Operation
===========

2.1 Input register
------------------

A report is captured at edge 1 when ``err_valid_i`` and ``enable_i`` are
both high, and is shown on ``in_valid_o`` and ``in_report_o`` in cycle 1.
The log and the register file take it from there at edge 2. All queue and
counter decisions of edge 2 are made from this register.

2.2 Queue
---------

The queue is a shift register of 8 entries with entry 0 the oldest, an
occupancy count and a running sum of the entries' repeat counts. Entry 0 is
offered on ``item_o`` whenever the occupancy is not zero, and a take moves
every entry down by one place.

The report in the input register is handled at edge 2 as follows:

1. It merges into the newest entry when the set, the way and the
   ``uncorrectable`` bit are equal and the repeat count is below 15. The
   newest entry cannot take a merge when it is the only entry and is taken at
   the same edge.
2. Otherwise it is written at the tail with a repeat count of 1, if there is
   room after the take.
3. Otherwise the queue is full, and the rules of section 2.3 apply.

``item_take_i`` arrives late in the cycle, because it is decoded from the
tracker's pick. Every decision is therefore made twice, once with a take and
once without, and ``item_take_i`` selects the next queue, the counter values
and ``lost_o`` as the last step.

Note that the oldest entry can change while it waits for the tracker. A merge
raises its repeat count when it is the only entry, and a displacement removes
it when it is the only correctable entry of a full queue.

2.3 Full queue
--------------

The queue is full when it holds 8 entries and ``item_take_i`` is low. A
report that does not merge into a full queue is handled as the table below
gives, and ``lost_o`` pulses in each case.

==========================================  ============================================
Report and queue                            Effect
==========================================  ============================================
Correctable                                 Report lost, ``LOST`` + 1
Uncorrectable, a correctable entry queued   Newest correctable entry removed, ``LOST``
                                            + its repeat count, the report written at
                                            the tail
Uncorrectable, every entry uncorrectable    Report lost, ``LOST`` + 1
==========================================  ============================================

The newest correctable entry is found without an encoder. An entry is at or
above it when every entry above it is uncorrectable, and those entries move
down by one place while the report enters entry 7.

2.4 Counters
------------

Every counter has ``CounterW`` bits and a saturated bit. The increases at
one edge are listed below.

=================  =========================================================
Counter            Increase
=================  =========================================================
``CORRECTABLE``    1 for a correctable report in the input register
``UNCORRECTABLE``  1 for an uncorrectable report in the input register
``PROCESSED``      1 when ``item_take_i`` is high
``MERGED``         The repeat count of ``item_o`` less one, when ``item_take_i``
                   is high
``LOST``           As section 2.3 gives, or as section 3 gives at ``W0``
=================  =========================================================

An increase is added to the low 7 bits, and the carry increments the high
bits, so only the short low add lies in front of the wide increment. A
counter that would pass its maximum of ``2^CounterW - 1`` stays there and
sets its saturated bit. ``saturate_o`` pulses at the edge where a saturated
bit rises, once for each counter.

3 Warm reset
============

At ``W0`` the reports that the queue and input register hold are added to
``LOST``. The increase is the input register's report plus the running sum
of the repeat counts, less the repeat count of the oldest entry when
``item_take_i`` is high at ``W0``. That entry is counted in ``PROCESSED`` and
``MERGED`` as at any take. The increase is at most 121, and ``lost_o``
pulses when it is not zero. The report of the input register is also counted
in its kind's counter at ``W0``, so the counters stay balanced.

The warm reset clears the input register, the queue, its occupancy and the
running sum from ``W0`` to ``W1``. A report sampled at any edge from ``W0`` to
``W1`` is therefore not taken.

4 Assertions
============

The unit checks the properties below in simulation.

=====================  =====================================================
Assertion              Property
=====================  =====================================================
``a_occupancy``        The occupancy is at most 8
``a_take_valid``       ``item_take_i`` only with ``item_valid_o``
``a_held_sum``         The running sum equals the repeat counts of the queue
``a_item_stable``      The oldest entry's report is stable and its repeat
                       count does not fall while it waits, unless it is
                       displaced
``a_conservation``     ``CORRECTABLE + UNCORRECTABLE`` equals ``MERGED +
                       PROCESSED + LOST`` plus the running sum at every edge
                       while no counter is saturated
=====================  =====================================================

5 Synthesis
===========

``make synth-errlog`` builds the logger with its units kept apart at the
1,667 ps core clock and the ASAP7 slow-corner libraries. The figures of each
ingress instance from that run are listed below.

====================  ===============  ===============
Figure                Data port        Tag port
====================  ===============  ===============
Cells                 2,742            2,735
Registers             676              676
Area                  425.3 um2        425.3 um2
====================  ===============  ===============

By the layout estimate of the flat run the clock is met. The logger's two
latest paths are in this unit, from the input register and the occupancy
through the merge and full decisions into the counters. The same run notes
that a build for speed would leave some 594 ps to spare, so these paths are
long because the synthesis trades the spare time for area.

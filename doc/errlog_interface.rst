===================================================
Bangweulu-BISR error logger: interface
===================================================

The error logger (``bgw_errlog_top``) watches the ECC reports of the cache
slice that ``bgw_top`` repairs while the slice is in functional use. It counts
every report, keeps a log of distinct error events that survives a warm reset,
tracks correctable errors per cache line with leaky-bucket counts, and retires
a line whose count reaches a threshold, or that returns an uncorrectable
error, so that the slice never allocates it again. The slice learns of a
retirement through an eviction request and through a lookup port that gives
the retired ways of a set. Software reaches the logger over APB and an
interrupt. The slice's ECC checkers are outside the logger.

1 Configuration
===============

The slice organisation seen by the logger and the sizes of its structures are
fixed as follows.

==================================  =============================================
Item                                Value
==================================  =============================================
Lines                               2,048 sets of 16 ways
Data macros                         0 to 127, 1,024 words of 144 bits
Tag and state macros                128 to 135, 2,048 words of 72 bits
Report ports                        data and tag, one report a cycle each
Ingress queue                       8 entries per port
Repeat count of a queue entry       1 to 15 reports
Tracker                             32 lines, count 0 to 15 each
Retired-line table                  64 lines
Event log                           64 events
Error counters                      48 bits (parameter ``CounterW``, 8 to 48)
Time base                           48 bits
==================================  =============================================

The top has one parameter, ``CounterW``, the width of the ten per-port
counters. It is 48 in the product. Tests use a smaller width to reach
saturation.

2 Ports of bgw_errlog_top
=========================

The ports are listed below. Every input is sampled on the rising edge of
``clk_i``, and every output is driven from a register.

==========================  ====  =====  ==========================================
Port                        Dir   Width  Description
==========================  ====  =====  ==========================================
``clk_i``                   in    1      Core clock, 600 MHz
``por_ni``                  in    1      Power-on reset, active low
``rst_ni``                  in    1      Warm reset, active low
``psel_i``                  in    1      APB select
``penable_i``               in    1      APB enable
``pwrite_i``                in    1      APB write
``paddr_i``                 in    12     APB byte address
``pwdata_i``                in    32     APB write data
``pstrb_i``                 in    4      APB write strobes
``pprot_i``                 in    3      APB protection, ignored
``prdata_o``                out   32     APB read data
``pready_o``                out   1      APB ready
``pslverr_o``               out   1      APB error
``irq_o``                   out   1      Interrupt, active high, level
``fatal_o``                 out   1      Uncorrectable error of a fatal kind
``data_err_valid_i``        in    1      Data report valid
``data_err_i``              in    43     Data report (``bgw_el_report_t``)
``tag_err_valid_i``         in    1      Tag report valid
``tag_err_i``               in    43     Tag report (``bgw_el_report_t``)
``retire_req_o``            out   1      Eviction request
``retire_set_o``            out   11     Set of the requested line
``retire_way_o``            out   4      Way of the requested line
``retire_tag_o``            out   6      Tag of the request (table index)
``retire_ack_i``            in    1      Eviction acknowledge
``retire_ack_tag_i``        in    6      Tag of the acknowledge
``lookup_set_i``            in    11     Set looked up, every cycle
``lookup_mask_o``           out   16     Retired ways of that set
==========================  ====  =====  ==========================================

A report is the packed struct ``bgw_el_report_t`` of ``bgw_el_pkg``, with its
fields from the most significant bit down as follows.

==================  =====  ========  =====================================================
Field               Width  Bits      Meaning
==================  =====  ========  =====================================================
``uncorrectable``   1      42        Double-bit error detected, else a corrected single bit
``set``             11     41:31     Set of the line
``way``             4      30:27     Way of the line
``macro``           8      26:19     Macro that returned the failing word
``word``            11     18:8      Word address in that macro
``bit_index``       8      7:0       Corrected bit, meaningless when uncorrectable
==================  =====  ========  =====================================================

The report ports have no ready. A report is taken in every cycle in which its
valid is high, the logger is out of reset, and its kind is enabled
(``CTRL.DATA_EN``, ``CTRL.TAG_EN``). A report at a disabled port is ignored
and counted nowhere. The macro number is not checked against the port.

3 Clocks and resets
===================

3.1 Clock
---------

The logger has one clock, ``clk_i``. In this document an edge is a rising
edge of ``clk_i``, and cycle ``n`` is the cycle that edge ``n`` starts. A
report at a port in cycle 0 is sampled at edge 1.

3.2 Resets
----------

``por_ni`` clears the whole logger. It is asserted asynchronously and released
through a two-flop synchronizer at the second edge after ``por_ni`` rises
(edge ``R``), where the sticky state and the time base leave reset. The warm
reset's synchronizer is held asserted by the power-on reset and releases two
edges later, so everything that the warm reset clears, the ports included,
leaves the power-on reset at edge ``R + 2``, as after a warm reset with
``W1`` = ``R + 2``. The first report taken after a power-on reset is one in
cycle ``R + 2``.

``rst_ni`` is the warm reset. It enters through a two-flop synchronizer
followed by a third register, which ``por_ni`` clears, so the warm reset is
asserted at the third edge after ``rst_ni`` falls (edge ``W0``) and released
at the third edge after it rises (edge ``W1``). The logic that acts in the
cycle before ``W0`` reads the second flop and the third register, and no
logic reads the flop that samples ``rst_ni``. ``rst_ni`` must stay low across
at least two edges, and ``clk_i`` must give at least four edges after
``rst_ni`` falls. A pulse shorter than that may be missed. The warm reset
clears the following state at ``W0`` and holds it cleared until ``W1``:

- the input registers and queues of both ports,
- the eviction request, the eviction-owed bits and their order,
- the configuration (``CTRL``, ``THRESHOLD``, ``WAY_CAP``, ``LEAK_PERIOD``,
  ``TIMEOUT``), which returns to its reset values, the leak counter, and the
  injection, command and window registers with ``CMD_STATUS``,
- ``IRQ_ENABLE``, ``irq_o`` and ``fatal_o``,
- the APB slave, so that ``pready_o`` is low from ``W0`` to ``W1``.

The warm reset leaves the sticky state as it was: the event log with its
staging queue, pointers and ``LOST_EVENTS``, the ten port counters, ``UNTRACKED`` and
``STALE_ACKS``, the time base, the first-error registers, ``IRQ_STATUS``, the
tracker with its candidates and its insert in progress, and the retired-line
table. A software command that the insert stage has taken before ``W0``
completes, the table shows its outcome and ``IRQ_STATUS.CMD_DONE`` is set.
``CMD_STATUS``, which the warm reset holds clear, shows its result only when
the result edge comes after ``W1``. A command or injection written but
not yet taken is dropped.

At ``W0`` the reports held in a port's input register and queue are added to
that port's ``LOST`` counter, except a queue entry that the tracker takes at
``W0``. A report at the port in cycle ``W0 - 2``, held in the input register
in cycle ``W0 - 1``, is therefore counted once in its kind's counter and once
in ``LOST``, and is seen by the first-error registers. These losses set
``IRQ_STATUS.DATA_LOST`` or ``TAG_LOST`` like any other. A report sampled at
``W0`` or later, up to and including ``W1``, is not taken. The first report
taken after a warm reset is one in cycle ``W1``.

No port accepts a transfer while the logic behind it is in reset. During
``por_ni`` and its synchronizer, ``lookup_mask_o`` is zero, ``retire_req_o``
and ``irq_o`` are low, and no report is taken. During the warm reset the
lookup port keeps answering from the table, which is sticky.

An APB transfer whose setup phase falls in a reset, or whose performing edge
would be ``W0``, waits with ``pready_o`` low and is performed once, after the
reset ends, with one more wait state.

4 Report path
=============

4.1 Input register and counters
-------------------------------

A report sampled at edge 1 is held in its port's input register in cycle 1.
At edge 2 it is counted in its port's ``CORRECTABLE`` or ``UNCORRECTABLE``
counter, offered to the first-error registers (section 7.2), sets
``IRQ_STATUS.UNCORRECTABLE`` if uncorrectable, and raises ``fatal_o`` if it is
uncorrectable and the fatal enable of its kind is set (``CTRL.FATAL_DATA``,
``CTRL.FATAL_TAG``). ``fatal_o`` stays high until a write of one to
``FATAL.FATAL``, a warm reset or a power-on reset. A report that raises
``fatal_o`` at the edge of such a write wins, and ``fatal_o`` stays high.

4.2 Merge and queue
-------------------

At edge 2 the report merges into the newest entry of its port's queue when
that entry has the same set, way and ``uncorrectable`` bit, has a repeat count
below 15, and is not taken by the tracker at edge 2. A merged report adds one
to the entry's repeat count and leaves its macro, word and bit as they were.
Otherwise the report is written at the tail of the queue with a repeat count
of 1. The queue is full when it holds 8 entries and the tracker takes none of
them at that edge. With the queue full:

- a correctable report is lost: ``LOST`` is increased by one;
- an uncorrectable report removes the newest correctable entry, adds that
  entry's repeat count to ``LOST``, and is written at the tail;
- an uncorrectable report at a queue of 8 uncorrectable entries is lost.

Every loss sets ``IRQ_STATUS.DATA_LOST`` or ``TAG_LOST``. A queue entry is
offered to the tracker from the cycle after the edge that writes it, so a
report in cycle 0 can be taken at edge 3.

4.3 Conservation
----------------

When the tracker takes an entry of repeat count ``r``, its port's
``PROCESSED`` counter is increased by one and ``MERGED`` by ``r - 1``. Every
report taken at a port is therefore counted exactly once in
``CORRECTABLE + UNCORRECTABLE`` and exactly once in
``MERGED + PROCESSED + LOST``, once the queue is empty, as long as no counter
of that port has saturated. Warm resets keep the rule (section 3.2).

4.4 Counters
------------

Each port has five counters of ``CounterW`` bits: ``CORRECTABLE``,
``UNCORRECTABLE``, ``MERGED``, ``PROCESSED`` and ``LOST``. A counter that
cannot take an increase in full stops at its maximum, ``2^CounterW - 1``, and
sets its ``SATURATED`` bit and ``IRQ_STATUS.SATURATED``. The interrupt bit is
set only at the edge at which a ``SATURATED`` bit rises. ``SATURATED`` stays
until a power-on reset. ``UNTRACKED``, ``STALE_ACKS`` and ``LOST_EVENTS`` are 32-bit
counters that stop at their maximum.

5 Tracker
=========

5.1 Pick
--------

The tracker takes at most one report a cycle, round robin among the data
queue, the tag queue and the injection register (section 8.4), in the order
data, tag, injection, starting after the source it took last. After a
power-on reset the data queue comes first. A report that the tracker takes at
edge ``t`` updates the tracker at edge ``t + 3``, so a report in cycle 0 at an
idle logger updates the tracker at edge 6. Reports taken at consecutive edges
update it at consecutive edges, in the order they were taken, and each sees
the updates of those before it. The tracker never stalls.

5.2 Entries
-----------

Each of the 32 entries is free, counting, pending or parked, and holds a line
(set and way) and a count from 0 to 15. Lines are tracked by set and way,
whatever the port. At its update a report is applied as follows.

==================================  ==========================================================
Case                                Effect
==================================  ==========================================================
Hit, correctable                    count = min(15, count + repeat count)
Hit, uncorrectable                  count unchanged
Miss, a free entry                  lowest-numbered free entry allocated, state counting,
                                    count = repeat count (correctable) or 0 (uncorrectable)
Miss, no free entry                 the counting entry with the lowest count replaced (the
                                    lowest-numbered at a tie), else the parked entry with the
                                    lowest count, as an allocation
Miss, every entry pending           report untracked: ``UNTRACKED`` + 1 and
                                    ``IRQ_STATUS.UNTRACKED``
==================================  ==========================================================

A counting entry becomes pending at a report's update when its new count is
at or above ``THRESHOLD`` (reason threshold), or when the report is
uncorrectable and ``CTRL.RETIRE_UE`` is set (reason uncorrectable, which wins
when both apply). A new allocation follows the same rule. Pending and parked
entries count but never become pending again at a report. A pending entry
stays allocated and counting until the insert stage's outcome (section 6.1).

5.3 Leak
--------

With ``LEAK_PERIOD`` = ``N`` of 1 or more, a leak tick occurs at every ``N``-th
edge, counted from the warm reset's release (``W1``, or ``R + 2`` after a
power-on reset) and from each
write of ``LEAK_PERIOD_LO`` or ``LEAK_PERIOD_HI`` (the ``N``-th edge after the
write's performing edge is the first tick). ``LEAK_PERIOD`` = 0 stops the
leak. At a tick every non-zero count is decreased by one. A counting or parked
entry whose count is zero after the tick is freed, unless a report updates it
at that edge. A report and a tick on one entry at one edge both apply, the
tick first: count = min(15, max(count - 1, 0) + repeat count). A write of
``LEAK_PERIOD`` gives no tick at its own performing edge. A tick that falls at
``W0`` still applies, although the warm reset clears the leak counter at that
edge.

The changes at one edge apply in this order:

1. the leak tick, to every entry, so a report that misses at a tick edge sees
   the entries freed by the tick as free, and a victim is chosen from the
   counts after the tick;
2. the report's update;
3. the insert stage's outcome for the candidate (free or park), so a report
   on the candidate's entry at the result edge hits it first;
4. an unpark, so an entry parked at the edge of a ``THRESHOLD`` or ``WAY_CAP``
   write or of a remove is counting after it.

An entry that is pending at a tick and parked at the same edge is not freed
at that edge, even with a count of zero. The next tick frees it.

5.4 Candidates
--------------

Pending entries are offered to the insert stage one at a time, oldest first
(in the order in which they became pending). A candidate that becomes pending
at edge ``u`` with the insert stage idle is taken at edge ``u + 1``. The
outcome returns at the insert stage's result edge: an inserted line's entry is
freed, and a line refused or already in the table is parked. A parked entry
keeps counting and leaking and raises no candidate and no event. Every parked
entry returns to counting at the performing edge of a write of ``THRESHOLD``
or ``WAY_CAP`` and at the result edge of a remove that cleared an entry; it
becomes pending at its next report whose update reaches the threshold. A
candidate is never dropped, a warm reset included.

5.5 Events
----------

The tracker gives the log one event at the update of each report that
allocates an entry, replaces one (flag ``REPLACED``), is uncorrectable on an
entry that is counting or pending, or is untracked (flag ``UNTRACKED``). An
untracked report gives no event when its line is that of the last untracked
report whose event the tracker gave to the log, whether or not the log then
kept it. A correctable hit, and any report on a parked entry, gives no
event. An event carries the queue entry's report fields and repeat count, its
port, and the ``INJECTED`` flag of an injection.

``TRACK_DATA`` of a free entry shows state 0 and count 0 with the line that
the entry last held.

6 Retirement
============

6.1 Insert stage
----------------

The insert stage serves one command at a time: a tracker candidate, or a
software insert, insert with eviction, or remove (``CMD``). When idle it takes
the one that arrived first, the tracker's at a tie. A software command arrives
at its ``CMD`` write's performing edge. A tracker candidate arrives at the
edge at which it becomes pending, or, when another candidate is in the insert
stage then, at that candidate's result edge, because the tracker offers one
candidate at a time. A command taken at edge ``t`` gives
its result at edge ``t + 3``, where the table is written, and the stage can
take the next command at edge ``t + 4``. The stage never waits for the slice.

An insert is checked in this order:

1. The line is in the table: no change (tracker: duplicate, parked; software:
   ``PRESENT``).
2. The table holds 64 lines: refused, cause full (``FULL``).
3. The table holds ``WAY_CAP`` or more ways of the line's set: refused, cause
   way cap (``WAY_CAP``).
4. Otherwise the line is written into the lowest-numbered free table entry
   with its reason (threshold, uncorrectable, software), and the eviction-owed
   bit of that entry is set for a tracker candidate and for an insert with
   eviction.

A refusal gives a ``REFUSED`` event with its cause and sets
``IRQ_STATUS.REFUSED``. A line written gives a ``RETIRE`` event with its
reason and table index. A duplicate gives no event.

A remove clears the line's entry and its owed bit, and returns the parked
tracker entries to counting, all at its result edge. A remove of a line not in
the table changes nothing and ends ``NOT_FOUND``. If the entry's request is
outstanding, ``retire_req_o`` falls at that edge, with no timeout event.

6.2 Eviction requests
---------------------

Owed entries are served one at a time, oldest first (in the order in which
their owed bits were set). The request rises at an edge when, in the cycle
before it, ``retire_req_o`` was low and an owed entry was waiting. It is for
the oldest entry still owed after that edge, so when a remove clears the
oldest owed entry at that edge the request is for the next one, and with no
entry left nothing rises. A line
written at edge 10 is therefore requested from cycle 11. ``retire_set_o``,
``retire_way_o`` and ``retire_tag_o`` (the table index) are stable while
``retire_req_o`` is high, and ``retire_req_o`` is low for at least one cycle
between two requests.

An acknowledge is taken in a cycle in which ``retire_req_o`` is high,
``retire_ack_i`` is high and ``retire_ack_tag_i`` equals ``retire_tag_o``. The
owed bit clears and ``retire_req_o`` falls at the next edge. A cycle with
``retire_ack_i`` high that is not taken increases ``STALE_ACKS`` and sets
``IRQ_STATUS.STALE_ACK``, and changes nothing else, except in cycles ``W0`` to
``W1 - 1`` of a warm reset, when the acknowledge port is in reset and an
acknowledge is ignored and not counted.

A request that has been high for ``TIMEOUT`` cycles without an acknowledge is
withdrawn: ``retire_req_o`` falls at the edge that ends its ``TIMEOUT``-th
cycle, the owed bit clears, the entry is marked unacknowledged, a ``TIMEOUT``
event is logged and ``IRQ_STATUS.TIMEOUT`` is set. An acknowledge in the last
cycle of the request completes it normally. The line stays retired. A write of
``TIMEOUT`` applies at once, also to a request that is up: it is withdrawn at
the edge that ends its cycle number ``TIMEOUT`` as newly written, or at the
next edge if it has already been high that long.

6.3 Lookup
----------

``lookup_mask_o`` in cycle ``c + 2`` has bit ``w`` set when the table in cycle
``c + 1`` holds way ``w`` of the set given on ``lookup_set_i`` in cycle ``c``.
A table write at edge ``e`` therefore shows in every mask from cycle ``e + 1``
on, and a line is disabled in every mask of the cycle in which its request
rises and later.

7 Log
=====

7.1 Events
----------

The log holds up to 64 events in arrival order. The tracker and the insert
stage or request machine can each present one event in a cycle. Both enter a
staging queue of 4 events, the tracker's first, and the oldest staged event is
written into the log at the next edge. At each edge the oldest staged event
leaves first, into the log or dropped, and the events presented in the cycle
then take the free places, the tracker's first. An event that finds no free
place, or the log holding 64 events at its write edge, is dropped, counted in
``LOST_EVENTS`` and sets ``IRQ_STATUS.LOG_DROP``. A pop at the same edge does
not make room for it. A written event sets ``IRQ_STATUS.EVENT``.

When a request is withdrawn at an insert's result edge, the retire unit
presents the ``RETIRE`` or ``REFUSED`` event in the cycle that edge starts and
the ``TIMEOUT`` event in the next cycle, so the ``TIMEOUT`` event's stamp is
one cycle later than its withdrawal edge.

The stamp of an event is the time base in the cycle that starts at the edge it
records: the tracker update for an error event, the insert stage's result
edge for ``RETIRE`` and ``REFUSED``, and the withdrawal edge for ``TIMEOUT``.
The time base reads 0 in cycle ``R``, the first after the power-on reset's
release, counts every edge from then on and is never cleared by the warm
reset.

The oldest event is shown in ``LOG_HEAD0`` to ``LOG_HEAD4`` while
``LOG_STATUS.HEAD_VALID`` is set, and these registers read as zero while it is
clear. A write of ``LOG_POP`` at performing edge ``P`` removes the oldest
event: ``HEAD_VALID`` is clear in cycles ``P`` and ``P + 1``, and the next
event, if any, is shown from edge ``P + 2``. A read that follows a pop
directly therefore sees the next event. An event written into an empty log at
edge ``w`` is shown from edge ``w + 2``. A pop at the edge an event is written
removes the oldest event and keeps the new one, so the count is unchanged. A
pop of an empty log changes nothing. ``STATUS.LOG_EMPTY`` is set while
``LOG_STATUS.COUNT`` is zero.

7.2 First-error registers
-------------------------

``FIRST_UE`` and ``FIRST_CE`` hold the first uncorrectable and the first
correctable report since the last clear, taken from the ports' input
registers at edge 2 (section 4.1), before any merge or loss. When both ports
hold a report of one severity in one cycle and the register is empty, the data
port's is taken and ``OVERFLOW`` is set. A report of a severity whose register
is already valid sets ``OVERFLOW``. A write of ``FIRST_CLEAR`` clears the
chosen registers at its performing edge, and a report at that edge is taken
into the cleared register. Injections do not reach these registers.

8 Registers
===========

8.1 Register map
----------------

All registers are 32 bits wide, at the byte addresses below, and the two low
address bits are ignored. Unlisted bits read as zero. Access is read-write
(RW), read-only (RO), write-one-to-clear (W1C) or write-only (WO, reads as
zero).

==========  ==================  ======  ===============  ===================================================
Address     Register            Access  Reset            Fields
==========  ==================  ======  ===============  ===================================================
0x000       ``ID``              RO      0x4247_4C01      Identification
0x004       ``CTRL``            RW      0x0000_0027      0 ``DATA_EN``, 1 ``TAG_EN``, 2 ``RETIRE_UE``,
                                                         4 ``FATAL_DATA``, 5 ``FATAL_TAG``
0x008       ``THRESHOLD``       RW      4                3:0 threshold, 1 to 15
0x00C       ``WAY_CAP``         RW      2                3:0 way cap, 1 to 15
0x010       ``LEAK_PERIOD_LO``  RW      0x23C3_4600      31:0 leak period, low bits
0x014       ``LEAK_PERIOD_HI``  RW      0                15:0 leak period, high bits
0x018       ``TIMEOUT``         RW      65,536           31:0 eviction timeout, 1 to 2^32 - 1 cycles
0x01C       ``STATUS``          RO      0                0 ``FATAL``, 1 ``INJECT_BUSY``, 2 ``CMD_BUSY``,
                                                         3 ``REQUEST``, 4 ``LOG_EMPTY`` (reset 1)
0x020       ``IRQ_STATUS``      W1C     0                one bit per cause, section 8.3
0x024       ``IRQ_ENABLE``      RW      0                one bit per cause
0x028       ``FATAL``           W1C     0                0 ``FATAL``, the state of ``fatal_o``
0x030       ``TIME_LO``         RO      0                31:0 time base
0x034       ``TIME_HI``         RO      0                15:0 time base, high bits
0x100       counters            RO      0                ten counters, section 8.2
0x150       ``UNTRACKED``       RO      0                31:0 untracked reports
0x154       ``STALE_ACKS``      RO      0                31:0 acknowledges not taken
0x158       ``LOST_EVENTS``     RO      0                31:0 events dropped
0x200       ``FIRST_UE0``       RO      0                31 ``VALID``, 30 ``OVERFLOW``, 29 ``TAG_PORT``,
                                                         26:16 set, 15:12 way, 7:0 macro
0x204       ``FIRST_UE1``       RO      0                23:16 bit, 10:0 word
0x208       ``FIRST_CE0``       RO      0                as ``FIRST_UE0``
0x20C       ``FIRST_CE1``       RO      0                as ``FIRST_UE1``
0x210       ``FIRST_CLEAR``     WO      -                0 clear ``FIRST_UE``, 1 clear ``FIRST_CE``
0x300       ``LOG_STATUS``      RO      0                31 ``HEAD_VALID``, 6:0 ``COUNT``
0x304       ``LOG_HEAD0``       RO      0                31 ``VALID``, 20 ``UNCORRECTABLE``,
                                                         19:16 repeat count, 15:10 table index,
                                                         9:8 cause, 7:6 reason, 5 ``REPLACED``,
                                                         4 ``UNTRACKED``, 3 ``INJECTED``, 2 ``TAG_PORT``,
                                                         1:0 kind
0x308       ``LOG_HEAD1``       RO      0                26:16 set, 15:12 way, 7:0 macro
0x30C       ``LOG_HEAD2``       RO      0                23:16 bit, 10:0 word
0x310       ``LOG_HEAD3``       RO      0                31:0 stamp, low bits
0x314       ``LOG_HEAD4``       RO      0                15:0 stamp, high bits
0x318       ``LOG_POP``         WO      -                0 pop the oldest event
0x400       ``INJECT0``         RW      0                31 ``UNCORRECTABLE``, 30 ``TAG_PORT``,
                                                         26:16 set, 15:12 way, 7:0 macro
0x404       ``INJECT1``         RW      0                23:16 bit, 10:0 word; a write sends the report
0x500       ``CMD``             RW      0                26:16 set, 15:12 way, 1:0 operation
0x504       ``CMD_STATUS``      RO      0                0 ``BUSY``, 1 ``DONE``, 6:4 ``RESULT``,
                                                         13:8 table index
0x600       ``TABLE_INDEX``     RW      0                5:0 table entry shown in ``TABLE_DATA``
0x604       ``TABLE_DATA``      RO      -                31 ``VALID``, 30 ``OWED``, 29 ``OUTSTANDING``,
                                                         28 ``UNACKED``, 26:16 set, 15:12 way,
                                                         9:8 reason, zero for an empty entry
0x608       ``TRACK_INDEX``     RW      0                4:0 tracker entry shown in ``TRACK_DATA``
0x60C       ``TRACK_DATA``      RO      -                29:28 state, 26:16 set, 15:12 way, 3:0 count
==========  ==================  ======  ===============  ===================================================

The enumerated fields take the values below.

==================  ==========================================================
Field               Values
==================  ==========================================================
Event kind          0 error, 1 retirement, 2 refused retirement, 3 timeout
Reason              0 threshold, 1 uncorrectable, 2 software
Cause               0 none, 1 table full, 2 way cap
Tracker state       0 free, 1 counting, 2 pending, 3 parked
``RESULT``          0 ``OK``, 1 ``PRESENT``, 2 ``FULL``, 3 ``WAY_CAP``,
                    4 ``NOT_FOUND``
==================  ==========================================================

An event's table index is that of the entry written (``RETIRE``) or withdrawn
(``TIMEOUT``), and zero otherwise. Its cause is that of a ``REFUSED`` event
and zero otherwise. Its reason is that of the insert for ``RETIRE`` and
``REFUSED`` events and zero otherwise. For a ``RETIRE``, ``REFUSED`` or
``TIMEOUT`` event the set and way are the line's, the port is data, and the
macro, word, bit, repeat count and ``UNCORRECTABLE`` are zero.

8.2 Counters and 48-bit values
------------------------------

Counter ``i`` has its low word at ``0x100 + 8i`` and its high word at
``0x104 + 8i``. Counters 0 to 4 are the data port's ``CORRECTABLE``,
``UNCORRECTABLE``, ``MERGED``, ``PROCESSED`` and ``LOST``, and counters 5 to 9
the tag port's in the same order. A high word holds bits 47:32 in bits 15:0
and the counter's ``SATURATED`` bit in bit 31.

A read of a low word (a counter's or ``TIME_LO``) also captures the high word
of the same value in a snapshot register. A read of a high word returns the
snapshot when the last low-word read was of the same value, and the present
high word otherwise. The warm reset clears the snapshot.

8.3 Interrupts
--------------

``IRQ_STATUS`` has one sticky bit per cause, listed below. A bit is set at the
edge of its cause, except ``UNTRACKED``, which is set at the edge after the
update of the untracked report, and is cleared by a write of one at its
performing edge. A
cause at the edge of its clear wins. ``irq_o`` is high from the edge after
``IRQ_STATUS & IRQ_ENABLE`` becomes non-zero until the edge after it becomes
zero.

=====  =================  ==========================================================
Bit    Name               Cause
=====  =================  ==========================================================
0      ``EVENT``          an event written into the log
1      ``DATA_LOST``      a data report lost or displaced
2      ``TAG_LOST``       a tag report lost or displaced
3      ``REFUSED``        an insert refused
4      ``TIMEOUT``        an eviction request withdrawn at its timeout
5      ``LOG_DROP``       an event dropped
6      ``UNCORRECTABLE``  an uncorrectable report at a port
7      ``CMD_DONE``       a software command finished
8      ``STALE_ACK``      an acknowledge not taken
9      ``UNTRACKED``      a report untracked
10     ``SATURATED``      a port counter saturated
=====  =================  ==========================================================

8.4 Injection
-------------

A write of ``INJECT1`` sends the report held in ``INJECT0`` and ``INJECT1``
(with a repeat count of 1) to the tracker's pick as the third source, flagged
as injected, and sets ``STATUS.INJECT_BUSY`` until the tracker takes it. The
report sent is the one the registers held at that write, and ``INJECT0`` may
be written again while the injection waits. An
injection is not counted in the port counters and does not reach the
first-error registers or ``fatal_o``. Its ``TAG_PORT`` bit gives the port its
events show. An injection meets a port report only at the pick (section 5.1).

8.5 Commands
------------

``CMD`` holds the operation in bits 1:0 (0 insert, 1 insert with eviction,
2 remove), the set in bits 26:16 and the way in bits 15:12. A write of ``CMD``
starts the command: ``CMD_STATUS.BUSY`` is set and ``DONE`` cleared at the
performing edge. At the command's result edge ``BUSY`` clears, ``DONE`` is set,
``RESULT`` and the table index are written (the entry written, found or
removed, zero otherwise), and ``IRQ_STATUS.CMD_DONE`` is set. A software insert
has reason software.

8.6 Errors
----------

A transfer completes with ``PSLVERR`` and changes nothing in the cases below.

- An address that is not in the map.
- A write of a read-only register.
- A write whose ``pstrb_i`` is not ``4'hF``.
- A write whose field is zero to ``THRESHOLD`` or ``WAY_CAP`` (bits 3:0) or to
  ``TIMEOUT`` (bits 31:0), or of operation 3 to ``CMD``.
- A write of ``CMD`` while ``CMD_STATUS.BUSY`` is set, or of ``INJECT1`` while
  ``STATUS.INJECT_BUSY`` is set.

8.7 APB timing
--------------

The APB4 slave has one wait state. A transfer's setup phase is registered,
the access is performed at the edge that ends the first cycle of the access
phase (its performing edge), and ``pready_o``, ``prdata_o`` and ``pslverr_o``
come from registers in the second. A read returns the value in the cycle
before its performing edge, and a write takes effect at it.

9 Meeting rules
===============

The outcome wherever two requests meet on one resource at one edge is listed
below.

==========================================================  =========================================================
Case                                                        Outcome
==========================================================  =========================================================
A report and a leak tick on one tracker entry               both apply, the tick first (section 5.3)
A software command and a tracker candidate in one cycle     the candidate is taken first
Remove of an entry whose request is outstanding             the request falls at the remove's result edge, no
                                                            ``TIMEOUT`` event, a later acknowledge is stale
An acknowledge in the request's last cycle before timeout   taken, the request completes normally
An acknowledge in the cycle after a withdrawal              not taken, ``STALE_ACKS`` + 1
A pop at the edge an event is written                       both apply, the count is unchanged
A pop with the log full at an event's write edge            the event is dropped
A first-error clear at the edge of a report                 the report is taken into the cleared register
An injection at the edge of a port report                   both reach the pick, which takes them round robin
A ``THRESHOLD`` or ``WAY_CAP`` write with parked entries    every parked entry returns to counting at the write
``IRQ_STATUS`` clear at the edge of its cause               the bit stays set
``FATAL`` clear at the edge of a fatal report               ``fatal_o`` stays high
A report in the input register before ``W0``                counted, and added to ``LOST`` at ``W0``
==========================================================  =========================================================

10 Latencies
============

The fixed figures at an idle logger are listed below. The tests measure each
at the top.

==================================================  =================================
Path                                                Cycles
==================================================  =================================
Report at a port to the tracker update              6 (report in cycle 0, edge 6)
Candidate pending to insert taken                   1
Insert taken to table written (result edge)         3
Report at a port to ``retire_req_o``, threshold     11 (``retire_req_o`` high in cycle 11)
Lookup set to mask                                  2
Report rate of the tracker, sustained               1 a cycle, any mix of lines
==================================================  =================================

=========
Event log
=========

``bgw_el_log`` keeps the events of the tracker and the retire unit in a
64-entry RAM, in arrival order, and shows the oldest one in head registers.
It also holds the 48-bit time base that stamps the events, the
``LOST_EVENTS`` counter and the two first-error registers. Every register of
the unit runs on the power-on reset, so the log survives a warm reset. The
RAM sits behind the wrapper ``bgw_ram_1r1w``.

1 Ports
=======

The ports of the unit are listed below.

==========================  ====  ======================  =========================================
Port                        Dir   Type                    Description
==========================  ====  ======================  =========================================
``clk_i``                   in    1                       Core clock
``por_ni``                  in    1                       Power-on reset after its synchronizer
``track_event_valid_i``     in    1                       Tracker event presented
``track_event_i``           in    ``bgw_el_event_t``      Tracker event
``retire_event_valid_i``    in    1                       Retire unit event presented
``retire_event_i``          in    ``bgw_el_event_t``      Retire unit event
``data_in_valid_i``         in    1                       Data port input register valid
``data_in_report_i``        in    ``bgw_el_report_t``     Data port input register
``tag_in_valid_i``          in    1                       Tag port input register valid
``tag_in_report_i``         in    ``bgw_el_report_t``     Tag port input register
``first_clear_i``           in    2                       Pulse, clear ``FIRST_UE`` (bit 0) and
                                                          ``FIRST_CE`` (bit 1)
``first_ue_o``              out   ``bgw_el_first_t``      ``FIRST_UE``
``first_ce_o``              out   ``bgw_el_first_t``      ``FIRST_CE``
``pop_i``                   in    1                       Pulse, ``LOG_POP``
``head_valid_o``            out   1                       Head register valid
``head_o``                  out   ``bgw_el_log_entry_t``  Head register, zero when not valid
``count_o``                 out   7                       Events in the log, 0 to 64
``time_o``                  out   48                      Time base
``written_o``               out   1                       Pulse, an event is written at this edge
``dropped_o``               out   1                       Pulse, events are dropped at this edge
``lost_events_o``           out   32                      ``LOST_EVENTS``
==========================  ====  ======================  =========================================

2 Operation
===========

2.1 Time base
-------------

The time base is cleared by the power-on reset and counts every edge from
then on. It reads 0 in the first cycle after the reset is released. An event
is stamped with the time base of the cycle in which its unit presents it.

2.2 Staging queue
-----------------

Events enter a staging queue of 4 places, kept as a shift register with
entry 0 the oldest. The oldest staged event leaves at every edge, and is
written into the log or dropped. The events presented in the cycle then take
the free places, the tracker's event first, so an event presented in cycle
``c`` into an empty staging queue is written at edge ``c + 2``. An event
finds the staging queue full when no place is left after the oldest event
has left and the tracker's event of the same cycle has entered. It is then
dropped.

2.3 Log
-------

The log is a circular buffer with a write pointer, a read pointer and a
count of 0 to 64. At each edge the following applies:

1. The oldest staged event is written at the write pointer, unless the count
   is 64 in the cycle before the edge. In that case it is dropped, even when
   a pop is performed at the same edge.
2. A pop moves the read pointer on when the count is not zero. A pop of an
   empty log changes nothing.
3. The count follows both, so a pop and a write at one edge leave it
   unchanged.

``written_o`` pulses in the cycle that ends at a write edge. ``dropped_o``
pulses in the cycle that ends at an edge with one to three dropped events,
and ``LOST_EVENTS`` takes all of them, stopping at ``2^32 - 1``.

2.4 Head registers
------------------

The RAM is read at the read pointer in every cycle in which the count is not
zero, and the read data is loaded straight into the head registers. The head
therefore shows the log as it was two edges before. A pop clears
``head_valid_o`` and the head at its own edge and the next, which hides the
read of the popped event still in flight. The table below gives the steps for
a pop at edge ``P``.

=====  ============================================================
Edge   Step
=====  ============================================================
P      Read pointer and count updated, head cleared
P + 1  RAM read at the new read pointer, head cleared
P + 2  Head registers loaded, ``head_valid_o`` set if the log holds
       an event
=====  ============================================================

An event written into an empty log at edge ``w`` is read at ``w + 1`` and
shown from edge ``w + 2``. The head is zero while ``head_valid_o`` is low. The
read never meets a write of the same word, because that word is written only
when the log is empty, when no read is made, and a full log takes no write.
Words that were never written are masked, because the RAM has no reset.

2.5 First-error registers
-------------------------

``FIRST_UE`` and ``FIRST_CE`` are loaded at edge 2 from the input registers
of the two ports, before any merge or loss. Each is updated as follows:

1. A clear pulse empties the register, and the rest of this list then sees
   it empty.
2. An empty register takes the data port's report of its severity, and sets
   ``OVERFLOW`` when the tag port holds one too. It takes the tag port's
   report when only the tag port holds one.
3. A valid register keeps its report and sets ``OVERFLOW`` for any report of
   its severity.

3 RAM wrapper
=============

``bgw_ram_1r1w`` has one write port and one read port on one clock. The read
data of a read enabled in cycle ``n`` is shown in cycle ``n + 1``. Its ports
are listed below.

============  ====  =====  =====================================
Port          Dir   Width  Description
============  ====  =====  =====================================
``clk_i``     in    1      Clock of both ports
``we_i``      in    1      Write enable
``waddr_i``   in    AddrW  Write address
``wdata_i``   in    Width  Write data
``re_i``      in    1      Read enable
``raddr_i``   in    AddrW  Read address
``rdata_o``   out   Width  Read data
============  ====  =====  =====================================

Without ``BGW_RAM_MACRO``, and for arrays of 4,096 bits or less, the RAM is a
register array, and a read of the word written at the same edge returns its
old contents. Under ``BGW_RAM_MACRO`` an array of up to 64 words is built
from ASAP7 ``fakeregfile_64x64`` macros side by side, two for the log's
111-bit entry. The unused bits of the last macro are tied off, and its write
mask is tied to all ones. The register array holds its read data until the
next read, but the macro's read data is not defined after a cycle without a
read, so the log uses it only in the cycle after a read.

4 Assertions
============

The unit checks the properties below in simulation.

=================  ==========================================================
Assertion          Property
=================  ==========================================================
``a_count_range``  The count is at most 64
``a_stage_range``  The staging queue holds at most 4 events
``a_pointers``     The write pointer less the read pointer equals the count,
                   modulo 64
``a_head_valid``   ``head_valid_o`` is set exactly when the count was non-zero
                   two edges before and neither of the last two edges popped
=================  ==========================================================

5 Synthesis
===========

``make synth-errlog`` builds the logger with its units kept apart at the
1,667 ps core clock and the ASAP7 slow-corner libraries. The unit's figures
from that run are listed below.

=====================  ==============
Figure                 Value
=====================  ==============
Cells                  2,309
Registers              750
Area                   866.9 um2
Macros                 2 ``fakeregfile_64x64``, 458.6 um2 together
=====================  ==============

By the layout estimate of the same run the clock is met, and none of the
logger's four latest paths is in this unit. Its longest logic is the 48-bit
increment of the time base.

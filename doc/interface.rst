======================================
Bangweulu-BISR interface specification
======================================

Bangweulu-BISR tests and repairs the 136 SRAM macros of one last-level-cache
slice. This document specifies everything that is seen at the ports of
``bgw_top`` and ``bgw_collar`` and in the register map. A testbench can be
written from it without reading the RTL. The C header ``sw/bgw_regs.h`` holds
the same register offsets and fields and is the one source for software and
for the testbench.

1 Slice organization
====================

1.1 Macros and groups
---------------------

The slice holds 136 macros in 17 groups of eight. Macro ``m`` belongs to group
``m / 8`` and sits in slot ``m % 8``. The two macro types are listed below.

=================  ===========  ==========  ===========  ====  ====  ===========  =========
Type               Groups       Words       Bits (I/Os)  Rows  Mux   Spare rows   Spare I/Os
=================  ===========  ==========  ===========  ====  ====  ===========  =========
Data               0 to 15      1,024       144          256   4     4            4
Tag and state      16           2,048       72           512   4     4            4
=================  ===========  ==========  ===========  ====  ====  ===========  =========

A word address ``a`` splits into a physical row ``a >> 2`` and a mux select
``a & 3``. Bit ``i`` of a word belongs to I/O ``i`` and lies in physical column
``4 * i + mux``. Rows are reported as 9-bit fields and I/Os as 8-bit fields for
both types.

1.2 Slice wiring
----------------

``bgw_top`` holds every unit except the collars. Each macro has its own
``bgw_collar`` beside it. The slice broadcasts ``test_req_o`` to all 136
collars, and merges the seventeen fail reports of each slot with a bitwise OR
into ``fail_i[slot]``. A collar outside the group under test drives an all-zero
report, so the OR never mixes two macros. Every collar of a slice is built with
the same ``Depth`` and ``ReadLatMax`` parameters. The collars take the core
reset through a reset synchronizer of the slice, because ``bgw_top`` does not
export its own synchronized reset. That synchronizer must assert and release
at rising edges of ``clk_i`` as the core's does (section 3.2), for example a
``bgw_rst_sync_edge``. One that asserts asynchronously would move
``func_hold_o`` and the macro ports between edges.

2 Ports of bgw_top
==================

The ports of ``bgw_top`` are listed below. Every input is sampled on the rising
edge of its clock, and every output changes only after that edge.

=====================  ====  =====  ===========================================
Port                   Dir   Width  Description
=====================  ====  =====  ===========================================
``clk_i``              in    1      Core clock, 600 MHz
``rst_ni``             in    1      Core reset, active low, taken at clock edges
``psel_i``             in    1      APB select
``penable_i``          in    1      APB enable
``pwrite_i``           in    1      APB write
``paddr_i``            in    14     APB byte address
``pwdata_i``           in    32     APB write data
``pstrb_i``            in    4      APB write strobes
``pprot_i``            in    3      APB protection, ignored
``prdata_o``           out   32     APB read data
``pready_o``           out   1      APB ready
``pslverr_o``          out   1      APB error
``irq_o``              out   1      Interrupt, level, active high
``tck_i``              in    1      Test clock, 50 MHz
``trst_ni``            in    1      Test reset, active low, asynchronous assert
``tms_i``              in    1      Test mode select
``tdi_i``              in    1      Test data in
``tdo_o``              out   1      Test data out
``tdo_en_o``           out   1      Test data out enable
``boot_en_i``          in    1      Run the boot sequence when core reset ends
``bisr_done_o``        out   1      Boot sequence finished
``bisr_pass_o``        out   1      Boot sequence left no irreparable macro
``test_req_o``         out   24     Test request, section 4.1
``fail_i``             in    8x47   Fail report of each slot, section 4.2
``rep_sdi_o``          out   1      Repair chain serial data, shared
``rep_shift_o``        out   17     Repair chain shift enable, one per group
``rep_update_o``       out   17     Repair chain update strobe, one per group
``rep_sdo_i``          in    17     Repair chain serial return, one per group
``fuse_rd_req_o``      out   1      Fuse read request
``fuse_rd_addr_o``     out   7      Fuse read word address
``fuse_rd_ack_i``      in    1      Fuse read acknowledge, data valid
``fuse_rd_data_i``     in    32     Fuse read data
``fuse_pg_req_o``      out   1      Fuse program request
``fuse_pg_addr_o``     out   7      Fuse program word address
``fuse_pg_data_o``     out   32     Fuse bits to blow, ones are blown
``fuse_pg_ack_i``      in    1      Fuse program acknowledge
=====================  ====  =====  ===========================================

The parameter ``IdCode`` (32 bits, bit 0 set) is the value of the TAP's IDCODE
register and is set by the integrator.

Every APB output is driven from a register. The request is registered in the
setup phase, the access is performed in the first cycle of the access phase,
and the transfer completes in the next cycle with ``pready_o`` high. Every
transfer therefore has exactly one wait state, except a repair window read
(section 6.7) and a transfer that is open when the core reset ends (section
3.2). ``prdata_o`` then holds the value that the register had in the cycle the
access was performed. ``prdata_o`` is zero for a write, for an access with
``PSLVERR`` and in every cycle in which ``pready_o`` is low.

3 Clocks and resets
===================

3.1 Domains
-----------

All logic runs on ``clk_i`` except the TAP controller and its registers, which
run on ``tck_i``. The TAP reset is asserted asynchronously and the core reset
at a rising edge of ``clk_i`` (section 3.2). Each is released at the second
rising edge of its own clock after the pin rises, or the third when the rise
meets the setup time of the first. The two clocks are unrelated.

3.2 Core reset alone
--------------------

The core reset is taken at rising edges of ``clk_i`` only, both when it
asserts and when it ends, so that no output of ``bgw_top`` or of a collar
changes between two edges of ``clk_i``. It takes effect at edge ``r``, the
second rising edge of ``clk_i`` after ``rst_ni`` falls, or the third when the
fall meets the setup time of the first. ``clk_i`` must run, and ``rst_ni``
must stay low for at least three rising edges of ``clk_i`` after it falls. A
shorter low pulse may reset the core for fewer cycles or not at all.

Up to edge ``r`` the core goes on as without a reset, and edge ``r`` is a
normal edge of the core. Every core register is cleared just after it, so a
register that edge ``r`` sets returns to its reset value before the next
edge, and no later edge samples it set. An update strobe whose cycle ends at
edge ``r`` or earlier is therefore given whole, and the macros of its group
take the new image. A strobe that edge ``r`` would raise is cleared at once,
and the macros keep the old image. Either way every macro of a group holds the
same image. The other outputs (``test_req_o``, the chain outputs and the fuse
requests with their addresses and data) likewise keep their values up to edge
``r`` and take their reset values just after it, so a fuse request still open
at edge ``r`` is dropped before its acknowledge. The collars release the functional port
just after edge ``r`` of the slice's synchronizer, which can differ from the
core's by one edge when the fall meets the setup time.

The reset ends any session and command and returns every core register to
its reset value. The repair image loses its valid flag, and every group's
repair chain is marked out of step. The macros keep their active repair
state, because the update strobe is never pulsed by a reset. From the cycle
after edge ``r`` until the reset ends ``pready_o`` is low, so no APB transfer
completes, and no fuse or chain request is issued. A transfer can still
complete up to edge ``r``, so an APB master that is reset by the same pin may
drop a completion, and what that transfer wrote returns to its reset value
with the reset.

A TAP register access that is pending during a core reset waits for the reset
to end and then completes with the error status, 64 core cycles after the
reset ends. It is not performed. An access whose request is raised at or
before the release of ``rst_ni`` completes with an error, and one raised six
or more core cycles after the release is performed normally. In between,
either outcome can occur, and the TAP and the core always agree on it.

The first APB access after a core reset completes normally. A transfer that
is open when the reset ends is registered in the first cycle after it,
performed in the second, even when it was already performed before the reset,
and completes in the third. With ``boot_en_i`` high at the release of the core
reset, the block is busy from the first cycle, so a write to a protected
register whose setup or access phase falls in that cycle completes with
``PSLVERR`` (section 6.3).

3.3 TAP reset alone
-------------------

A TAP reset (``trst_ni`` low, or five TCK cycles with ``tms_i`` high) returns
the TAP controller to Test-Logic-Reset and the instruction register to IDCODE.
The core keeps running. An access is handed to the core at the first rising
edge of ``clk_i`` after the TCK edge that issues it (section 8.3). A TAP reset
asserted before that core edge withdraws the access, which is not performed.
An access already handed to the core completes there and its response is
dropped. A TAP reset inside the setup window of that core edge gives either
outcome, and Capture-DR after the reset loads zero data and no error either
way, so the tester reads the register again to learn which. The
register-access data register reads ``done = 0`` while the core's
acknowledge of that access is still high. An
access issued after a TAP reset while the core is still performing the older
one is performed after it.

4 Test path
===========

4.1 Test request
----------------

The March engine drives ``test_req_o`` from a register. Its fields, from the
most significant bit down, are given below.

======  =====  ============  ====================================================
Bits    Width  Field         Meaning
======  =====  ============  ====================================================
23      1      ``active``    A session on ``group`` is in progress
22:18   5      ``group``     Group under test
17      1      ``valid``     An operation is issued in this cycle
16      1      ``write``     1 write, 0 read
15:5    11     ``addr``      Word address
4:3     2      ``bg``        Background: 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
2       1      ``inverse``   Data polarity of the operation
1       1      ``eos``       End-of-session marker
0       1      ``abort``     The marker closes an aborted session
======  =====  ============  ====================================================

The data bit of word ``a`` (row ``r``, mux ``c``) under background ``bg`` is
``0`` for solid, ``r[0] ^ c[0]`` for checkerboard, ``r[0]`` for row stripe and
``c[0]`` for column stripe. It is inverted when ``inverse`` is set and is
applied to every bit of the word. A write stores that word and a read expects
it.

The marker is set on the session's last operation. An abort instead produces
one request with ``valid = 0``, ``eos = 1`` and ``abort = 1`` in the cycle after
the abort command is taken. ``active`` is high from the first operation of a
session up to and including the cycle that carries its marker. When the
fields other than ``active`` and ``group`` are not in use they are zero.

4.2 Fail report
---------------

A slot's fail report, from the most significant bit down, is given below.

======  =====  ============  ====================================================
Bits    Width  Field         Meaning
======  =====  ============  ====================================================
46      1      ``valid``     The compared word had at least one failing bit
45:37   9      ``row``       Physical row of the failing word
36:34   3      ``count``     Number of failing I/Os, saturating at 5
33:2    32     ``io``        First four failing I/Os, ascending, 8 bits each,
                             the lowest in bits 9:2, unused entries zero
1       1      ``eos``       Returned marker
0       1      ``abort``     Returned abort flag
======  =====  ============  ====================================================

A report appears on ``fail_i`` exactly ``L`` cycles after the operation that
caused it appeared on ``test_req_o``, and the marker returns the same ``L``
cycles after the request that carried it. ``L`` is fixed for a slice.

.. math::

   L = 2 \cdot Depth + ReadLatMax + 3

``Depth`` (1 to 3) is the number of register stages between the engine and a
collar, applied both ways. ``ReadLatMax`` is the longest macro read latency in
the slice, so every collar pads its own latency to it. The constant 3 is the
collar's compare and reduction pipeline. Writes never produce a report. A
report with ``valid = 1`` on the marker's cycle belongs to the session's last
operation. When ``valid = 0`` the fields ``row``, ``count`` and ``io`` are zero,
while ``eos`` and ``abort`` are carried in any case.

4.3 Collar ports
----------------

``bgw_collar`` has the parameters ``Group``, ``Words``, ``Bits``, ``Depth``,
``ReadLat`` and ``ReadLatMax``. Its ports are listed below.

=================  ====  ========  ============================================
Port               Dir   Width     Description
=================  ====  ========  ============================================
``clk_i``          in    1         Core clock
``rst_ni``         in    1         Core reset, synchronized
``test_req_i``     in    24        Broadcast test request
``fail_o``         out   47        Fail report, zero unless this group is tested
``func_ce_i``      in    1         Functional chip enable
``func_we_i``      in    1         Functional write enable
``func_addr_i``    in    log2(W)   Functional word address
``func_wdata_i``   in    Bits      Functional write data
``func_rdata_o``   out   Bits      Functional read data
``func_hold_o``    out   1         Functional access refused, group under test
``mem_ce_o``       out   1         Macro chip enable
``mem_we_o``       out   1         Macro write enable
``mem_addr_o``     out   log2(W)   Macro word address
``mem_wdata_o``    out   Bits      Macro write data
``mem_rdata_i``    in    Bits      Macro read data, ``ReadLat`` cycles after a read
=================  ====  ========  ============================================

``func_hold_o`` is high in cycle ``t + 1`` when ``test_req_i`` is active for
the collar's group in cycle ``t``, or when a marker of that group taken at or
before ``t`` has not yet appeared on ``fail_o``. While it is high, functional
accesses are dropped and ``func_rdata_o`` shows the macro's read data, test
reads included. While it is low, the functional port passes through
unchanged. ``ReadLat`` must lie between 1 and ``ReadLatMax``.

5 Sessions
==========

5.1 Operation stream
--------------------

A session tests one group over its full depth ``N`` (1,024 words for groups 0
to 15, 2,048 for group 16). For every background set in ``BG_MASK``, in
ascending bit order, and for every element from 0 to ``PROG_LEN``, the engine
visits every word in the element's address order and issues the element's
operations 0 to ``last_op`` at each word. Exactly one operation is issued in
every cycle from the session's first operation to its last, across element,
direction, background and session boundaries.

The address orders are defined for the up direction below. The down direction
issues the same sequence reversed.

==============  ===============================================================
Order           Sequence of word addresses for index ``i`` from 0 to N-1
==============  ===============================================================
Column fast     ``i``
Row fast        ``(i mod R) * 4 + i / R``, with ``R = N / 4`` rows
Complement      ``i / 2`` for even ``i``, ``(N - 1) - i / 2`` for odd ``i``
==============  ===============================================================

Order code 3 is reserved and behaves as column fast. With ``BG_MASK = 0`` a
session has no operation, and its only request is its marker (``active = 1``,
``valid = 0``, ``eos = 1``).

When the engine is idle, a session's first operation is on ``test_req_o`` in
the cycle after the scheduler starts it. A session started while another runs
begins in the cycle after the running session's last operation, so consecutive
groups of a run whose chains are in step follow each other with no idle cycle.
The abort marker is on ``test_req_o`` two cycles after the cycle in which the
``ABORT`` write is performed, which is the cycle after the write completes.

5.2 Session length
------------------

The number of operations of a session is
``ops = |BG_MASK| * sum over elements of (last_op + 1) * N``. The ``CYCLES``
register holds the last session's length, counted from the cycle in which its
first operation is on ``test_req_o`` up to and including the cycle in which its
marker is on ``fail_i``.
A session without operations is counted from the cycle after its marker is on
``test_req_o``, so it gives ``CYCLES = L`` whatever ran before it.

.. math::

   CYCLES = ops + L

For March C- on a data group with the solid background this is
``10 * 1,024 + L``. An aborted session does not update ``CYCLES``.

5.3 Reset program
-----------------

The element registers reset to March C- with the solid background and
``PROG_LEN = 5``.

=======  =========  ======  ===================
Element  Direction  Order   Operations
=======  =========  ======  ===================
0        up         column  w0
1        up         column  r0, w1
2        up         column  r1, w0
3        down       column  r0, w1
4        down       column  r1, w0
5        up         column  r0
=======  =========  ======  ===================

5.4 Collection
--------------

Each slot stores the faults of its macro's session in eight parent entries and
24 child entries, judged against the free spare rows ``ar`` and spare I/Os
``ac`` of that macro. A report is handled by the rules below.

- A report on a committed must-repair row is dropped, and its I/Os on committed
  must-repair I/Os are dropped. Faults already stored are dropped.
- A report whose count is above ``ac``, or saturated at 5, commits its row.
  The count is taken as delivered, including I/Os on committed lines and
  faults already stored.
- Otherwise a row with more stored and new faults than ``ac`` is committed,
  and so is an I/O with more stored and new faults than ``ar``. Line counts
  include every stored parent fault and child, also on committed lines. A row
  or I/O is committed only by a report that adds a new fault on it, and a
  report whose row is committed by the count rule has no I/O judged.
- A commit frees every child on the committed line. A committed line with no
  parent on it takes a new line-only parent entry, which holds no fault and
  counts in no line count.
- A report whose row is committed stores none of its faults. Otherwise its
  new faults off the committed I/Os are placed one at a time by ascending I/O.
  A fault on a parent's row becomes that parent's row child, else one on a
  parent's I/O becomes an I/O child, else it becomes a parent.
- The steps of a report are taken in the order row commit, I/O commits by
  ascending I/O, then placements, and within a commit the number of committed
  lines is checked before an entry is taken. The first step that commits more
  rows than ``ar`` or more I/Os than ``ac``, or that finds no free entry, makes
  the macro irreparable early with that cause. The report stores nothing more,
  and later reports of the session are ignored.

5.5 Analysis outcome
--------------------

Each macro's faults are collected during its session and analyzed once its
marker has returned. The outcome is decided in the order below.

#. An early irreparable macro gives ``IRR_MUST``, ``IRR_PARENT`` or
   ``IRR_CHILD`` by its cause (section 5.4).
#. A session that stored no fault gives ``NO_FAULT``.
#. Otherwise the search decides between ``REPAIRED`` and ``IRR_SEARCH``.

A repaired result uses the fewest spares that cover every stored fault. The
search numbers the stored faults with the parent entries first and the children
after them, and always branches on the first uncovered fault ``f``. With ``nr``
and ``ni`` the uncovered faults on the row and the I/O of ``f``, and ``R`` and
``C`` the spare rows and I/Os still free, the row is forced when ``nr > C`` and
the I/O is forced when ``ni > R``. The row branch exists when ``R > 0`` and the
I/O is not forced unless the row is forced too. The I/O branch exists when
``C > 0`` and the row is not forced. The row branch is tried first when
``nr >= ni``. Among the allocations with the fewest spares, the analyzer
returns the one that a sequential depth-first walk of this tree reaches first.
Which of several minimum allocations is returned therefore depends on the order
of the stored entries, so a testbench checks the count and the coverage of a
result, not its choice.

The search runs for at most a fixed number of cycles, its cap, which the
block sets above the longest search tree of a bank, so no bank reaches it. A
search stopped at the cap reports the best allocation found so far as
``REPAIRED``. That allocation covers every stored fault within the free spares
but can use more than the fewest spares. When the search has found none yet,
the outcome is ``IRR_SEARCH`` with no line enabled. The analyzer result of a
capped search has its ``finished`` flag clear, and every other result has it
set.

The analysis of a group ends at most 160 cycles after the last compare of its
session at collar depth 3.

6 Registers
===========

6.1 Register map
----------------

The registers are 32 bits wide and are reached from APB and from the TAP's
register-access instruction at the same addresses.

==========  ==============  ======  ===========  =======================================
Offset      Name            Access  Reset        Description
==========  ==============  ======  ===========  =======================================
0x0000      ``ID``          RO      0x42475701   Block identification
0x0004      ``CTRL``        RW      0x00000001   Bit 0 ``REPAIR_EN``: a run applies repairs
0x0008      ``CMD``         WO      0            Command, reads as zero
0x000C      ``STATUS``      RO      see 6.2      Busy, done, pass and state flags
0x0010      ``ERROR``       RO      0            Last error code and fuse entry index
0x0014      ``GROUP_MASK``  RW      0x0001FFFF   Groups to run, bit per group
0x0018      ``BG_MASK``     RW      0x00000001   Backgrounds to run, bit per background
0x001C      ``PROG_LEN``    RW      0x00000005   Index of the last element, bits 3:0
0x0020      ``CYCLES``      RO      0            Length of the last complete session
0x0024      ``IRQ_STATUS``  RW1C    0            Interrupt causes
0x0028      ``IRQ_ENABLE``  RW      0            Interrupt enables
0x002C      ``SUMMARY``     RO      0            Outcome of the last run
0x0100      ``ELEM[16]``    RW      see 5.3      Element descriptors, 4 bytes apart
0x2000      ``WIN``         RO      0            Repair window, 32 bytes per macro
==========  ==============  ======  ===========  =======================================

6.2 Fields
----------

The fields of each register are given below. Bits not listed read as zero and
ignore writes.

=================  ======  ==================================================
Register           Bits    Field
=================  ======  ==================================================
``STATUS``         0       ``BUSY``: a command, the boot sequence or an abort is in progress
``STATUS``         1       ``DONE``: the last command finished, cleared when a command starts
``STATUS``         2       ``PASS``: the last run left no irreparable macro
``STATUS``         3       ``IMAGE_VALID``: the repair image holds a completed fuse load
``STATUS``         4       ``ERROR``: the last command ended with an error
``STATUS``         5       ``BOOT_DONE``: the boot sequence has finished
``STATUS``         6       ``ABORTED``: the last command was aborted
``STATUS``         12:8    ``GROUP``: group of the current or last session
``ERROR``          3:0     ``CODE``, section 6.5
``ERROR``          15:8    ``ENTRY``: index of the first bad fuse entry
``IRQ_STATUS``     0       ``DONE``: a command or the boot sequence finished
``IRQ_STATUS``     1       ``ERROR``: a command ended with an error
``IRQ_STATUS``     2       ``IRREPARABLE``: a run left an irreparable macro
``SUMMARY``        0       ``FAULT``: a fault was found in the last run
``SUMMARY``        1       ``REPAIRED``: spares were applied in the last run
``SUMMARY``        2       ``IRREPARABLE``: some macro is irreparable
``SUMMARY``        15:8    ``RETESTS``: retest sessions run, saturating at 255
``ELEM``           0       ``DIR``: 0 up, 1 down
``ELEM``           2:1     ``ORDER``: 0 row fast, 1 column fast, 2 complement
``ELEM``           5:3     ``LAST_OP``: number of operations minus one
``ELEM``           23:8    ``OPS``: operation ``k`` in bits ``9+2k:8+2k``,
                           bit 0 write, bit 1 inverse data
=================  ======  ==================================================

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. Each
``IRQ_STATUS`` bit is set by its event and cleared by writing a one to it. An
event and a clearing write in the same cycle leave the bit set.

6.3 Commands
------------

A command is started by writing its code to ``CMD``. The codes are listed
below.

====  ================  ==========================================================
Code  Command           Action
====  ================  ==========================================================
1     ``RUN``           Test every group of ``GROUP_MASK`` in ascending order
2     ``FUSE_LOAD``     Clear the repair image, load the fuses, shift every chain
3     ``FUSE_PROGRAM``  Append every enabled, unfused slot to the fuse store
4     ``ABORT``         Stop the current command
====  ================  ==========================================================

The access rules are the following.

- While ``BUSY`` is set, a write of any code other than ``ABORT`` to ``CMD``,
  and any write to ``CTRL``, ``GROUP_MASK``, ``BG_MASK``, ``PROG_LEN`` or
  ``ELEM``, completes with ``PSLVERR`` and changes nothing.
- A write of a code other than 1 to 4 completes with ``PSLVERR`` and changes
  nothing.
- ``RUN`` and ``FUSE_PROGRAM`` while ``IMAGE_VALID`` is clear complete with
  ``PSLVERR``, start nothing, and set ``ERROR.CODE`` to ``IMAGE_VALID``,
  ``STATUS.ERROR`` and ``IRQ_STATUS.ERROR``.
- ``ABORT`` while idle completes normally and has no effect.
- A write to ``ID``, ``STATUS``, ``ERROR``, ``CYCLES``, ``SUMMARY`` or ``WIN``,
  an access to an unmapped offset (an offset whose bits 1:0 are not zero is
  unmapped) and a write with ``pstrb_i`` other than ``0xF`` complete with
  ``PSLVERR`` and change nothing. ``CMD`` compares the whole written word with
  the codes.

An accepted ``RUN``, ``FUSE_LOAD`` or ``FUSE_PROGRAM`` clears ``DONE``,
``ABORTED``, ``ERROR`` and ``STATUS.ERROR``, and ``RUN`` also clears ``PASS``
and ``SUMMARY``. ``ABORT`` clears nothing. ``STATUS.ERROR`` is set while
``ERROR.CODE`` is not ``NONE``, and ``ERROR`` keeps the first error of a
command. ``IRQ_STATUS.ERROR`` is set when a command ends with an error or is
refused for ``IMAGE_VALID``. ``IRQ_STATUS.IRREPARABLE`` is set at the end of a
run, aborted or not, that left an irreparable macro. ``CTRL.REPAIR_EN`` is
sampled when ``RUN`` is accepted. ``GROUP_MASK = 0`` finishes at once with
``DONE`` and ``PASS``. ``ELEM`` 6 to 15 reset to zero.

``BUSY`` is set in the cycle after an accepted command, in the same cycle as
the fields that the command clears, and stays set until the command, its
retests, chain shifts and fuse accesses have finished. It then clears, and
``DONE`` and ``IRQ_STATUS.DONE`` are set in the same cycle.

6.4 Run
-------

For each group of the run the scheduler writes the free spares of the group's
macros into collection, shifts the group's repair chain if it is out of step,
and starts the session. Sessions of consecutive groups follow each other with
no idle cycle between the last operation of one and the first of the next,
whenever the next group's preparation has finished in time. When a group's
analysis results are in, each macro's outcome is written into the repair
image. With ``CTRL.REPAIR_EN`` set, new spares are placed into the next free
slots of their kind, the group's chain is shifted and updated, and the group is
retested. Queued retests run in ascending group order ahead of every group of
the mask that has not been prepared yet. A group already prepared to follow
the current session back to back runs first. A retest uses only the spares
still free, and a retest that finds new faults is analyzed and repaired again.
A merge that ends with an error queues no retest, and the run goes on. With
``REPAIR_EN`` clear, outcomes are recorded and nothing is applied.
``SUMMARY.RETESTS`` counts the retest sessions started. ``STATUS.GROUP`` takes
a session's group at its first operation, so a session without operations
(``BG_MASK = 0``) leaves it unchanged.

The outcome codes kept per macro are listed below.

====  ===============  ========================================================
Code  Name             Meaning
====  ===============  ========================================================
0     ``NOT_RUN``      Not tested since the last fuse load
1     ``NO_FAULT``     No fault found
2     ``REPAIRED``     Faults found and covered by the spares
3     ``IRR_PARENT``   Irreparable, parent storage overflow
4     ``IRR_CHILD``    Irreparable, child storage overflow
5     ``IRR_MUST``     Irreparable, must-repair lines exceed the spares
6     ``IRR_SEARCH``   Irreparable, the search found no allocation
7     ``ABORTED``      The session was aborted
====  ===============  ========================================================

The outcome kept for a macro is that of its last session, so a macro that was
repaired and then retested clean shows ``NO_FAULT`` with its new slots
enabled. ``STATUS.PASS`` and ``bisr_pass_o`` are set when no macro of the run
ended irreparable and no preparation of the run failed (section 7.2).

6.5 Error codes
---------------

The codes of ``ERROR.CODE`` are listed below. ``ERROR`` is cleared when a
command is accepted.

====  ================  ========================================================
Code  Name              Cause
====  ================  ========================================================
0     ``NONE``          No error
1     ``BUSY``          Reserved, a refused command leaves ``ERROR`` unchanged
2     ``IMAGE_VALID``   Run or programming while the image is not valid
3     ``FUSE_ENTRY``    Bad fuse entry, index in ``ERROR.ENTRY``
4     ``FUSE_FULL``     Fuse store full during programming
5     ``FUSE_VERIFY``   Second read-back mismatch during programming
6     ``CHAIN``         Repair chain returned other bits than were shifted in
7     ``BAD_COMMAND``   Reserved
====  ================  ========================================================

6.6 Abort
---------

``ABORT`` stops the running session at once unless it is a retest. The engine
sends the marker with the abort flag, every collection unit discards the bank
it closes, and ``BUSY`` stays set until the eight markers have returned and any
chain shift or fuse access in progress has finished. The macros of the aborted
group get the outcome ``ABORTED``. A session whose own marker was on
``test_req_o`` before the abort marker is complete, even when its marker
returns after the abort. It is analyzed and its outcomes are recorded. With
``CTRL.REPAIR_EN`` set, its new spares are applied when its eight markers were
on ``fail_i`` in cycle ``a - 3`` or earlier, where ``a`` is the cycle in which
the ``ABORT`` write is performed, whatever else the block is doing. Every other
session of the run gets no spares, so its macros show their outcome with no new
slot enabled. Only analyzed sessions count in ``SUMMARY``. A session closed by
an abort marker has its bank discarded and sets none of ``FAULT``,
``REPAIRED`` and ``IRREPARABLE``.

An ``ABORT`` never stops a retest. A retest that is running when the ``ABORT``
is performed runs to its last operation and sends its own marker. It is
analyzed and its outcomes are recorded, but its markers are on ``fail_i``
after cycle ``a - 3``, so it gets no new spares and queues no further retest.

A session that was prepared but had not reached the engine is started once the
engine is free and every abort marker sent so far has returned. A retest then
runs in full, and it counts once in ``SUMMARY.RETESTS`` even when the abort
took it off the engine before its first operation. Any other such session is
aborted in the cycle it starts. It issues no operation, and its only request
is an abort marker for its group, which closes its collection bank, so its
group also gets ``ABORTED``. Because it has no first operation,
``STATUS.GROUP`` and ``CYCLES`` keep their values. When such a session waits
in the engine behind a running retest, its abort marker is on ``test_req_o``
in the cycle after the retest's last operation.

Every soft repair is retested, also in an aborted run. A group whose new spares
were applied as above, and a group whose retest was queued before the abort
but not yet prepared, is retested once every abort marker has returned and
before ``BUSY`` clears, in ascending group order. Such a retest is a session
like any other. It updates ``STATUS.GROUP``, ``CYCLES`` and
``SUMMARY.RETESTS``, and its outcomes are recorded, but it gets no new spares
and queues no further retest.

Once an ``ABORT`` has been performed, every further ``ABORT`` until ``BUSY``
clears has no effect. This holds while the abort marker is on its way, after
it has returned and before the retests start, and while the retests are
prepared or run.

``STATUS.ABORTED`` is set, and ``PASS`` stays clear, also when no abort
marker was needed because the ``ABORT`` came while a retest ran and nothing
else was prepared. An abort during ``FUSE_LOAD`` or ``FUSE_PROGRAM`` takes
effect when that command has run to its end. An abort during the boot sequence
ends it with ``bisr_done_o`` set, ``bisr_pass_o`` clear, and ``BOOT_DONE`` and
``ABORTED`` set.

6.7 Repair window
-----------------

Word ``k`` of macro ``m`` is at ``0x2000 + 32 * m + 4 * k``. Words 0 to 3 are
row slots 0 to 3 and words 4 to 7 are I/O slots 0 to 3. Each word holds the
slot's address in bits 8:0, its enable in bit 16, its fused flag in bit 17 and
the macro's outcome code in bits 26:24. Macro numbers above 135 are unmapped.
A window read waits while the repair unit holds the image, and completes within
32 cycles of its access phase.

6.8 Meeting requests
--------------------

An APB access and a TAP access that reach the register file in the same cycle
are served APB first and TAP in the next cycle, each with its own response, so
a TAP write to the same register lands last. A TAP access is performed in a
cycle in which no APB access is performed. The window is addressed by macro
number, so the two ports share no index state.

6.9 Boot sequence
-----------------

When ``boot_en_i`` is high in the first cycle after the synchronized core reset
has been released, the block is busy from that cycle. It runs ``FUSE_LOAD``, then ``RUN`` over all 17 groups
with repair enabled and the reset program, whatever ``CTRL`` and the masks hold.
It then sets ``bisr_done_o``, sets ``bisr_pass_o`` to ``STATUS.PASS``, and sets
``STATUS.BOOT_DONE`` and ``IRQ_STATUS.DONE``. ``bisr_done_o`` and
``bisr_pass_o`` hold until the next core reset. Without ``boot_en_i`` both stay
low.

Unlike an accepted ``RUN``, the run of the boot sequence clears nothing, so
``ERROR`` keeps the first error of the whole sequence, that of its fuse load
included. A sequence that ends with an error sets ``IRQ_STATUS.ERROR`` with
``IRQ_STATUS.DONE``, as a command does.

7 Repair delivery
=================

7.1 Repair register
-------------------

Each macro has a 76-bit repair register. Row slot ``k`` occupies bits
``10k+9:10k``, with the enable in bit ``10k+9`` and the row in ``10k+8:10k``.
I/O slot ``k`` occupies bits ``40+9k+8:40+9k``, with the enable in bit
``40+9k+8`` and the I/O in ``40+9k+7:40+9k``. Slot ``k`` always selects spare
``k``. When two enabled slots of one kind hold the same address, the higher
slot wins.

7.2 Chain protocol
------------------

The registers of a group form a chain of 608 bits: ``rep_sdi_o`` enters slot
7, slot 7 feeds slot 6, and slot 0 drives ``rep_sdo_i[group]``. In every cycle
with ``rep_shift_o[g]`` high, every macro of group ``g`` shifts its register
one place towards bit 0, taking bit 75 from its input, and the chain's last
bit is presented on ``rep_sdo_i[g]`` in the same cycle. A pulse on
``rep_update_o[g]`` copies every shift register of the group into its active
repair state. Shifting alone never changes the active state.

A chain update shifts the group's 608 bits twice, slot 0 bit 0 first and slot
7 bit 75 last. The bits returned during the second pass must equal those
shifted in during the first, or the update ends with error ``CHAIN`` and no
update strobe. Otherwise ``rep_update_o[g]`` pulses once after the second pass.
A ``CHAIN`` error in a merge ends no command and queues no retest, and the
group's chain stays out of step (section 6.4). In a fuse load a ``CHAIN``
error ends the command at once, and every chain not yet updated
stays out of step, so the next preparation of its group shifts it again. A
preparation whose chain update fails starts no session.

Such a preparation writes no free spares into collection, so no bank is opened
and nothing of its group is analyzed or merged. The macros of the group keep
their outcome codes, and the group's chain stays out of step. The run goes on
with the next group of the mask or the next queued retest as if the group had
not been in the mask, and a session already running is analyzed and merged as
usual. The run then ends normally with the error, and ``STATUS.PASS`` (and
``bisr_pass_o`` after a boot) stays clear because a group of the run was not
tested.

7.3 Fuse array interface
------------------------

The fuse store holds 128 words of 32 bits. A read holds ``fuse_rd_req_o`` and
``fuse_rd_addr_o`` until ``fuse_rd_ack_i`` is high for one cycle with the word
on ``fuse_rd_data_i``. A program request holds ``fuse_pg_req_o``,
``fuse_pg_addr_o`` and ``fuse_pg_data_o`` until ``fuse_pg_ack_i`` is high for
one cycle. Programming sets to one every bit that is one in ``fuse_pg_data_o``
and never clears a bit. At most one request of either kind is outstanding.

7.4 Fuse entries
----------------

Entry ``j`` (0 to 203) occupies fuse bits ``20j+19:20j``, where fuse bit ``b``
is bit ``b % 32`` of word ``b / 32``. Its fields are given below.

=====  ==============================================================
Bits   Field
=====  ==============================================================
1:0    Kind: 0 empty, 1 row, 2 I/O, 3 invalid
9:2    Macro number
18:10  Row or I/O address
19     Parity, set so that a non-empty entry holds an odd number of ones
=====  ==============================================================

An entry is good when its kind is 1 or 2, its parity is odd, its macro is at
most 135, its address is below the macro's row or I/O count, and the macro has
a free slot of that kind. An all-zero entry is empty and is skipped. Every
other entry is bad.

7.5 Fuse load
-------------

``FUSE_LOAD`` clears every slot, fused flag and outcome in the image and marks
every chain out of step. It then reads all 204 entries in order, and places
each good entry into the next free slot of its kind with its fused flag set.
Each bad entry is skipped, and the first one's index is reported in
``ERROR.ENTRY`` with code ``FUSE_ENTRY``. The image then becomes valid and
every chain is shifted and updated. A blank store loads as an empty, valid
image. ``IMAGE_VALID`` clears when ``FUSE_LOAD`` is accepted, and every window
word reads as zero while it is clear. A ``CHAIN`` error during the load
replaces ``FUSE_ENTRY`` in ``ERROR.CODE``, and ``ERROR.ENTRY`` keeps the first
bad index.

7.6 Fuse programming
--------------------

``FUSE_PROGRAM`` appends one entry for each enabled, unfused slot, macro by
macro from 0 to 135 and within a macro row slots 0 to 3 then I/O slots 0 to 3.
The first entry appended is the one after the last non-empty entry. An entry is
written in two steps. First every bit of the entry except its kind bits is
programmed, one request per fuse word that the entry touches, and read back.
Then the kind bits are programmed in one final request and read back. The slot's
fused flag is set only when every bit of the entry reads as written. A
mismatch in either step programs every bit of the entry at once, making it
kind 3 and bad, so an entry whose body mismatched gets no kind step of its
own. The slot is then retried once in the next entry. A second mismatch or a
full store stops programming with the error ``FUSE_VERIFY`` or ``FUSE_FULL``
and leaves the remaining slots unfused.

The body is programmed with one request per fuse word the entry touches, in
ascending word order, and every programmed word is read back before the next
entry starts. The append point advances by one entry for every entry written,
blown ones included, and ``FUSE_FULL`` is reported when a slot or its retry
would need entry 204. A fuse request is low for at least one cycle after each
acknowledge.

8 Test access port
==================

8.1 Controller
--------------

The TAP follows IEEE 1149.1: all sixteen controller states, ``tms_i`` and
``tdi_i`` sampled on the rising edge of ``tck_i``, ``tdo_o`` changed on the
falling edge, and ``tdo_en_o`` high only in Shift-IR and Shift-DR. The
instruction register is 4 bits long and captures ``0101``. The block has no
boundary-scan register.

8.2 Instructions
----------------

The instructions are listed below. Every other code selects BYPASS.

======  ==============  ======  ===============================================
Code    Name            Length  Data register
======  ==============  ======  ===============================================
0001    ``IDCODE``      32      ``IdCode``, selected after a TAP reset
1000    ``REG_ACCESS``  48      Register access, section 8.3
1001    ``STATUS``      8       Core status, section 8.4
1111    ``BYPASS``      1       Captures 0
======  ==============  ======  ===============================================

8.3 Register access
-------------------

The 48-bit register-access data register is shifted least significant bit
first. Its shifted-in fields are ``wdata`` in bits 31:0, ``addr`` in bits
45:32, ``write`` in bit 46 and ``issue`` in bit 47. Capture-DR loads the
result of the last completed access: its read data in bits 31:0, ``done`` in
bit 32 and ``err`` in bit 33, with zeros above.

``done`` reads 1 when no access is outstanding. A new access is issued on the
rising edge of ``tck_i`` that leaves Update-DR, and only if ``issue`` is set and
the same scan's Capture-DR saw ``done = 1``. Otherwise the update is ignored and the earlier result is kept.
An issued access clears ``done`` until the core's acknowledge has been
synchronized back, and its outcome is decided in the core domain alone. A TAP
reset clears the kept read data and ``err`` to 0, so Capture-DR loads zeros in
these fields until an access completes after the reset.

8.4 Status register
-------------------

The 8-bit status data register captures the status word listed below.

===  ===============  ===========================
Bit  Field            Source
===  ===============  ===========================
0    ``BUSY``         ``STATUS.BUSY``
1    ``DONE``         ``STATUS.DONE``
2    ``PASS``         ``STATUS.PASS``
3    ``IMAGE_VALID``  ``STATUS.IMAGE_VALID``
4    ``ERROR``        ``STATUS.ERROR``
5    ``BOOT_DONE``    ``STATUS.BOOT_DONE``
6    ``bisr_done_o``  Port level
7    ``bisr_pass_o``  Port level
===  ===============  ===========================

The word crosses to the test clock whole. Every capture shows a word that the
core held in one cycle, so bits that change at one core edge are always seen
together, such as ``BUSY``, ``DONE`` and ``PASS`` at the end of a command. The
core samples its status again only after the test clock side has taken the
previous sample, and the copy on the test clock side is renewed every 3 or 4
TCK cycles.

Capture-DR loads the word that the core held in the cycle before a rising
edge of ``clk_i`` that comes more than 2 core cycles after the eighth rising
edge of ``tck_i`` before the capture edge, and at most 4 core cycles after
the fourth. A status change is therefore seen by every capture whose eighth
earlier rising edge of ``tck_i`` follows the change. The bounds count rising
edges of ``tck_i``, so they also hold when TCK pauses between scans. They
require ``tck_i`` at 50 MHz or below.

A core reset does not reset the crossing. While the core reset is asserted
the word is zero, because ``STATUS`` is at its reset value and both ports are
low, and captures follow it with the age given above. A TAP reset clears the
copy on the test clock side to zero and restarts the crossing. With ``clk_i``
running, the first word arrives by the fourth rising edge of ``tck_i`` after
the TAP reset ends. A STATUS capture cannot come earlier, because the
instruction register holds IDCODE after the reset and the shortest path to a
STATUS capture ends at the 13th rising edge.

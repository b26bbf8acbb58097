===================================================
Bangweulu-BISR logic test subsystem: interface
===================================================

The logic test subsystem (``bgw_lbist_top``) tests the logic of the cache
slice that ``bgw_top`` repairs. In the field it runs an at-speed logic BIST:
a 64-bit LFSR fills the slice's 256 scan chains through a phase shifter, the
clock controller gives launch and capture pulses at the core clock, and a
64-bit MISR compacts the responses into a signature that is compared with an
expected value. On the tester the same LFSR decompresses eight scan-in
channels, and a masked XOR compactor drives eight scan-out channels. A bypass
mode concatenates the chains for diagnosis. The slice's logic, its scan chains
and its X-bounding are outside the subsystem.

1 Configuration
===============

The fixed configuration is given below.

=====================================  ==========================================
Item                                   Value
=====================================  ==========================================
Scan chains                            256, each 1 to 1,024 cells long
Tester channels                        8 in, 8 out, channel ``g`` serving chains
                                       ``32g`` to ``32g+31``
Pattern generator                      64-bit LFSR, internal form, 8 injectors
Phase shifter                          five LFSR bits XORed for each chain
MISR                                   64 bits, internal form, 64 inputs
Shift length ``S``                     1 to 1,024 shift steps
Patterns per run ``P``                 1 to 2^24 - 1
Shift divider ``D``                    1, 2, 4 or 8 core cycles per shift step
Capture pulses ``K``                   1 to 4
Settle cycles ``G``                    2 to 15
Quiesce timeout ``Q``                  1 to 65,535 core cycles
=====================================  ==========================================

2 Ports of bgw_lbist_top
========================

The ports are listed below. Core-clock inputs are sampled on the rising edge
of ``clk_i`` and core-clock outputs change only after it. The tester pins are
timed against ``test_clk_i`` (section 7).

=====================  ====  =====  ===============================================
Port                   Dir   Width  Description
=====================  ====  =====  ===============================================
``clk_i``              in    1      Core clock, 600 MHz
``rst_ni``             in    1      Core reset, active low, taken at ``clk_i`` edges
``tck_i``              in    1      Test clock, 50 MHz
``trst_ni``            in    1      Test reset, active low, asynchronous assert
``test_clk_i``         in    1      Tester shift clock, up to 100 MHz
``psel_i``             in    1      APB select
``penable_i``          in    1      APB enable
``pwrite_i``           in    1      APB write
``paddr_i``            in    8      APB byte address
``pwdata_i``           in    32     APB write data
``pstrb_i``            in    4      APB write strobes
``pprot_i``            in    3      APB protection, ignored
``prdata_o``           out   32     APB read data
``pready_o``           out   1      APB ready
``pslverr_o``          out   1      APB error
``irq_o``              out   1      Interrupt, level, active high
``boot_en_i``          in    1      Run the boot run when the core reset ends
``lbist_done_o``       out   1      Boot run finished
``lbist_pass_o``       out   1      Boot run signature matched
``tester_se_i``        in    1      Tester scan enable
``tester_update_i``    in    1      Tester LFSR clear, with a shift edge
``tester_si_i``        in    8      Tester scan-in channels
``tester_so_o``        out   8      Tester scan-out channels
``tms_i``              in    1      Test mode select
``tdi_i``              in    1      Test data in
``tdo_o``              out   1      Test data out
``tdo_en_o``           out   1      Test data out enable
``slice_rst_ni``       in    1      The slice's functional reset, observed only
``scan_clk_o``         out   1      Clock of the slice's scanned logic
``scan_en_o``          out   1      Scan enable of the slice's chains
``chain_si_o``         out   256    Scan input of each chain
``chain_so_i``         in    256    Scan output of each chain
``test_mode_o``        out   1      The slice applies X-bounding and isolation
``quiesce_req_o``      out   1      Request to the slice to drain its traffic
``quiesce_ack_i``      in    1      The slice is quiescent
=====================  ====  =====  ===============================================

The parameters are listed below. Every configuration register takes its
reset value from a parameter, so the boot run needs no software. The boot
parameters must lie in the ranges of section 6.3, and ``bgw_lbist_top``
does not elaborate otherwise.

==================  =====  ========================  ======================================
Parameter           Width  Default                   Register
==================  =====  ========================  ======================================
``IdCode``          32     ``0x00000003``            TAP IDCODE, bit 0 set
``BootSeed``        64     ``0x0000000000000001``    ``SEED_LO``, ``SEED_HI``
``BootPatterns``    24     1,024                     ``PATTERNS``
``BootShiftLen``    11     1,024                     ``SHIFT_LEN``
``BootDivider``     4      1                         ``CLOCKING.DIVIDER``
``BootCapture``     3      2                         ``CLOCKING.CAPTURE``
``BootSettle``      4      4                         ``CLOCKING.SETTLE``
``BootTimeout``     16     4,096                     ``QUIESCE_TIMEOUT``
``BootExpect``      64     0                         ``EXPECT_LO``, ``EXPECT_HI``
``BootMask``        256    0                         ``MASK0`` to ``MASK7``
==================  =====  ========================  ======================================

APB follows the convention of ``bgw_top``. Every APB output is driven from a
register. The request is registered in the setup phase, the access is
performed in the first cycle of the access phase, and the transfer completes
in the next cycle with ``pready_o`` high, so every transfer has exactly one
wait state, except a transfer open when the core reset ends, which follows
the rules of ``bgw_top``. A write takes effect at the edge at which ``pready_o`` rises,
called the edge at which the write is performed. ``prdata_o`` is zero for a
write, for an access with ``PSLVERR`` and in every cycle in which
``pready_o`` is low.

3 Clocks and resets
===================

3.1 Scan clock
--------------

``scan_clk_o`` is built from two clock gates and a multiplexer. The core gate
passes ``clk_i``, the tester gate passes ``test_clk_i``, and the multiplexer
selects one of the two gated clocks. A gate's enable is taken only while its
clock is low, so a pulse is passed whole or not at all. The multiplexer select
changes only while both gated clocks are low. In this document a pulse at
edge ``n`` means that ``scan_clk_o`` rises with the rising edge ``n`` of
``clk_i`` and falls with its falling edge, so every LBIST pulse is one full
high phase of ``clk_i``.

The owner of the scan clock is one of the following.

===============  =========================================================
Owner            Scan clock
===============  =========================================================
Functional       ``clk_i`` at every edge (the reset state)
Sequencer        ``clk_i`` at the edges of section 5.2 only
Tester           ``test_clk_i`` while shifting, a burst of ``clk_i`` pulses
                 for capture (section 7)
Held             stopped low
===============  =========================================================

The slice is taken at the edge after a run's quiesce acknowledge is seen
(``e0+1``, section 5.2) or after a tester mode write is performed (``w+1``,
section 6.5). ``test_mode_o`` then rises and stays high, and the functional
owner returns only through ``slice_rst_ni``. When a run that took the slice
ends, is aborted or is stopped by a core reset, and when a tester mode is
left or stopped by a core reset, the owner becomes Held.

3.2 Resets
----------

``trst_ni`` and ``slice_rst_ni`` are asserted asynchronously and released two
cycles of their own clock after the pin rises, the slice reset on ``clk_i``.
The slice-side state of the clock controller (the multiplexer select, the
functional owner and ``test_mode_o``) is reset only by ``slice_rst_ni``. The
rest of the core logic, the LFSR and the MISR are reset by ``rst_ni``, the
LFSR and the MISR to zero. The TAP is reset by ``trst_ni``.

The core reset is taken at rising edges of ``clk_i`` only, both when it
asserts and when it ends, so that no core register changes between two edges
of ``clk_i``. Every strobe into the slice-side state, both gate enables and
the multiplexer select come from core registers, and a core reset therefore
never changes one of them close to an edge that uses it. The core reset
takes effect at edge ``r``, the second rising edge of ``clk_i`` after
``rst_ni`` falls, or the third when the fall meets the setup time of the
first. Edge ``r`` is a normal edge of the whole subsystem, and every core
register holds its reset value from the cycle after it. The reset ends at the
second rising edge after ``rst_ni`` rises, or the third in the same way. ``clk_i`` must run and ``rst_ni`` must stay low for at least four
rising edges of ``clk_i`` after it falls, so that the reset takes effect and
the tester gate is off one core cycle before the pin rises. A shorter low
pulse of ``rst_ni`` may reset the core for fewer cycles or not at all.

Up to edge ``r`` the core goes on as without a reset: a run, a capture burst,
a mode change and the APB and TAP accesses keep their edges, and the pulses
that they give at edges up to ``r`` are given whole. After edge ``r`` the
sequencer and any capture burst are stopped, so no scan pulse comes after
``r``, ``scan_en_o`` and ``quiesce_req_o`` are low from edge ``r+1``, every
register is at its reset value (``MODE`` functional) and both gate enables
are off. The core gate takes its enable only while ``clk_i`` is low, so no
pulse is cut short. The tester gate's enable also turns off just after edge
``r``, which is not synchronized to ``test_clk_i``, so in a tester mode the
tester raises no edge of ``test_clk_i`` while ``rst_ni`` is low (section 7). A
slice that was taken stays taken: ``test_mode_o`` stays high and
``scan_clk_o`` stays low until ``slice_rst_ni`` is asserted. The slice is
taken at ``e0+1`` (``w+1``) if the core reset takes effect at that edge or
later, and a slice that was not taken keeps its functional clock when the
core reset takes effect at ``e0`` (``w``) or earlier, that is when ``rst_ni``
falls before edge ``e0-1`` (``w-1``) by more than the setup time. With ``boot_en_i`` high at the release,
the boot run starts (section 5.4). From the cycle after ``r`` until the reset
ends ``pready_o`` is low, so no APB transfer completes. An APB master reset by
the same pin may drop a transfer when ``rst_ni`` falls; what that transfer
wrote up to edge ``r`` returns to its reset value with the reset. A TAP register access
follows the rules of ``bgw_top`` for a core reset: one pending during the
reset completes with the error status 64 core cycles after it ends and is not
performed. An access that the core performed at edge ``r`` or before, but
whose result had not yet reached the TAP, completes in the same way and has
taken effect. A tester mode write performed at ``w`` with the reset taking
effect at edge ``w+1`` or later therefore leaves the slice taken, while
``MODE`` returns to functional with the reset.

A slice reset alone returns the clock controller to functional clocking with
the core gate enabled at once, lowers ``test_mode_o``, and moves the
multiplexer to the core clock. This is safe even during a pulse, because the
slice's registers are held in reset. The core side sees the slice reset
through a synchronizer. A run in progress, the quiesce wait included, ends
with ``ERROR.CODE = SLICE_RESET`` if the reset falls before the run's last
unload edge (section 6.4), and a tester mode in
``MODE`` returns to functional. The LBIST mode stays.

The core side reads ``test_mode_o`` through a two-flop synchronizer, which
the core reset does not clear. The sequencer and ``STATUS.TEST_MODE`` see a
change of ``test_mode_o`` at the second core edge after it. A ``START``
taken at the first or second core edge after ``slice_rst_ni`` falls therefore
still skips the handshake if the slice was taken, and the run ends with
``SLICE_RESET``. Through a core reset the synchronizer keeps following
``test_mode_o``, so a boot run finds a taken slice taken and skips the
handshake (section 5.1).

A TAP reset alone returns the TAP controller to Test-Logic-Reset. A run or a
tester mode goes on, and register accesses follow the rules of ``bgw_top``.

4 Data paths
============

4.1 LFSR
--------

The LFSR ``L`` (bits 63 to 0) advances by one step at a scan clock edge when
the sequencer shifts it in LBIST mode, or when ``tester_se_i`` is high in
compressed mode. A step computes

``L' = ((L << 1) mod 2^64) XOR (L[63] ? 0x2000000400000201 : 0) XOR J``

which is multiplication by ``x`` modulo ``x^64 + x^61 + x^34 + x^9 + 1``.
``J`` is zero in LBIST mode. In compressed mode bit ``InjectPos[g]`` of ``J``
is ``tester_si_i[g]``, with the injector positions below.

=======  ====  ====  ====  ====  ====  ====  ====  ====
Channel  0     1     2     3     4     5     6     7
=======  ====  ====  ====  ====  ====  ====  ====  ====
Bit      4     12    20    28    36    44    52    60
=======  ====  ====  ====  ====  ====  ====  ====  ====

In compressed mode an edge with ``tester_update_i`` and ``tester_se_i`` high
sets ``L`` to zero instead of stepping. The init pulse of a run (section 5.2)
loads ``L`` from ``SEED``. Otherwise ``L`` holds.

4.2 Phase shifter and chain inputs
----------------------------------

In LBIST and compressed modes chain ``c`` receives

``chain_si_o[c] = L[A_c] XOR L[B_c] XOR L[C_c] XOR L[D_c] XOR L[E_c]``

of the present LFSR state, with the taps of section 9, so a shift edge loads
each chain with the phase shifter's value before the LFSR steps. In bypass
mode ``chain_si_o[32g] = tester_si_i[g]`` and ``chain_si_o[32g+k] =
chain_so_i[32g+k-1]`` for ``k`` from 1 to 31. In functional mode
``chain_si_o`` is zero.

4.3 Mask, MISR and channel outputs
----------------------------------

``MASK`` bit ``c`` set removes chain ``c`` from the MISR and from the channel
outputs. With ``m[c] = chain_so_i[c] AND NOT MASK[c]``, the MISR input ``d``
has ``d[i] = m[4i] XOR m[4i+1] XOR m[4i+2] XOR m[4i+3]``, and a compacting
edge computes

``M' = ((M << 1) mod 2^64) XOR (M[63] ? 0x1B : 0) XOR d``

which is multiplication by ``x`` modulo ``x^64 + x^4 + x^3 + x + 1`` plus the
input. The MISR compacts only at scan clock pulses in the unload phases of an
LBIST run, is cleared by the init pulse, and holds at every other edge.

In compressed mode ``tester_so_o[g]`` is the XOR of ``m[32g]`` to
``m[32g+31]``. In bypass mode ``tester_so_o[g] = chain_so_i[32g+31]`` and the
mask is not applied. Both are combinational from ``chain_so_i``. Outside the
tester modes ``tester_so_o`` is zero and the tester pins are ignored.

4.4 Scan enable
---------------

In LBIST mode the sequencer drives ``scan_en_o`` (section 5.2). In the tester
modes ``scan_en_o`` follows ``tester_se_i`` combinationally. In functional mode
and whenever no run is active in LBIST mode, ``scan_en_o`` is low.

5 LBIST run
===========

5.1 Start
---------

A ``START`` command (section 6.3) in LBIST mode runs one pass of ``P``
patterns. The sequencer takes the command at the edge after the write is
performed. If the core's view of ``test_mode_o`` (section 3.2) is low, it
raises ``quiesce_req_o`` after that
edge and samples ``quiesce_ack_i`` at each of the next ``Q`` edges, while the
slice keeps its functional clock. ``e0`` is the first of these edges at which
``quiesce_ack_i`` is high. If none is, the run ends at the edge after the last
sample with ``ERROR.CODE = TIMEOUT``, ``test_mode_o`` stays low and the slice
is not taken. If the core's view of ``test_mode_o`` is already high when the
command is taken, the handshake is skipped and ``e0`` is the edge at which the command is taken.

5.2 Run sequence
----------------

Edges are counted from ``e0``. The value of ``scan_en_o`` given for edge
``n`` is the value that the port holds in the cycle that ends at edge ``n``,
so it is the value that the slice samples at a pulse at ``n``.

======================================  ========================  =====  ========  ================
Edges (relative to ``e0``)              Pulse                     Scan   LFSR      MISR
                                                                  en
======================================  ========================  =====  ========  ================
1                                       if the slice had its      0      hold      hold
                                        functional clock
2, 3                                    none                      0      hold      hold
4 (init)                                yes                       1      ← SEED    ← 0
5 to 4 + SD (first load)                at ``4 + jD``,            1      step      hold
                                        ``j`` = 1 to S
For pattern ``p`` = 1 to P,             (relative to ``b``)
``b = 4 + SD + (p-1)(SD + 2G + K)``
b+1 to b+G (settle)                     none                      0      hold      hold
b+G+1 to b+G+K (capture)                every edge                0      hold      hold
b+G+K+1 to b+2G+K (settle)              none                      0      hold      hold
b+2G+K+1 to b+2G+K+SD (unload)          at ``b+2G+K+jD``,         1      step      compact
                                        ``j`` = 1 to S
E+1 (``E = 4 + SD + P(SD+2G+K)``)       none                      0      hold      hold
E+2 (done)                              none                      0      hold      hold
======================================  ========================  =====  ========  ================

``test_mode_o`` rises after edge ``e0+1``. At edge ``E+2`` the run ends:
``STATUS.DONE`` is set, with ``PASS`` if the MISR equals ``EXPECT`` and
``FAIL`` otherwise, ``IRQ_STATUS.DONE`` (and ``FAIL`` on a mismatch) is set,
and ``quiesce_req_o`` falls. The scan clock then stays stopped and
``test_mode_o`` high until ``slice_rst_ni`` is asserted, because the slice
holds test data.

The run therefore takes exactly

``CYCLES = T0 + P(SD + 2G + K) + SD + T1``, with ``T0 = 4`` and ``T1 = 2``

core cycles from ``e0`` to the edge that sets ``DONE``, and ``CYCLES`` reads
that number after the run. It counts only from ``e0``, so the slice's quiesce
latency is not part of it. No cycle is lost between steps, patterns or
phases, at every divider. The three cycles after ``e0`` hand the scan clock
from its owner to the sequencer: the core gate is turned off after edge
``e0+1``, two cycles pass with the scan clock low, and the multiplexer is
moved to the core clock by edge ``e0+3`` if a tester mode had left it on the
tester clock. It moves earlier when the run starts within three cycles of
leaving a tester mode, whose own hand-over then moves it, and both gated
clocks are low at that edge.

``PATTERNS_DONE`` counts the patterns whose unload has finished and reads
``P`` after the run. A run of ``P' < P`` patterns from the same seed ends with
the MISR value that the longer run holds after pattern ``P'`` is unloaded.

``STATUS.PHASE`` shows the phase of the edge that ends the current cycle in
the names of the table (section 6.2).

5.3 Abort
---------

An ``ABORT`` performed at edge ``W`` during a run stops it. No scan pulse
comes after edge ``W+1``, ``scan_en_o`` is low from edge ``W+2``, and at
edge ``W+2`` ``DONE`` and ``ABORTED`` are set, ``IRQ_STATUS.DONE`` is set, and
``quiesce_req_o`` falls. ``PASS`` and ``FAIL`` stay clear. A slice that was
taken stays taken with its clock stopped. An abort during the quiesce wait
leaves the slice untaken. ``CYCLES`` then holds ``W+2 - e0``, or zero before
``e0``. An ``ABORT`` while no run is active completes normally and does
nothing. An abort taken in the same edge as the acknowledge wins. An
``ABORT`` performed at edge ``E+1`` or later of a run finds it ending and has
no effect, so the run ends with its own outcome at ``E+2``.

5.4 Boot run
------------

With ``boot_en_i`` high at the first core edge after the core reset's
release, ``MODE`` is set to LBIST and a run starts with the reset values of
every configuration register, as if a ``START`` had been performed at that
edge. ``BUSY`` is set from the first cycle, so every configuration, mask and
mode write, and every command but ``ABORT``, is refused. When the boot run
ends, ``lbist_done_o`` rises and ``lbist_pass_o`` shows ``PASS``. Both keep
their value until the next core reset. Runs started later change neither.
The slice is held in test mode after the boot run like after any run, so the
system pulses ``slice_rst_ni`` to return it to its functional clock.

6 Registers
===========

6.1 Register map
----------------

The registers are 32 bits wide and are reached from APB and from the TAP's
register-access instruction at the same offsets. A TAP address of 0x100 or
above is unmapped.

==========  ===================  ======  ===============  ==========================================
Offset      Name                 Access  Reset            Description
==========  ===================  ======  ===============  ==========================================
0x00        ``ID``               RO      0x42474C01       Subsystem identification
0x04        ``MODE``             RW      0                Bits 1:0, section 6.5
0x08        ``CMD``              WO      0                Command, reads as zero
0x0C        ``STATUS``           RO      0                Run state and outcome
0x10        ``ERROR``            RO      0                Bits 2:0 ``CODE``, section 6.4
0x14        ``SEED_LO``          RW      ``BootSeed``     LFSR seed, bits 31:0
0x18        ``SEED_HI``          RW      ``BootSeed``     LFSR seed, bits 63:32
0x1C        ``PATTERNS``         RW      parameter        Bits 23:0, ``P``
0x20        ``SHIFT_LEN``        RW      parameter        Bits 10:0, ``S``
0x24        ``CLOCKING``         RW      parameters       ``DIVIDER``, ``CAPTURE``, ``SETTLE``
0x28        ``QUIESCE_TIMEOUT``  RW      parameter        Bits 15:0, ``Q``
0x2C        ``EXPECT_LO``        RW      ``BootExpect``   Expected signature, bits 31:0
0x30        ``EXPECT_HI``        RW      ``BootExpect``   Expected signature, bits 63:32
0x34        ``MISR_LO``          RO      0                MISR, bits 31:0
0x38        ``MISR_HI``          RO      0                MISR, bits 63:32
0x3C        ``PATTERNS_DONE``    RO      0                Bits 23:0, section 5.2
0x40        ``CYCLES_LO``        RO      0                Run length, bits 31:0
0x44        ``CYCLES_HI``        RO      0                Run length, bits 39:32 in bits 7:0
0x48        ``IRQ_STATUS``       RW1C    0                Interrupt causes
0x4C        ``IRQ_ENABLE``       RW      0                Interrupt enables
0x50        ``MASK0``            RW      ``BootMask``     Chains 31 to 0, one bit each
...         ...                  ...     ...              ...
0x6C        ``MASK7``            RW      ``BootMask``     Chains 255 to 224
==========  ===================  ======  ===============  ==========================================

``MASKk`` bit ``b`` masks chain ``32k+b``. With ``boot_en_i`` high at the
release of the core reset, ``MODE`` reads 1 from the first cycle.

6.2 Fields
----------

The fields are given below. Bits not listed read as zero and ignore writes.

==================  ======  ====================================================
Register            Bits    Field
==================  ======  ====================================================
``STATUS``          0       ``BUSY``: a run is active, from the edge at which its
                            ``START`` is performed (or the boot run's first
                            cycle) to the edge at which ``DONE`` is set
``STATUS``          1       ``DONE``: the last run ended, cleared by ``START``
``STATUS``          2       ``PASS``: the last run's MISR equalled ``EXPECT``
``STATUS``          3       ``FAIL``: the last run's MISR differed from ``EXPECT``
``STATUS``          4       ``ABORTED``: the last run was aborted
``STATUS``          5       ``ERROR``: ``ERROR.CODE`` is not ``NONE``
``STATUS``          6       ``TEST_MODE``: ``test_mode_o``, two core edges
                            late (section 3.2)
``STATUS``          7       ``BOOT_DONE``: ``lbist_done_o``
``STATUS``          11:8    ``PHASE``: 0 idle, 1 quiesce, 2 hand-over, 3 init,
                            4 first load, 5 settle, 6 capture, 7 settle after
                            capture, 8 unload, 9 compare
``CLOCKING``        3:0     ``DIVIDER``: ``D``
``CLOCKING``        10:8    ``CAPTURE``: ``K``
``CLOCKING``        19:16   ``SETTLE``: ``G``
``IRQ_STATUS``      0       ``DONE``: a run ended, with any outcome
``IRQ_STATUS``      1       ``FAIL``: a run ended with a signature mismatch
``IRQ_STATUS``      2       ``ERROR``: a run ended with ``TIMEOUT`` or
                            ``SLICE_RESET``
==================  ======  ====================================================

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, one cycle
after the cause is set or enabled. An event and a clearing write in the same
cycle leave the bit set. ``MISR_LO`` and ``MISR_HI`` show the MISR register at
all times, so they change during a run. ``CYCLES`` counts during a run and
holds after it.

6.3 Commands
------------

A command is written to ``CMD``: 1 ``START``, 2 ``ABORT``. ``CMD`` compares
the whole written word with the codes. The access rules are the following.

- While ``BUSY`` is set, a ``START``, and a write to ``MODE``, ``SEED_LO`` to
  ``EXPECT_HI`` or ``MASK0`` to ``MASK7``, completes with ``PSLVERR`` and
  changes nothing. This holds for a write performed at the edge at which
  ``DONE`` is set, and such writes are accepted from the next edge.
- A ``START`` while ``MODE`` is not LBIST completes with ``PSLVERR``, starts
  nothing and sets ``ERROR.CODE = MODE``.
- A ``START`` with a field out of range completes with ``PSLVERR``, starts
  nothing and sets ``ERROR.CODE = RANGE``. When ``MODE`` is not LBIST as well,
  the code is ``MODE``. The ranges are ``P`` from 1, ``S``
  from 1 to 1,024, ``D`` of 1, 2, 4 or 8, ``K`` from 1 to 4, ``G`` from 2 and
  ``Q`` from 1.
- A write of another code to ``CMD``, a write to a read-only register, an
  access to an unmapped offset (an offset whose bits 1:0 are not zero is
  unmapped) and a write with ``pstrb_i`` other than ``0xF`` complete with
  ``PSLVERR`` and change nothing.
- An accepted ``START`` clears ``DONE``, ``PASS``, ``FAIL``, ``ABORTED``,
  ``ERROR``, ``PATTERNS_DONE`` and ``CYCLES``.

6.4 Error codes
---------------

The error codes are given below. ``ERROR`` holds the latest code until an
accepted ``START`` clears it.

====  ================  ==============================================
Code  Name              Meaning
====  ================  ==============================================
0     ``NONE``          No error
1     ``MODE``          ``START`` while ``MODE`` is not LBIST
2     ``RANGE``         ``START`` with a field out of range
3     ``TIMEOUT``       No quiesce acknowledge within ``Q`` cycles
4     ``SLICE_RESET``   Slice reset during a run
====  ================  ==============================================

A run that ends with ``TIMEOUT`` or ``SLICE_RESET`` sets ``DONE``,
``IRQ_STATUS.DONE`` and ``IRQ_STATUS.ERROR``, and neither ``PASS`` nor
``FAIL``. A slice reset that falls during a run ends it at the latest at the
fourth core edge after ``slice_rst_ni`` falls, and ``scan_en_o`` and
``quiesce_req_o`` are low from that edge. A slice reset that falls before the last unload edge ``E``
ends the run with ``SLICE_RESET``, even when ``DONE`` is set at ``E+2``. One
that falls after edge ``E`` leaves the run's own outcome, because the MISR is
then complete. The sequencer acts on a slice reset from the third core edge
after it falls, and a slice reset outranks an ``ABORT`` or the last quiesce
sample at the same edge. A run that an ``ABORT`` or the quiesce timeout ends
before that edge keeps that outcome. ``CYCLES`` then holds the edges from ``e0`` to the edge at
which ``DONE`` is set, or zero before ``e0``.

With ``R`` the third core edge after ``slice_rst_ni`` falls, an ``ABORT``
performed at edge ``W`` of a run ends it as follows. With ``W`` at or before
``R-2`` the run ends ``ABORTED`` at ``W+2``, so an ``ABORT`` whose ``DONE``
edge is ``R`` itself keeps ``ABORTED``. With ``W`` at ``R-1`` or later the
slice reset wins: the run ends at ``R+1`` with ``SLICE_RESET``, and neither
``ABORTED`` nor ``PASS`` nor ``FAIL`` is set.

After a run that a slice reset ends, ``MISR_LO`` and ``MISR_HI`` hold the
MISR as the compacting pulses up to edge ``R`` left it, and it holds from
``R`` until the init pulse of a later run. The value is not a signature of
the run, and ``EXPECT`` is not compared with it. With ``R`` before ``e0+4``,
the quiesce wait included, the MISR keeps its value from before the run.
With ``R`` from ``e0+4`` up to the edge before pattern ``p``'s unload phase,
it holds the interval signature after pattern ``p-1`` (section 5.2), zero for
``p = 1``. With ``R`` in that unload phase, it also holds the chain outputs
compacted in the phase up to ``R``. After the slice reset falls, the MISR
compacts at every scan clock pulse of an unload phase up to ``R``, the
slice's functional clock pulses included.

The core sees the slice reset through a synchronizer. It acts on the reset at
the core edges from the third after ``slice_rst_ni`` falls to the fourth
after it rises, and "while the slice is in reset" means those edges. A
``START`` taken in that window (performed at edge ``w``, taken at ``w+1``)
starts a run that ends at edge ``w+3`` with ``SLICE_RESET``, before ``e0``:
``DONE``, ``STATUS.ERROR``, ``IRQ_STATUS.DONE`` and ``IRQ_STATUS.ERROR`` are
set at ``w+3``, no scan pulse is given, ``CYCLES`` and ``PATTERNS_DONE`` read
zero and the MISR keeps its value. If the core's view of ``test_mode_o`` is
low at ``w+1``, ``quiesce_req_o`` is high in the two cycles that end at
``w+2`` and ``w+3``, as at the start of any quiesce wait; the slice, being in
reset, does not answer it. A ``START`` taken at the first edge after the
window starts a run as usual.

6.5 Modes
---------

``MODE`` selects functional (0, the reset value), LBIST (1), tester compressed
(2) or tester bypass (3). Writing LBIST changes no clock. While the slice is
in reset ``MODE`` holds no tester mode, so a TAP write of 2 or 3 then
completes normally and leaves ``MODE`` functional. The tester modes can
be written only through the TAP, and an APB write of 2 or 3 completes with
``PSLVERR`` and changes nothing. A mode write while ``BUSY`` is refused
(section 6.3).

Entering a tester mode takes the slice. With the write performed at edge
``w``, the last functional pulse can be at edge ``w+1``, ``test_mode_o``
rises after edge ``w+1``, the multiplexer moves to the tester clock at edge
``w+3``, and the tester gate passes ``test_clk_i`` from edge ``w+4``. Leaving a
tester mode turns the tester gate off after edge ``w+1``, ends a capture burst
in progress with no pulse after edge ``w+1``, and moves the multiplexer to the
core clock at edge ``w+3``, and the slice stays held. The edges of an entry
hold however soon it follows an exit: with the exit performed at ``w-1``, the
multiplexer moves to the core clock at ``w+2``, back to the tester clock at
``w+3``, and the tester gate passes ``test_clk_i`` from ``w+4``. A change
between the two tester modes keeps the tester clock. Every mode change into
or out of a tester mode must be made with ``test_clk_i`` low, which the
tester protocol ensures (section 7).

6.6 Meeting requests
--------------------

An APB access and a TAP access that reach the register file in the same cycle
are served APB first and TAP in the next cycle, each with its own response, so
a TAP write to the same register lands last. The TAP's register-access and
status instructions are those of ``bgw_top`` (``IDCODE`` 0001,
``REG_ACCESS`` 1000, ``STATUS`` 1001, ``BYPASS`` 1111). The ``STATUS``
instruction captures 10 bits: ``STATUS`` bits 7:0 in bits 7:0 and ``MODE`` in
bits 9:8. The ten bits cross to the TCK domain as one word, with the age
bounds and the reset behaviour of the status register of ``bgw_top``
(Bangweulu-BISR interface specification, section 8.4). A capture therefore
shows ``STATUS`` and ``MODE`` as they stood together in one core cycle, and
never a ``MODE`` of 0 or 3 while ``MODE`` changes between 1 and 2. The word is
zero from the cycle after edge ``r`` of a core reset until the reset ends, and
it then follows ``STATUS`` and ``MODE`` again, ``TEST_MODE`` included.

A TAP register access is handed to the core at the first rising edge of
``clk_i`` after the TCK edge that issues it (the rising edge of ``tck_i``
that leaves Update-DR). A TAP reset asserted before that core edge withdraws
the access, which is not performed. One asserted at or after that edge leaves
the access to be performed at the edge at which it would be performed
without the reset. This holds for a tester mode write too, which then takes
the slice at ``w+1`` with the TAP in reset. A TAP reset inside the setup
window of that core edge gives either outcome. Either way the access's
response is dropped: Capture-DR after the reset loads zero data and no error,
with ``done`` set once the core has finished the access, so the tester reads
the register again to learn whether the access was performed. ``bgw_top``
follows the same rule.

7 Tester protocol
=================

In the tester modes the tester drives ``test_clk_i``, ``tester_se_i``,
``tester_update_i`` and ``tester_si_i``, and strobes ``tester_so_o``. The rules
are the following.

- ``tester_se_i``, ``tester_update_i`` and ``tester_si_i`` change only while
  ``test_clk_i`` is low, at least 2 ns before its rising edge and at least
  1 ns after its falling edge.
- A shift edge is a rising edge of ``test_clk_i`` with ``tester_se_i`` high.
  At each shift edge the chains shift in ``chain_si_o`` and the LFSR steps or
  clears (section 4.1).
- ``tester_so_o`` follows ``chain_so_i`` combinationally, and the tester
  strobes it before each shift edge. The value strobed before a shift edge is
  the compacted chain outputs that the edge shifts out.
- A compressed pattern takes ``N = L + 8`` shift edges, where ``L`` is the
  longest chain used. The first has ``tester_update_i`` high and clears the
  LFSR, and its channel bits are ignored. The channel bits of the last edge
  are also unused. The chain bit shifted in at edge ``k`` (``k`` from 1 to
  ``N``) is the phase shifter's value of the LFSR state before edge ``k``, so
  the bit at cell ``j`` of a chain, counted from its scan input, is the value
  of edge ``N - j``.
- Capture: after the last shift edge of a pattern the tester lowers
  ``tester_se_i`` while ``test_clk_i`` is low and keeps both low for at least
  ``G + K + 10`` core cycles (16 cycles at the defaults), with ``G`` and ``K`` as
  the burst uses them. The fall of
  ``tester_se_i`` passes a two-flop synchronizer. If ``a`` is the first core
  edge after the fall, the multiplexer moves to the core clock at edge
  ``a+2``, ``K`` pulses follow at edges ``a+G+3`` to ``a+G+K+2``, and the
  multiplexer returns to the tester clock at edge ``a+G+K+5``. The core
  gate's pulses are full periods of ``clk_i`` on consecutive edges. The
  tester modes take ``K`` and ``G`` from ``CLOCKING`` without the range check
  of a ``START``, so a ``K`` of 0 gives one pulse, a ``K`` above 4 gives four,
  and a ``G`` below 2 acts as 2. A burst reads ``G`` at edge ``a+2`` and
  ``K`` at edge ``a+G+2``, with the ``G`` it read. A ``CLOCKING`` write
  performed at or before edge ``a+1`` therefore sets both for this burst, one
  performed from ``a+2`` to ``a+G+1`` sets its ``K`` only, and one performed
  later applies from the next burst. The tester writes ``CLOCKING`` only
  between bursts.
- A fall of ``tester_se_i`` is taken only between bursts. With ``a'`` the
  first core edge after a later fall, one with ``a'`` at or before
  ``a+G+K+4`` starts no burst, and one with ``a'`` at ``a+G+K+5``, the edge at
  which the multiplexer returns to the tester clock, or later starts one as
  above. ``scan_en_o`` follows ``tester_se_i`` (section 4.4), so a burst
  pulse in a cycle with ``tester_se_i`` high shifts instead of capturing. A fall that
  the core sees while a mode change is in progress starts no burst.
- A change between the two tester modes performed at edge ``w`` during a
  burst keeps the burst: its pulses come at the edges above, and the
  multiplexer returns to the tester clock as without the change. The scan
  units use the new mode from the cycle after ``w``.
- A mode change into, out of or between the tester modes is made with
  ``test_clk_i`` low and ``tester_se_i`` low, from 10 core cycles before the
  TAP's write is performed until the TAP reports the access done.
- In a tester mode ``test_clk_i`` has no rising edge while ``rst_ni`` is low,
  because the core reset turns the tester gate off at an edge of ``clk_i``
  (section 3.2). A high phase in progress when ``rst_ni`` falls may end as
  usual. ``rst_ni`` is low for at least four rising edges of ``clk_i``, so the
  gate is off a core cycle before the pin rises.

In bypass mode the tester shifts the concatenated chains of each channel
directly, and capture works as in compressed mode.

A tester mode left while ``test_clk_i`` runs, as by an APB write of
``MODE`` performed at edge ``w`` that the tester did not expect, breaks the
rules above, with the following outcome. A tester pulse that rose by edge
``w+1`` is passed, none rises after ``w+1``, and one still high at edge
``w+3`` is cut there, because the multiplexer then moves to the core clock.
At 100 MHz this is a pulse that rises between edges ``w`` and ``w+1``. The
slice stays held (section 3.1) and its contents are test data that only
``slice_rst_ni`` makes harmless. A cut pulse can leave any value in the LFSR
and the MISR, so ``MISR_LO`` and ``MISR_HI`` need not keep an earlier value.
The next run's init pulse sets both again, and the tester's next update edge
sets the LFSR.

The decompressor takes eight new variables at each edge and holds 64 in the
LFSR, so a pattern can be encoded only if, for every ``k``, the care bits in
cells 0 to ``k - 1`` of all chains number at most ``8k + 56``. Care bits
placed at random over 256 chains of the pattern's length ``L``, at up to 80%
of the ``8N`` channel bits of the pattern, encode in at least 99% of trials
from ``L = 24`` on. With shorter patterns, or with chains of unequal lengths
whose cells crowd the last shift edges, the pattern generation must keep to
the bound above.

8 Errors
========

The errors and their outcomes are summarized below.

=====================================================  =========================================
Error                                                  Outcome
=====================================================  =========================================
``START`` outside LBIST mode or with a field out       ``PSLVERR`` or the TAP error status,
of range                                               ``ERROR.CODE``, nothing else changes
``START``, mode, configuration or mask write while     ``PSLVERR`` or the TAP error status,
``BUSY``                                               nothing changes
Quiesce timeout                                        Run ends untaken, ``TIMEOUT``, interrupt
``ABORT``                                              Section 5.3
Signature mismatch                                     ``FAIL``, interrupt
Core reset in a run                                    Section 3.2
Slice reset in a run                                   ``SLICE_RESET``, interrupt
``START`` taken while the slice is in reset            ``SLICE_RESET`` at ``w+3``, interrupt,
                                                       section 6.4
TAP access pending at a core reset, or performed       TAP error status 64 core cycles after
before it with its result not yet at the TAP           the reset, the latter having taken
                                                       effect, section 3.2
Write of another code to ``CMD``, write to a           ``PSLVERR`` or the TAP error status,
read-only register, access to an unmapped offset,      nothing changes, section 6.3
write with ``pstrb_i`` other than ``0xF``
APB write of a tester mode                             ``PSLVERR``, nothing changes
TAP reset during a TAP access                          Performed or not by the first core edge
                                                       after the issuing TCK edge, response
                                                       dropped, section 6.6
Fall of ``tester_se_i`` during a burst                 No burst, section 7
Tester mode left with ``test_clk_i`` running           A tester pulse can be cut, section 7
=====================================================  =========================================

9 Phase-shifter taps
====================

Chain ``c`` takes the XOR of the five LFSR bits of its row. The table is
generated by ``rtl/gen/bgw_lb_pshift_gen.py``, which also writes
``rtl/bgw_lb_pshift_pkg.sv``. It checks that, within 1,024 shift cycles, no
chain's bit sequence repeats another chain's and none is the XOR of two other
chains' sequences, so no three chain cells of an LBIST pattern are tied.

.. include:: lbist/phase_shifter.rst

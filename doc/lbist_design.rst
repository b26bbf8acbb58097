======================================================
Bangweulu-BISR logic test subsystem: microarchitecture
======================================================

The subsystem is built from five units around ``bgw_lb_pkg``, the clock
wrappers and a second instance of ``bgw_tap``. The register file holds the
configuration and starts runs. The sequencer steps a run through its phases
one core cycle ahead of the scan clock, and the clock controller turns its
pulse requests into scan clock pulses. The decompressor and the compactor sit
on the scan clock, beside the slice's chains.

1 Units
=======

The units and their clocks are listed below. Every unit stays under 600 lines
of logic.

===================  ==================  ===================================================
Unit                 Clock               Role
===================  ==================  ===================================================
``bgw_lb_regs``      core                Registers, access rules, boot start, with the APB4
                                         slave and TAP register port of ``bgw_reg_port``
``bgw_lb_seq``       core                Quiesce, run phases, counts, compare, abort
``bgw_lb_occ``       core, drives scan   Gates, multiplexer, owners, tester capture bursts
``bgw_lb_decomp``    scan                LFSR, injection, phase shifter, chain inputs
``bgw_lb_compact``   scan                Mask, MISR, channel outputs
``bgw_tap``          TCK, core           Instance with ``StatusW = 10`` and its own IDCODE
===================  ==================  ===================================================

2 Unit interfaces
=================

2.1 Register file and sequencer
-------------------------------

``cfg_o`` (``lb_cfg_t``) holds the configuration registers and is stable
while ``BUSY`` is set, because writes to them are refused then. ``start_o`` is
a one-cycle pulse registered at the edge at which a ``START`` is performed
(or at the first edge after the core reset with ``boot_en_i`` high), and only
after the register file has checked the mode and the ranges. ``abort_o`` is a
one-cycle pulse registered at the edge at which an ``ABORT`` is performed,
and the sequencer ignores it while no run is active and from the edge at
which the run's compare is registered.
The register file treats itself as busy from the edge of ``start_o`` until
``status_i.busy`` has risen and fallen again, so no write lands between the
command and the sequencer's first busy cycle.

``status_i`` (``lb_seq_status_t``) is registered in the sequencer.
``busy`` is high from the edge after ``start_o`` to the edge at which the run
ends. ``done`` is a one-cycle pulse in the cycle after that edge, with
``pass``, ``fail``, ``aborted`` and ``err`` valid in the same cycle. The
register file sets ``STATUS`` and ``IRQ_STATUS`` from that pulse, so the
sequencer sets its end state at edge ``E+1`` and ``done`` is seen by the
register file at ``E+2``. ``patterns_done`` and ``cycles`` are live counts,
cleared by ``start_i``.

2.2 Sequencer and clock controller
----------------------------------

``take_o`` is a one-cycle pulse registered at ``e0``. The clock controller
clears its functional owner and raises ``test_mode_o`` at the next edge, and
moves the multiplexer to the core clock by edge ``e0+3`` if it is on the
tester clock. A take can meet the hand-over that follows a tester mode's exit,
which then moves the multiplexer itself. ``pulse_o`` is registered at edge ``n-1`` for a pulse at edge
``n``, and the clock controller ORs it into the core gate's enable without a
register, so the gate's latch takes it in the low phase before edge ``n``.
``slice_taken_i`` is ``test_mode_o`` through a two-flop synchronizer without
reset, because ``test_mode_o`` falls asynchronously with the slice reset and
must survive a core reset. The two edges that the core reset synchronizer
holds the core in reset load both flops. ``slice_in_reset_i`` is the
synchronized slice reset, and it rises at the edge at which
``slice_taken_i`` falls after a slice reset. The rise of ``slice_taken_i`` is
also two edges late, which no run sees, because ``test_mode_o`` rises at
``e0+1`` or ``w+1`` and the earliest ``START`` after either is taken three
edges later (an ``ABORT`` performed at ``e0``, or a ``MODE`` write of LBIST
right after a tester mode was entered).

2.3 Sequencer and scan units
----------------------------

``scan_ctl_o`` (``lb_scan_ctl_t``) is registered at edge ``n-1`` with the
values that the table of the specification's run sequence gives for edge
``n``. The decompressor and compactor use ``lfsr_load``, ``lfsr_shift``,
``misr_clear`` and ``misr_shift`` as enables at every scan clock edge, which
only the pulses of the table produce in LBIST mode. ``scan_en`` drives
``scan_en_o`` in LBIST mode.

2.4 Register file and scan units
--------------------------------

``mode_o`` and ``mask_o`` are core registers read by the scan units without
synchronization. They change only while no run is active and, for the tester
modes, while ``test_clk_i`` is low, so the paths are timed as one clock in
LBIST mode and are false paths in the tester modes. The one exception is a
slice reset, which holds the slice's registers in reset. ``mode_o`` then shows
a tester mode as functional from the edge at which ``slice_in_reset_i`` rises,
one edge before ``MODE`` itself is cleared, so that a read and the scan units
agree with the specification's window of a slice reset.

``mode_o`` is a register of its own beside ``MODE``, loaded with the next
value of ``MODE`` and carrying the mask already, so the scan units see no
logic between a register and their mode. Its mask needs the value that
``slice_in_reset_i`` takes at the next edge, which is the first stage of the
clock controller's slice-reset synchronizer. The register file takes
``slice_rst_ni`` and holds a copy of that stage (the slice's reset
synchronizer and one flop, on the core clock and the core reset, as in the
clock controller). The read of ``MODE`` masks ``MODE`` with
``slice_in_reset_i`` itself, and an assertion checks that the two agree at
every edge. A slice reset that falls inside the setup window of a core edge
can be counted at that edge by one copy and at the next by the other, so the
scan units may then take the mask one edge earlier or later than the core
side. The specification counts edges from the fall, and such a fall has no
single first edge after it.

3 Clocking
==========

The scan clock is ``bgw_clk_mux`` over two ``bgw_clk_gate`` instances, one on
``clk_i`` and one on ``test_clk_i``. The core gate's enable is the OR of the
functional owner (a slice-domain register), the sequencer's ``pulse_o`` and
the capture burst's pulse register. The tester gate's enable is a core
register that is set only while a tester mode owns the clock and no burst
runs. The slice-domain registers (functional owner, multiplexer select and
``test_mode_o``) are reset by the slice reset released on ``clk_i`` and change
only on strobes from core-domain state, which a core reset holds at zero, so
they keep their values through a core reset.

The core reset of ``bgw_lbist_top`` comes from ``bgw_rst_sync_edge``, a
wrapper that passes both edges of ``rst_ni`` through two flops of ``clk_i``,
so it asserts and releases only just after a rising edge of ``clk_i``. It
resets the register file, the sequencer, the clock controller, the TAP's core
side and the scan units. Every register from which a slice-side strobe, a
gate enable or the multiplexer select is computed (the sequencer's take and
pulse, the burst and select strobes, the tester gate's enable, and the mode,
configuration, start and abort registers and the TAP requests before them)
is therefore cleared at a clock edge, with a whole cycle before the next edge
that uses it. The TAP's status crossing is not reset by the core reset. Both
its halves take the TAP reset, so a core reset alone leaves it carrying the
core's reset status, and its core half drives nothing but the crossing. Its
core half loads the status word straight from the registers at the take,
because every bit of the word, the reset included, changes only just after a
rising edge of ``clk_i``. The asynchronous clear of the earlier revision could change one
of them inside the setup window of an edge and leave ``test_mode_o``, the
functional owner or the select metastable, or cut a pulse in a gate's latch.
The release is at the same edge as that of ``bgw_rst_sync``. A synchronous
assert delays every reset action by two edges, which the specification's
section 3.2 states as the edge ``r``; the run and tester edge schedules are
unchanged. The tester gate's enable still turns off at an edge of ``clk_i``,
not of ``test_clk_i``, so the tester protocol keeps ``test_clk_i`` without a
rising edge while ``rst_ni`` is low.

4 Test plan
===========

4.1 Testbench
-------------

The harness ``tb_lbist`` holds ``bgw_lbist_top``, the slice model, a quiesce
responder and a clock monitor. The tests are cocotb tests that drive APB with
cocotbext-apb, the TAP with cocotbext-jtag and the tester pins with a tester
driver, and compare against the Python model in ``dv/model/``. The model and
the tests are written from the interface specification only.

4.2 Slice model
---------------

The slice model has 256 chains. Chain ``c`` is ``len_c = MaxLen - ((5c) mod
11)`` cells long, where ``MaxLen`` is a harness parameter, so lengths differ
and most chains are shorter than a shift length of ``MaxLen``. Cell ``j`` of
chain ``c`` is counted from the scan input (cell 0) to the scan output (cell
``len_c - 1``), which drives ``chain_so_i[c]``. Cells are also numbered flat,
``i = sum of len_c' for c' < c, plus j``, over ``Ncell`` cells.

At a rising edge of ``scan_clk_o`` with ``scan_en_o`` high, every chain
shifts: cell 0 takes ``chain_si_o[c]`` and cell ``j`` takes cell ``j-1``. With
``scan_en_o`` low, every cell captures

``v'(i) = r(i) XOR r((i + 1) mod Ncell) XOR (r((7i + 3) mod Ncell) AND r((13i + 5) mod Ncell))``

where ``r(k)`` is the value of cell ``k`` as the logic sees it. ``r(k)`` is
zero for a cell of an X chain (the slice's X-bounding), and otherwise the
cell's value, changed by a transition fault as below. While ``test_mode_o``
is low the cells hold. ``slice_rst_ni`` low clears every cell.

The faults are the following.

- Stuck-at ``v`` at cell ``i``: a capture loads ``v`` into cell ``i``. Shifts
  and reads of the cell are not affected.
- Slow-to-rise (slow-to-fall) at cell ``i``: if the cell's value rose (fell)
  at a scan clock edge exactly one core period before the present capture
  edge, ``r(i)`` is the value before that change. So the fault shows only
  between two capture pulses on consecutive core edges, which needs ``K`` of
  2 or more.
- X chain ``c``: every capture loads each cell of chain ``c`` with an unknown
  value (a value drawn from the test's X seed, or ``x``), and the logic reads
  its cells as zero. Its cells shift normally.
- Broken chain ``c`` at cell ``j``: at a shift, cell ``j`` takes 0 instead of
  its scan input.

The quiesce responder counts functional pulses of ``scan_clk_o`` after
``quiesce_req_o`` rises and raises ``quiesce_ack_i`` after a programmable
number of them, so its acknowledge never comes if the slice's clock stops
first. It lowers the acknowledge when the request falls.

The clock monitor measures every high and low phase of ``scan_clk_o`` and
fails on a high phase shorter than the high phase of the clock that produced
it, and on a low phase shorter than half a period of ``clk_i``, in every test.

The edge monitor (``bgw_lb_edge_monitor``, beside the clock monitor) reads the
clock controller by hierarchical reference and fails, in every test, when the
core gate's enable, the multiplexer select, the slice-side state or the
strobes into it change other than in the time step of a rising edge of
``clk_i`` (the fall of the slice reset excepted, which the specification
allows), when the tester gate's enable changes other than at such an edge or
less than 1 ns before a rising edge of ``test_clk_i`` (a slice reset
excepted), and when ``test_clk_i`` rises while ``rst_ni`` is low in a tester
mode. Its errors add to the clock monitor's count. The tester driver keeps the
last rule: it raises ``test_clk_i`` only one core cycle after ``rst_ni`` is
high.

4.3 Cover points
----------------

Every test checks the signature, ``PASS`` and ``CYCLES`` against the model.
The tests cover at least: a good slice at several seeds, dividers 1, 2, 4 and
8, ``K`` from 1 to 4, short and long shifts; stuck-at and transition faults
with the MISR equal to the model's faulty signature, and transition faults
caught only with ``K`` of 2 or more; a masked X chain under two X values; the
interval signature of a shorter run; abort at each phase; each error of the
specification's section 8; a core, slice and TAP reset alone at each phase,
with an access in the first cycle after each; APB and TAP in the same cycle;
STATUS captured through the TAP while runs end and ``MODE`` changes, with a
synchronizer model that resolves each changing bit at random (suite
``lbist_tap_status``); a random start state; the boot run twice with different X values; the tester
modes with encoded patterns, capture and unload, bypass with a broken chain,
mode changes and resets in a tester mode; and the review findings LR-1 to
LR-5.
The cases that a reading found the specification had left open, and that it
now decides (sections 6.4, 6.6, 7 and 8), have one test each in
``test_lbist_gaps`` (suite ``lbist_gaps``), and the TAP reset after an
access's issuing TCK edge has one more at ``bgw_top``, in ``test_top_tap``.

The cover points are bound into ``bgw_lbist_top`` and are built only in the
harness (``dv/tb/bgw_cover_lbist.sv``). A reset is counted in the phase that
``STATUS.PHASE`` shows when its pin falls, and an abort in the phase of the
edge at which it is performed. ``make coverage-lbist`` fails if any of them,
or any cover point of the units or of the TAP (``dv/tb/bgw_cover_tap.sv``,
bound into every ``bgw_tap``), is not hit, or if a file that
``bgw_lbist_top`` builds is under 90% of its lines or branches, the shared
``bgw_tap.sv``, ``bgw_tap_core.sv``, ``bgw_sync.sv``, ``bgw_rst_sync.sv`` and
``bgw_reg_port.sv`` included. The points are listed below.

================  ===========================================================
Group             Points
================  ===========================================================
Outcome           Pass, fail, aborted, ``TIMEOUT`` and ``SLICE_RESET``
Completed runs    ``D`` of 1, 2, 4 and 8, ``K`` of 1 to 4, ``G`` of 2 and 15,
                  ``S`` of 4 or less and of 1,024, ``P`` of 1, a fail with
                  ``K`` of 2 or more, a pass with chains masked
Abort             While idle, in each of the nine run phases, with the
                  acknowledge
Errors            ``MODE``, ``RANGE``, a write refused while ``BUSY`` from APB
                  and from the TAP, an APB write of a tester mode
Resets            Core, slice and TAP reset alone in each run phase and in a
                  tester mode, an access in the first cycle after each
Meeting requests  APB and TAP in the same cycle, both writing one register
Boot              Boot run started and passed
Tester modes      Entry, change, exit, capture bursts in both modes, LFSR
                  clear, channel injection, bypass shift, a tester mode
                  written during a slice reset
Review findings   LR-1 clocked and skipped handshake, LR-2 core reset with the
                  slice taken and on the tester clock, LR-3 boot run with a
                  mask, LR-4 acknowledge after 100 or more cycles, LR-5 loads
                  through the phase shifter
================  ===========================================================

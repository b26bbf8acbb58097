=====================================
Register file and session scheduler
=====================================

``bgw_regs`` holds the register map, serves the APB slave and the TAP's
register-access port, and runs every command. It is built from four modules:
``bgw_reg_port`` (the APB slave, the TAP port and their arbitration, shared
with the logic test subsystem's register file), ``bgw_regs`` (address decode,
configuration registers, interrupt and repair window), ``bgw_sched`` (command
sequencing, sessions, repair commands, abort and boot) and
``bgw_sched_track`` (session boundaries on the test path and the ``CYCLES``
count).

1 Register access
=================

1.1 Ports and arbitration
-------------------------

The APB request (write, address, data and whether every strobe is set) is
registered in the setup phase, and the access is performed from those
registers in the first cycle of the access phase. The read word, the error and
the ready are registered in that cycle, and ``prdata_o``, ``pslverr_o`` and
``pready_o`` are those registers, so the transfer completes in the next cycle.
No APB input reaches logic beyond a register, and no path runs from an APB
input to an APB output. The access phase is still high in the completing
cycle, so the ready register keeps a new request from being taken until the
next setup phase. The request and response registers are cleared by the core
reset, so no transfer completes while the core is in reset. A transfer whose
setup phase fell in the reset is registered in the first cycle of its access
phase after the reset and takes one more wait state.

A TAP request (``tap_req_i.valid``, held until the response) is performed in a
cycle in which APB performs nothing, and its response is registered, so
``tap_rsp_o.ready`` pulses in the following cycle. The TAP port is not served
in the cycle that carries its own response. When an APB access phase and a TAP
request meet, the APB access is performed first and the TAP access in the next
free cycle, which is the next cycle for an ordinary register because the APB
transfer spends that cycle completing. Both ports
share one address decoder for the access rules and obey the same rules, and the TAP gets
``err`` where APB gets ``PSLVERR``.

1.2 Access rules
----------------

The cases that complete with an error are listed below. They change nothing,
with the one exception noted.

==============================================================  ================
Access                                                          Kind
==============================================================  ================
Offset not in the map, or with bits 1:0 not zero                Read or write
Window access to a macro above 135                              Read or write
``ID``, ``STATUS``, ``ERROR``, ``CYCLES``, ``SUMMARY``, window  Write
APB transfer with ``pstrb_i`` other than ``0xF``                Write
``CMD`` with a word other than 1 to 4                           Write
``CMD`` with 1, 2 or 3 while ``BUSY``                           Write
``CTRL``, ``GROUP_MASK``, ``BG_MASK``, ``PROG_LEN``, ``ELEM``   Write while busy
``CMD`` with 1 or 3 while idle and the image is not valid       Write
==============================================================  ================

The last case is the exception. It sets ``ERROR.CODE`` to ``IMAGE_VALID``,
``STATUS.ERROR`` and ``IRQ_STATUS.ERROR``. ``CMD`` compares the whole written
word.

``BUSY`` as seen by these rules includes the first cycle after the core reset
when ``boot_en_i`` is high in that cycle. Read data of an access with an error
is zero.

1.3 Repair window
-----------------

A window read at ``0x2000 + 32 * m + 4 * k`` registers ``win_macro_o = m`` and
``win_word_o = k`` and raises ``win_req_o`` in the cycle after the access
starts. The data is registered when ``win_ack_i`` arrives, into the APB read
data register or the TAP response, and the read completes in the next cycle on
either port. An APB window read that finds the window busy is retried in every
cycle of its access phase. With an acknowledge at most 14
cycles after the request, an APB window read completes within 16 cycles of its
access phase when no TAP window read is in progress. One window request is outstanding at a time, so an
APB window read that meets a TAP window read already issued waits for it and
completes within 30 cycles of its access phase.

2 Commands
==========

2.1 Sequencing
--------------

An accepted ``RUN``, ``FUSE_LOAD`` or ``FUSE_PROGRAM`` sets ``BUSY`` in the
next cycle and clears ``DONE``, ``ABORTED``, ``ERROR`` and ``STATUS.ERROR``.
``RUN`` also clears ``PASS`` and ``SUMMARY``. ``ABORT`` clears nothing. When
the command has finished, ``BUSY`` clears and ``DONE`` and ``IRQ_STATUS.DONE``
are set in the same cycle, together with ``IRQ_STATUS.ERROR`` when ``ERROR``
is not ``NONE`` and, after a run, ``IRQ_STATUS.IRREPARABLE`` when a macro of
the run ended irreparable. ``ERROR`` keeps the first error that the repair unit
reports during a command.

The scheduler sends one command at a time to the repair unit and waits for
``done_i`` before the next. ``FUSE_LOAD`` issues ``Load`` and
``FUSE_PROGRAM`` issues ``Program``.

2.2 Run
-------

A run visits the groups of ``GROUP_MASK`` in ascending order. A group is
prepared when all of the following hold: no command is in flight at the repair
unit, no start is waiting for the engine, fewer than two prepared sessions are
still open, every closed session has been merged, and ``idle_free_i`` is high
on all eight slots. ``Prepare(g)`` is then issued, and on its ``done_i``
without an error the session is offered to the engine on ``start_valid_o``.
The engine takes one start while a session runs, so the next group is
prepared and started during the current session and follows it with no idle
cycle.

A ``Prepare`` that ends with an error has failed its chain update and opened
no collection bank. The session is then neither queued nor offered to the
engine, and the next group or queued retest is prepared as if ``g`` had not
been in the mask. The error is kept in ``ERROR`` like any other, and a flag
of the run keeps ``PASS`` and ``bisr_pass_o`` clear at its end.

When the eight markers of a session have returned on ``eos_i``, the session
is closed. A normal marker leads to ``Merge(g)`` with ``apply`` set to
``CTRL.REPAIR_EN`` as sampled when the run was accepted (set during the boot
sequence). A ``Merge`` that reports ``new_spares`` with ``apply`` set and no
error queues a retest of ``g``. Queued retests are prepared in ascending group
order ahead of every group of the mask that has not yet been prepared. A group
prepared during the session that produced the retest therefore runs before
the retest. ``SUMMARY`` collects ``any_fault``, ``new_spares`` with ``apply``,
and ``irreparable`` over every ``Merge`` of the run, and ``RETESTS`` counts the
retest sessions handed to the engine, saturating at 255.

Every retest round consumes at least one spare of the group, so a group is
retested at most 64 times. The scheduler stops queuing retests after 1,088 in
one run (136 macros of 8 spares) and asserts that this limit is never reached.
``PASS`` is set at the end of a run that was not aborted, in which no
``Prepare`` failed and no ``Merge`` reported ``irreparable``.

2.3 Cycle count
---------------

``bgw_sched_track`` marks the first operation of a session as the first cycle
with ``valid`` on ``test_req_i`` after a marker (or after reset), and stamps
it from a free-running 32-bit counter. The stamp travels in a two-entry queue
with the session's marker and is taken out when the marker returns on
``fail_i``. For a normal marker, ``CYCLES`` is loaded one cycle later with the
distance from the first operation to the returned marker, both cycles
included. An abort marker leaves ``CYCLES`` unchanged.

A marker with no operation of its session before it (``BG_MASK = 0``) is
stamped with the counter's next value, which is the value the counter holds
in the cycle after the marker. The count of such a session is then the
return latency alone, whatever ran before it.

2.4 Abort
---------

``ABORT`` while busy with a run starts the abort sequence. Prepared sessions
that are not started are dropped from the start port, and no further group of
the mask is prepared. The scheduler keeps the retest flag of every prepared
session in the prepared queue, and a copy of the flags of the one or two
sessions the engine holds (``live_retest_q``, oldest first). In the next cycle
(state ``AbortPulse``) ``abort_o`` pulses if the engine runs a session whose
marker has not yet appeared on ``test_req_i`` and that session is not a
retest. The engine's abort also drops a session it has taken to follow, which
then stays in the prepared queue. A running retest is left alone. When a
session that is not a retest waits behind it in the engine, the scheduler arms
``chain_armed_q`` and pulses ``abort_o`` in the cycle the retest's marker is
on ``test_req_i``. The engine has chained the next session in by then, so its
first token becomes its abort marker and it issues no operation.

The scheduler then waits (state ``AbortSettle``) until the engine is idle,
every marker seen on ``test_req_i`` has returned on ``eos_i`` and no
``Prepare`` is in flight. A running retest is waited for in the same way.

A session that was prepared but never ran still holds an open collection bank,
and only a marker can close it. The scheduler starts the oldest such session
(state ``AbortCleanStart``). A retest runs in full. For any other session
``abort_o`` pulses in the cycle the engine takes the start. The engine counts a
start taken in the abort cycle as taken before the abort, so the session issues
no operation and its abort marker, in the next cycle, frees the bank. Each such
session is followed by the same settling wait as the first abort, so a second
leftover session is handled the same way. ``RETESTS`` counts a retest when the
engine first takes it, and a flag of each queue entry keeps a retest that was
dropped and started again from being counted twice.

Every session closed by an abort marker gets ``Abort(g)``, and every session
closed normally after the abort gets ``Merge(g)`` with ``apply`` clear. The
``apply`` flag of a session is fixed when its markers return and is kept with
it in the closed queue, so an ``ABORT`` decides it at a fixed cycle, whether
the repair unit is idle, busy with a ``Prepare`` or still merging an earlier
group. A ``Merge`` with ``apply`` set completes as issued after an abort, and
when it applies new spares it still queues the group's retest. Retests queued
before the abort are kept.

Once the queues of the aborted sessions are empty (state ``AbortDrain``), the
scheduler moves to ``AbortRetest`` if a retest is queued and prepares and
starts the retests as in a run. Their merges have ``apply`` clear, so they
queue nothing further. Every ``ABORT`` after the first is ignored until
``BUSY`` clears, in every state of the sequence. ``BUSY`` clears once the
queues are empty, and ``ABORTED`` and ``DONE`` are set.

``ABORT`` during ``FUSE_LOAD`` or ``FUSE_PROGRAM`` skips the repair command if
it has not been issued yet, which includes an ``ABORT`` taken in the cycle the
command would have been issued. A command already issued runs to its end, because
the repair unit has no abort input, and ``ABORTED`` is then set.

2.5 Boot
--------

The boot sequence starts when ``boot_en_i`` is high in the first cycle after
the core reset. ``BUSY`` is high from that cycle. The sequence issues ``Load``
and then runs all 17 groups with ``apply`` set, using the register contents,
which still hold their reset values because every write to them is refused
while busy. At its end ``BOOT_DONE``, ``DONE`` and ``IRQ_STATUS.DONE`` are set
and ``bisr_done_o`` rises with ``bisr_pass_o`` equal to ``PASS``. Both hold
until the next core reset. An abort during the boot sequence ends it with
``bisr_done_o`` high and ``bisr_pass_o`` low.

3 Status outputs
================

The status towards the TAP is registered once in the core domain, and its
bits are listed below.

===  =================
Bit  Source
===  =================
0    ``STATUS.BUSY``
1    ``STATUS.DONE``
2    ``STATUS.PASS``
3    ``IMAGE_VALID``
4    ``STATUS.ERROR``
5    ``BOOT_DONE``
6    ``bisr_done_o``
7    ``bisr_pass_o``
===  =================

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. A write of one to an
``IRQ_STATUS`` bit clears it unless its event occurs in the same cycle.

4 Timing
========

The APB inputs end at the request registers, and the APB outputs are
registers, so an integrator's input and output delays meet no logic of the
block. The port selection, one address decoder shared by both ports, the
access rules and the read multiplexer lie between the request registers and
the response registers and write enables of the next cycle.
The cycle count subtracts in the cycle after the
marker returns and the time base only increments, so no path holds more than
one 32-bit adder. The stamp of a session without operations takes the
increment's result through the stamp multiplexer, ahead of the stamp queue's
registers, and never reaches the subtraction.

A synthesis run of ``bgw_regs`` alone (``make synth-units``) at the ASAP7
slow corner (RVT cells) with the block's constraints (1,667 ps clock, 500 ps
input and output delays on the APB ports) gave the results below. The estimate
includes the layout's wires, clock tree and port buffers, while the ideal
figure counts wires by fan-out alone before any repair. The worst paths lie on
the time base's increment, the stamp queue's input and the cycle count's
subtraction in ``bgw_sched_track``. Their ideal slack has moved by tens of
picoseconds between runs of nearly the same RTL, because synthesis spends
spare time on area.

=================================  ==============================================
Item                               Result
=================================  ==============================================
Cells, of them registers           3,414, 884
Worst path, estimate               ``u_track.now_q`` to ``u_track.cycles_q``
Worst slack, estimate              +15 ps
Worst path, ideal                  ``u_track.now_q`` to ``u_track.fifo_q``
Worst slack, ideal                 -78 ps
APB response register to output    +782 ps
=================================  ==============================================

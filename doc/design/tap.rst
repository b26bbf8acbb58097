==================
Test access port
==================

``bgw_tap`` holds the IEEE 1149.1 controller, the instruction register and the
data registers in the ``tck_i`` domain, and ``bgw_tap_core`` holds the core
side of the register-access handshake. The two halves exchange one request
level and one acknowledge level through ``bgw_sync``, with the payload held
stable from issue to acknowledge. The status word takes a second crossing of
its own inside ``bgw_tap`` (section 3).

1 Test clock side
=================

The controller state, the instruction register and the shift register change
on the rising edge of ``tck_i``. ``tdo_o`` and ``tdo_en_o`` are registered on
the falling edge. One 48-bit shift register serves every data register, and
only its low 32 bits (IDCODE), 8 bits (STATUS) or bit 0 (BYPASS) shift for the
shorter ones.

The register-access handshake keeps three state bits, listed below.

==================  ========================================================
Register            Meaning
==================  ========================================================
``req_q``           Request level towards the core
``pending_q``       An issued access has not completed its four phases
``capture_done_q``  ``done`` as seen by the last Capture-DR of REG_ACCESS
==================  ========================================================

``done`` is ``!pending_q && !ack``, where ``ack`` is the synchronized
acknowledge. An access is issued in Update-DR when the issue bit is set and
``capture_done_q`` is set, so a scan that captured ``done = 0`` never issues.
The payload (write, address, data) carries no reset and is loaded only on
issue, and the core side loads its result (error, read data) only on
completion, so a reset of either domain cannot change a value the other domain
is about to sample. The result kept on the test clock side is cleared by a TAP
reset, because Capture-DR loads it while no access has completed yet.

2 Core side
===========

``bgw_tap_core`` moves through five states, listed below.

==========  ================================================================
State       Action
==========  ================================================================
``Arm``     After reset, wait three cycles for the request synchronizer
``Stale``   A request already high after the wait is answered with an
            error 64 cycles after the reset
``Idle``    Wait for a rising request, then capture the payload
``Access``  Hold the register request until the register file answers
``Ack``     Hold the acknowledge until the request falls
==========  ================================================================

A TAP reset drops the request while the core may still be in ``Access``. The
access then completes with its response dropped, and a request that rose again
in the meantime is taken as a new access once the old one has finished. The
64-cycle delay of the error answer lets the test clock side see the reset's
drop of the acknowledge before it can rise again, for test clocks down to a
twentieth of the core clock.

3 Status crossing
=================

The status word crosses as one held word with a toggle request and
acknowledge, each through ``bgw_sync``. Its registers are listed below.

==================  =====  ======================================================
Register            Clock  Meaning
==================  =====  ======================================================
``status_word_q``   core   Word held for the test clock side, no reset
``status_req_q``    core   Toggles when a new word is held
``status_ack_q``    TCK    Follows the synchronized request
``status_tck_q``    TCK    Word that Capture-DR of STATUS loads
==================  =====  ======================================================

The core side takes a word at every core edge at which the synchronized
acknowledge equals the request. At that edge it loads ``status_word_q``
straight from ``status_i`` and toggles the request. The test clock side loads
``status_tck_q`` at the edge at which the synchronized request differs from
``status_ack_q``, the second or third TCK edge after the first one that
follows the take, and the acknowledge toggles at the same edge. The core
takes the next word at the second or third core edge after the first one
that follows the acknowledge, more than 2 and at most 4 core cycles after it.

The core half of a round trip ends before the next TCK edge as long as 4
core cycles are shorter than one TCK cycle, which holds for TCK at 50 MHz
against the 600 MHz core clock. A round trip is then 3 or 4 TCK cycles, and
the word is stable for more than 2 TCK cycles before and 2 core cycles after
the edge that takes it, so only the request bit can resolve on either
side of an edge. The age bounds of the interface specification (section 8.4)
follow from these counts. Capture-DR shows the copy loaded at one of the
four TCK edges before it, and the word of that load was taken more than 2 and
at most 4 core cycles after the load 3 or 4 TCK edges earlier.

``status_i`` is sampled only at the take. Both tops reset their core through
``bgw_rst_sync_edge``, so every bit of ``status_i`` comes from registers of
``clk_i`` that change only just after a rising edge of ``clk_i``, a reset
included. Each take therefore loads a word that the core held in one cycle.

Both halves are reset by the TAP reset, the core half through a
``bgw_rst_sync`` of its own on ``clk_i``. When only one side of a toggle
handshake is reset, a toggle can still be in the synchronizer of the other
side and be acted on after the reset. The side that was reset cannot tell
when that has passed without a wait that depends on the TCK frequency. With
both sides and both synchronizers reset together nothing is in flight after a
TAP reset, and a core reset alone leaves the handshake running on the core's
reset status. The word registers carry no reset. The core side takes its
first word at the first core edge after the reset, together with the first
request, so the test clock side never takes a word from before the reset.

4 Assertions
============

The TAP side asserts that the request is held until acknowledged, that no
access is issued while one is pending and that the payload is stable while
requested. The core side asserts that the register request is held and stable
until answered and that the acknowledge falls after the request. For the
status crossing, the test clock side asserts that the held word is stable at
the edge that takes it, and the core side that the word does not change while
a request is outstanding.

A zero-delay simulation with ``bgw_sync`` resolves every bit of a word at the
same edge, so it cannot show a word split across two TCK cycles.
``dv/tb/bgw_sync_metastable.sv`` is a model of ``bgw_sync`` under the same name
and ports, used only by the suites ``tap_status_tb`` and ``lbist_tap_status``,
in which each bit that changes keeps its old value for one more destination
cycle on a seeded draw (``+sync_seed``). Their tests poll STATUS with chained
scans while runs start and end, while ``MODE`` changes and across a TAP reset
and a core reset, and check every capture against the values that the
specification lets the status hold within the capture's age bounds.

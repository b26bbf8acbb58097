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

===================  =====  =====================================================
Register             Clock  Meaning
===================  =====  =====================================================
``status_first_q``   core   Status sampled every cycle
``status_second_q``  core   The sample of the cycle before
``status_word_q``    core   Word held for the test clock side, no reset
``status_req_q``     core   Toggles when a new word is held
``status_ack_q``     TCK    Follows the synchronized request
``status_tck_q``     TCK    Word that Capture-DR of STATUS loads
===================  =====  =====================================================

The core side takes a word when the synchronized acknowledge equals the
request and the two samples agree. At that edge it loads ``status_word_q``
from ``status_second_q`` and toggles the request. The test clock side loads
``status_tck_q`` at the edge at which the synchronized request differs from
``status_ack_q``, the third or fourth TCK edge after the word was loaded, and
the acknowledge toggles at the same edge. The core loads the next word two or
three core edges after it sees the acknowledge. The word is therefore stable
for at least one TCK cycle before and two core cycles after the edge that
takes it, and only the request bit can resolve on either side of an edge. A
round trip is 3 or 4 TCK cycles while the core half of it fits in one TCK
cycle, which holds for TCK at 50 MHz against the 600 MHz core clock.

Both halves are reset by the TAP reset, the core half through a
``bgw_rst_sync`` of its own on ``clk_i``. When only one side of a toggle
handshake is reset, a toggle can still be in the synchronizer of the other
side and be acted on after the reset. The side that was reset cannot tell
when that has passed without a wait that depends on the TCK frequency. With
both sides and both synchronizers reset together nothing is in flight after a
TAP reset, and a core reset alone leaves the handshake running on the core's
reset status. The word registers carry no reset, and the core side loads
``status_word_q`` before its first request after a reset, so the test clock
side never takes a word from before it.

The two samples must agree because the core reset of ``bgw_top`` asserts
asynchronously. A sample taken as the status registers reset can mix old and
reset bits or go metastable. Such a sample differs from the one after it
unless it is a clean word, so it is never taken, and the second stage gives a
metastable sample a full cycle to resolve. The check delays a take by one core
cycle after each change of the status. ``bgw_lbist_top`` resets its core only
at edges and needs no such check, but shares the module.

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

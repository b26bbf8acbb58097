==================
Test access port
==================

``bgw_tap`` holds the IEEE 1149.1 controller, the instruction register and the
data registers in the ``tck_i`` domain, and ``bgw_tap_core`` holds the core
side of the register-access handshake. The two halves exchange one request
level and one acknowledge level through ``bgw_sync``, with the payload held
stable from issue to acknowledge.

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

3 Assertions
============

The TAP side asserts that the request is held until acknowledged, that no
access is issued while one is pending and that the payload is stable while
requested. The core side asserts that the register request is held and stable
until answered and that the acknowledge falls after the request.

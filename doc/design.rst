==================================
Bangweulu-BISR microarchitecture
==================================

The block is built from seven units around one shared package. The register
file and scheduler start sessions on the March engine, which broadcasts one
test request per cycle to the collars. The collars return reduced fail reports
to eight collection units, whose frozen banks are analyzed by eight analyzers.
The repair unit keeps the repair image, shifts the repair chains and reads and
programs the fuse store. The TAP reaches the register file through a
handshake into the core clock domain.

1 Unit interfaces
=================

1.1 Scheduler and March engine
------------------------------

``start_valid_o``/``start_ready_i`` carry one session start with its group.
The engine accepts a start while idle, and also one start while a session
runs, which then begins in the cycle after the running session's last
operation. ``abort_o`` is a one-cycle pulse. It acts on the oldest accepted
session whose marker has not yet been issued, counting a start accepted in the
same cycle, and the next cycle carries that session's abort marker. Any other
accepted start is dropped without a marker. ``busy_o`` is high from the cycle
after a start is accepted through the cycle in which its marker is on
``req_o``.

1.2 Collection banks
--------------------

Each collection unit has two banks, each free, pending, open or frozen.
``spares_valid_i`` writes ``spares_i`` into the pending bank if there is one,
and otherwise makes a free bank pending, clearing its contents. The pending
bank opens at the marker that closes the open bank, or at once when no bank is
open. Reports are stored into the open bank. A marker closes the open bank. A
normal marker freezes it, and an abort marker frees it. ``idle_free_o`` is high
while a bank is free or pending and no marker is on ``fail_i`` or inside the
collection pipeline, so the scheduler issues ``Prepare`` for a session only
then. ``bank_valid_o`` is high while a frozen bank waits, the
oldest first, and ``bank_release_i`` frees it.

1.3 Analysis result
-------------------

``bgw_analyze`` raises ``bank_release_o`` for one cycle once it has loaded a
frozen bank, and holds ``result_valid_o`` and ``result_o`` until
``result_ready_i``. A new bank is not loaded while a result is held.

1.4 Repair commands
-------------------

The scheduler issues one command at a time to ``bgw_repair`` over
``cmd_valid_i``/``cmd_ready_o``, with ``cmd_i``, ``cmd_group_i`` and
``cmd_apply_i`` held while valid. The repair unit pulses ``done_o`` for one
cycle when the command has finished, with ``status_o`` valid in that cycle.
The commands are listed below.

===========  ===============================================================
Command      Action
===========  ===============================================================
``Load``     Clear the image, mark every chain out of step, load all fuse
             entries, set the image valid, shift and update every chain
``Prepare``  Shift and update the group's chain if it is out of step, then
             write ``ar``, ``ac`` and the macro number of each slot into
             collection, all eight in one cycle in which every slot's
             ``idle_free_o`` is high
``Merge``    Take the eight analysis results of the group, record each
             outcome, and with ``cmd_apply_i`` place new spares into the next
             free slots and shift and update the chain if a spare was added
``Program``  Append every enabled, unfused slot to the fuse store
``Abort``    Record the outcome ``ABORTED`` for the group's eight macros
===========  ===============================================================

``status_o.new_spares`` reports that ``Merge`` added a spare,
``status_o.irreparable`` that a macro of the group ended irreparable and
``status_o.any_fault`` that a macro of the group had a fault. ``status_o.err``
with ``code`` and ``entry`` reports an error.

1.5 Repair window
-----------------

``win_req_o`` is held with ``win_macro_o`` and ``win_word_o`` until
``win_ack_i`` is high for one cycle with ``win_rdata_i``. The repair unit must
acknowledge within 14 cycles. One APB and one TAP window read can wait in
turn, so the register file meets the 32-cycle bound of the interface
specification.

1.6 TAP requests
----------------

``bgw_tap`` raises ``reg_req_o.valid`` in the core domain and holds the request
until ``reg_rsp_i.ready`` is high for one cycle with ``err`` and ``rdata``. The
register file treats the request like an APB access.

2 Session length
================

A session issues one operation per cycle, so its operations take
``ops = |BG_MASK| * sum over elements of (last_op + 1) * N`` cycles, with no
cycle added at element, direction, background or session boundaries. The
overhead is the return of the last operation's marker through the collar,
which the ``CYCLES`` register includes.

.. math::

   OVERHEAD(Depth) = L = Depth + ReadLatMax + 3 + Depth

The request passes ``Depth`` register stages on its way to the collar (a collar
with a shorter read latency adds ``ReadLatMax - ReadLat`` more), the read data
returns ``ReadLat`` cycles after the macro sees the read, the compare and
reduction take three stages, and the report passes ``Depth`` stages back. With
the slice's ``ReadLatMax`` of 2 the overhead is listed below.

=====  ========  ==========================  ==========================
Depth  Overhead  March C-, data group         March C-, tag group
=====  ========  ==========================  ==========================
1      7         10,247                      20,487
2      9         10,249                      20,489
3      11        10,251                      20,491
=====  ========  ==========================  ==========================

3 Unit descriptions
===================

Each unit is described in its own section under ``doc/design/``, listed below.

======================  =====================================================
File                    Unit
======================  =====================================================
``design/regs.rst``     Register file, scheduler and boot (``bgw_regs``)
``design/march.rst``    March engine (``bgw_march``)
``design/collar.rst``   Collar (``bgw_collar``)
``design/collect.rst``  Collection (``bgw_collect``)
``design/analyze.rst``  Analyzer (``bgw_analyze``)
``design/repair.rst``   Repair unit (``bgw_repair``)
``design/tap.rst``      Test access port (``bgw_tap``)
======================  =====================================================

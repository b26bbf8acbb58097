=============
March engine
=============

``bgw_march`` turns the sixteen element descriptors into one test request per
cycle. A session token names one operation: the background, the element, the
position in the element's word order and the operation within the word. The
token after the one being issued waits in a stage register, and the request
register ``req_o`` is loaded from the issued token through the address mapping.
The next element's descriptor is read from the program into its own register
while the current element runs, so every boundary between elements,
directions, backgrounds and sessions costs no cycle.

1 Ports
=======

The ports are listed below. All outputs come from registers except
``start_ready_o``, which is the inverse of the pending-start register.

===================  ====  ========  =============================================
Port                 Dir   Width     Description
===================  ====  ========  =============================================
``clk_i``            in    1         Core clock
``rst_ni``           in    1         Core reset, active low
``prog_i``           in    16 x 22   Element descriptors, ``bgw_elem_t``
``last_elem_i``      in    4         Index of the last element (``PROG_LEN``)
``bg_mask_i``        in    4         Backgrounds to run, bit per background
``start_valid_i``    in    1         Start request
``start_ready_o``    out   1         High while no start is pending
``start_group_i``    in    5         Group of the session to start
``abort_i``          in    1         Abort, one-cycle pulse
``req_o``            out   24        Test request, ``bgw_test_req_t``
``busy_o``           out   1         A session is running or pending
===================  ====  ========  =============================================

2 Operation stream
==================

2.1 Order of operations
-----------------------

A session runs four nested loops. From the outside in they are the selected
backgrounds in ascending bit order, the elements 0 to ``last_elem_i``, the
positions 0 to N - 1 of the element's word order, and the operations 0 to
``last_op`` of the element. N is 2,048 for the tag group (group 16) and 1,024
for every other group. The program, the element count and the background mask
are read from the inputs during the session. The register file refuses writes
to them while it is busy, so a session always runs the program that was in
place when it started.

2.2 Address orders
------------------

A position ``i`` is first turned into an index ``j``, which is ``i`` for an up
element and ``N - 1 - i`` (the bitwise complement over log2 N bits) for a down
element. The index is then mapped to the word address as listed below. Order
code 3 behaves as column fast.

==============  ================================================================
Order           Word address of index ``j``
==============  ================================================================
Column fast     ``j``
Row fast        ``j`` rotated left by two bits over log2 N bits, which equals
                ``(j mod R) * 4 + j / R`` with ``R = N / 4``
Complement      ``j >> 1`` for even ``j``, ``(j >> 1) XOR (N - 1)`` for odd
                ``j``, which equals ``N - 1 - j / 2``
==============  ================================================================

Because the down direction complements the index before the mapping, it issues
exactly the up sequence in reverse.

2.3 Request fields
------------------

Every operation carries ``active = 1``, the session's group, ``valid = 1``, the
operation's write and inverse bits, the word address and the background code.
The marker (``eos = 1``) is set on the session's last operation. While no
session is active, every field except ``group`` is zero, and ``group`` keeps
the last session's value.

3 Session control
=================

3.1 Start
---------

The engine holds at most one pending start. ``start_ready_o`` is high whenever
no start is pending, both when the engine is idle and while a session runs. The
first operation of a session is issued as follows.

- A start accepted while the engine is idle, or in the cycle in which the
  running session's last operation is on ``req_o``, puts its first operation on
  ``req_o`` in the next cycle. The latency from acceptance to the first
  operation is therefore one cycle.
- A start accepted while a session still has operations to issue becomes
  pending, and its first operation follows the running session's last
  operation in the next cycle.

In both cases the first operation is in cycle ``max(a + 1, e + 1)``, where ``a``
is the cycle of acceptance and ``e`` the cycle in which the previous session's
marker is on ``req_o``. ``busy_o`` is high from the cycle after acceptance up to
and including the cycle in which the session's marker is on ``req_o``.

3.2 Abort
---------

An abort in cycle ``t`` acts on the oldest accepted session whose marker has not
yet been issued, counting a start accepted in cycle ``t`` itself. The
operation on ``req_o`` in cycle ``t`` is the last one issued. In cycle ``t + 1``
``req_o`` carries ``active = 1``, the aborted group, ``valid = 0``, ``eos = 1``
and ``abort = 1``, with all other fields zero, and the engine is idle from
cycle ``t + 2``. A start that was pending, or that was accepted in cycle ``t``
while a session ran, is dropped and gets no marker.

The cases at a session's end follow from that rule. An abort in the cycle of a
session's last operation with no start pending has no effect, because that
session's marker is already issued. With a start pending, the next session has
already taken the stage register in that cycle, so it is aborted before its
first operation and its abort marker follows the normal marker of the session
before it. An abort while the engine is idle has no effect.

3.3 Empty background mask
-------------------------

With ``bg_mask_i`` zero a session has no operation. Its only request is its
marker, with ``active = 1``, ``valid = 0``, ``eos = 1`` and ``abort = 0``, in the
cycle in which its first operation would have been issued. The marker then
closes the group's collection bank as usual.

4 Session length
================

A session occupies ``req_o`` for exactly

.. math::

   ops = |BG\_MASK| \cdot N \cdot \sum_{e=0}^{PROG\_LEN} (last\_op_e + 1)

cycles, one operation in each, and back-to-back sessions follow each other with
no idle cycle. The ``CYCLES`` register counts from the first operation on
``test_req_o`` to the marker's return on ``fail_i``, which adds the collar
round trip ``L = 2 * Depth + ReadLatMax + 3`` (the collar section gives its
derivation).

.. math::

   CYCLES = ops + L

The overhead is therefore ``L`` alone. The one cycle from start acceptance to
the first operation lies before the counted interval. The overheads at the
slice's read latencies are given below.

=====  ==================  ==================  =================================
Depth  L, ReadLatMax = 1   L, ReadLatMax = 2   March C- on a data group, ReadLatMax = 2
=====  ==================  ==================  =================================
1      6                   7                   10,247
2      8                   9                   10,249
3      10                  11                  10,251
=====  ==================  ==================  =================================

5 Implementation
================

The engine holds 110 register bits: the stage token (57 bits), the next
element's descriptor (22), the request (24), the pending start (6) and the run
flag. Synthesis kept 109 of them. The
longest path runs from the stage token through the end-of-word, end-of-element
and end-of-session compares to the next token, and holds no adder wider than
11 bits. A trial synthesis at the slow corner met the 1,667 ps clock by the
synthesis tool's estimate of the layout.

The concurrent assertions of the module are listed below.

========================  ======================================================
Assertion                 Property
========================  ======================================================
``a_no_bubble``           An operation that is not the last is followed by an
                          operation in the next cycle, unless aborted
``a_session_held``        ``active`` and ``group`` hold until the marker
``a_marker_once``         Every marker belongs to an accepted session that has
                          not yet had one
``a_idle_closed``         No session is open while ``busy_o`` is low
``a_idle_start_latency``  An idle start issues its first request one cycle later
``a_abort_next``          An abort gives the abort marker in the next cycle
``a_abort_marker``        An abort marker carries no operation
``a_idle_zero``           Fields are zero outside a session
``a_pending_running``     A start is pending only while a session runs
``m_start_held``          Assumed: a refused start is held with its group
``m_prog_stable``         Assumed: the program does not change during a session
========================  ======================================================

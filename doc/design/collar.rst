======
Collar
======

``bgw_collar`` sits beside its macro and serves two masters. It passes the
functional port through to the macro, and while its group is under test it
hands the macro to the test request instead. A selected request is retimed
towards the macro, turned into a macro access with generated write data, and
its expected data is delayed to meet the read data. The compare feeds a
three-stage reduction to the fail report, which is retimed back towards the
engine. Every stage has a fixed length, so the report of a request leaves the
collar exactly ``L`` cycles after the request arrived.

1 Parameters
============

The parameters are listed below.

==============  ========  ======================================================
Parameter       Default   Description
==============  ========  ======================================================
``Group``       0         Group of the macro, 0 to 16
``Words``       1,024     Words of the macro, a power of two
``Bits``        144       I/Os of the macro, 17 to 256
``Depth``       1         Register stages from the engine, 1 to 3, each way
``ReadLat``     1         Cycles from a read on ``mem_*_o`` to its data on
                          ``mem_rdata_i``, at least 1
``ReadLatMax``  1         Longest read latency of the slice, at least
                          ``ReadLat``
==============  ========  ======================================================

2 Operation
===========

2.1 Selection
-------------

A request is selected when ``active`` is high and ``group`` equals ``Group``.
Every field of a request that is not selected is cleared at the input, so
nothing of another group enters the pipeline and ``fail_o`` stays all-zero
while another group is tested.

2.2 Test access
---------------

The selected request passes through ``Depth + ReadLatMax - ReadLat`` issue
registers, the last of which drives the macro port. The padding is placed on
this side because the request is narrower than the report. A write stores the
data bit of the word, from ``bg_bit`` of the background, row and mux select,
inverted when ``inverse`` is set, on every I/O. A read leaves the expected data
bit, the row ``addr >> 2``, the marker and the abort flag in a delay line of
``ReadLat`` registers, so they meet the read data.

2.3 Compare and reduction
-------------------------

The read data is compared with the expected bit on every I/O. The failing bits
enter a binary merge tree whose leaves are the single I/Os. Each node holds a
failing count as a thermometer code saturating at 5 and the first four failing
I/Os of its segment in ascending order. A node takes the I/Os of its low half
first and then those of its high half, with the high half's indices offset by
the half's width, so no adder is on the path. The tree is cut into three
register stages as given below.

=====  ================================================  =======================
Stage  Data macro, 144 I/Os (8 levels)                   Tag macro, 72 I/Os (7 levels)
=====  ================================================  =======================
1      Compare and levels 1 to 4, 16 segments of 16      Compare and levels 1 to
                                                         3, 16 segments of 8
2      Levels 5 and 6, 4 segments of 64                  Levels 4 and 5, 4
                                                         segments of 32
3      Levels 7 and 8, report format                     Levels 6 and 7, report
                                                         format
=====  ================================================  =======================

The report fields are formed in stage 3 as follows.

===========  ===================================================================
Field        Value
===========  ===================================================================
``valid``    At least one failing I/O
``row``      ``addr >> 2`` of the read when ``valid`` is set, otherwise zero
``count``    Failing I/Os, saturating at 5
``io[k]``    The (k+1)-th lowest failing I/O when ``count > k``, otherwise zero
``eos``      The marker of the request, carried with or without an operation
``abort``    The abort flag of the request
===========  ===================================================================

A write or a read without failing bits gives ``valid = 0`` and zero fields,
with ``eos`` and ``abort`` still carried. The report then passes through
``Depth`` return registers to ``fail_o``.

3 Latency
=========

The latency from a request on ``test_req_i`` to its report on ``fail_o`` is the
sum of the stages below, counted for a request in cycle 0.

==========================  ===========================  ======================
Step                        Registers                    Cycle reached
==========================  ===========================  ======================
Issue and padding           ``Depth + ReadLatMax - R``   Macro port in cycle
                                                         ``Depth + ReadLatMax - R``
Macro read                  ``R`` (inside the macro)     Read data in cycle
                                                         ``Depth + ReadLatMax``
Reduction                   3                            Stage 3 in cycle
                                                         ``Depth + ReadLatMax + 3``
Return                      ``Depth``                    ``fail_o`` in cycle
                                                         ``2 * Depth + ReadLatMax + 3``
==========================  ===========================  ======================

Here ``R`` is the collar's own ``ReadLat``, which cancels, so

.. math::

   L = 2 \cdot Depth + ReadLatMax + 3

for every collar of the slice, data and tag alike. The values are given below.

=====  =================  =================  =================
Depth  ReadLatMax = 1     ReadLatMax = 2     ReadLatMax = 3
=====  =================  =================  =================
1      6                  7                  8
2      8                  9                  10
3      10                 11                 12
=====  =================  =================  =================

4 Functional port
=================

``func_hold_o`` is a register. It is high in cycle ``t + 1`` when, in cycle
``t``, ``test_req_i`` is active for the collar's group, or a marker of the group
that arrived on ``test_req_i`` in cycle ``t`` or earlier has not yet been on
``fail_o`` in cycle ``t`` or earlier. The hold therefore rises in the cycle
after the first active request of the group and falls in the cycle after the
group's last outstanding marker is on ``fail_o``.

While ``func_hold_o`` is low, ``mem_ce_o``, ``mem_we_o``, ``mem_addr_o`` and
``mem_wdata_o`` equal the functional inputs in the same cycle. While it is
high, they come from the issue stages, and a functional access presented in
that cycle does not reach the macro and must be repeated. A functional access
in the first active cycle itself still reaches the macro, and the first test
operation follows it at least one cycle later. ``func_rdata_o`` always equals
``mem_rdata_i``, so it carries test read data while the hold is high.

5 Implementation
================

Trial syntheses at the slow corner met the 1,667 ps clock by the synthesis
tool's estimate of the layout. The results are listed below.

=====================================  ======  =========  ==================
Configuration                          Cells   Registers  Longest path
=====================================  ======  =========  ==================
1,024 x 144, Depth 1, ReadLat 1 of 1   2,924   417        Stage 1
2,048 x 72, Depth 3, ReadLat 2 of 2    1,969   499        Stage 1
=====================================  ======  =========  ==================

The concurrent assertions of the module are listed below.

======================  ========================================================
Assertion               Property
======================  ========================================================
``a_zero_unselected``   A report other than zero occurs only under hold
``a_test_under_hold``   A test access reaches the macro port only under hold
``a_count_valid``       ``valid`` equals ``count != 0``, and ``count <= 5``
``a_row_quiet``         ``row`` is zero without ``valid``
``a_io_unused``         I/O entries beyond ``count`` are zero
``a_io_ascending``      Valid I/O entries rise strictly
``a_marker_latency``    A selected marker returns exactly ``L`` cycles later
``a_write_silent``      A write never gives a failing report
``a_read_row``          A failing report ``L`` cycles after a read holds its row
======================  ========================================================

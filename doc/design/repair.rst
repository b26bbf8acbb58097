===========
Repair unit
===========

``bgw_repair`` keeps the repair image of the 136 macros, shifts it into the
repair chains, loads it from the fuse store and programs new repairs back. A
command sequencer runs one scheduler command at a time and hands the image RAM
to one of three agents: the chain shifter, the fuse loader or the fuse
programmer. The register window reads the same RAM with priority over all of
them, so a window read is answered while any command runs.

1 Structure
===========

The unit is split into the modules below. They share the types of
``bgw_repair_pkg``.

======================  =====================================================
Module                  Contents
======================  =====================================================
``bgw_repair``          Command sequencer, image RAM and arbiter, Prepare,
                        Merge and Abort, chain step flags
``bgw_repair_window``   Window request, slot word format and acknowledge
``bgw_repair_chain``    Two-pass chain shift with return check and update
``bgw_fuse_load``       Image clear, fuse word walk, entry check and placement
``bgw_fuse_prog``       Image walk, entry build, programming and read-back
======================  =====================================================

1.1 Image word
--------------

The image is a 136-word RAM behind ``bgw_ram_sp``, one word per macro,
addressed by macro number. The fields of a word are listed below, from bit 0
up.

=======  =========  =========================================================
Bits     Field      Contents
=======  =========  =========================================================
75:0     Slots      The repair register of the interface specification,
                    section 7.1, bit for bit
83:76    Fused      One flag per slot, row slots 0 to 3 then I/O slots 0 to 3
86:84    Outcome    ``bgw_result_e`` of the macro's last session
=======  =========  =========================================================

The enabled slots of one kind always form a prefix (slots 0 to n-1), because
both the loader and Merge fill the lowest free slot. The count of enabled slots
is therefore the next free slot, and no search is needed.

1.2 Image arbitration
---------------------

A window request takes the RAM in the cycle it is seen. An agent holds its
request until it is granted and gets its read data in the cycle after the
grant, so a window read costs an agent at most one cycle.

2 Commands
==========

A command is accepted while ``cmd_ready_o`` is high, and ``done_o`` pulses once
with ``status_o`` when it has finished. The commands and their lengths, as
measured in the unit testbench with a fuse read latency of 3 cycles and a
program latency of 5 cycles, are listed below.

===========  ==============================================  ===============
Command      Action                                          Cycles
===========  ==============================================  ===============
``Load``     Clear, read all 204 entries, set the image      22,931 (blank
             valid, shift and update all 17 chains           store)
``Prepare``  Shift the chain if out of step, then write      17 (in step),
             the free spares of each slot                    about 1,270
                                                             otherwise
``Merge``    Take the eight results, record outcomes,        34 (no spare),
             place new spares, shift the chain if a spare    1,289 (spares)
             was added
``Program``  Append an entry for every enabled, unfused      2,452 (nothing
             slot                                            to do), about
                                                             36 an entry
``Abort``    Record ``ABORTED`` for the group's macros       33
===========  ==============================================  ===============

2.1 Prepare
-----------

After the chain step, the eight words of the group are read in slot order,
and each slot keeps the macro number ``8g+s``, ``ar = 4 -`` enabled row slots
and ``ac = 4 -`` enabled I/O slots. The unit then waits for a cycle in which
``spares_ready_i`` is high on all eight slots, and ``spares_valid_o`` is high
on all eight for one cycle after it. ``spares_valid_o`` comes from a register,
and ``done_o`` follows one cycle after the write. A chain error ends the
command before any spare is written.

2.2 Merge and Abort
-------------------

Merge waits until ``result_valid_i`` is high on all eight slots. It then
reads, merges and writes the eight words in slot order and pulses
``result_ready_o[s]`` as word ``s`` is written. The result's status becomes the
macro's outcome. With ``cmd_apply_i`` set and the status ``REPAIRED``, the k-th
enabled row of the result goes into the k-th free row slot with its fused flag
clear, and likewise for I/Os. A spare row found faulty on retest is reported
again with the same address, so it lands in the next slot, which wins over the
faulty one. If any spare was added, the chain is marked out of step and shifted.

The status flags of Merge are defined as follows.

================  ==========================================================
Flag              Set when
================  ==========================================================
``new_spares``    A spare was placed into the image
``irreparable``   A result has status ``IRR_PARENT`` to ``IRR_SEARCH``
``any_fault``     A result has status ``REPAIRED`` or an irreparable status
================  ==========================================================

Abort reads and writes the eight words of the group in the same way and sets
their outcome to ``ABORTED``, leaving the slots unchanged.

3 Repair chains
===============

A chain update reads the group's eight words twice, slot 0 first, and shifts
each 76-bit register out from bit 0. ``rep_sdi_o`` and ``rep_shift_o`` are
registered, so the chain shifts in the cycle after the bit leaves the shift
register, and ``rep_sdo_i`` is registered before the group select. During the
second pass each returned bit is compared with the bit shifted in at the same
position, because the image does not change between the passes. The shift
pauses for two cycles between slots while the next word is read, so a chain
takes about 1,255 cycles. A mismatch ends the command with ``CHAIN``, gives no
update strobe and leaves the chain out of step. Otherwise
``rep_update_o[g]`` is high for one cycle, the fifth after the last shift
cycle, and the chain is in step.

The 17 step flags are cleared by a core reset and by Load, and a chain is only
set in step by a successful update from the image.

4 Fuse load
===========

The loader first writes zero to all 136 words (outcome ``NOT_RUN``, no slot, no
fused flag). It then keeps two fuse words, the one holding the entry's first
bit and the next, and walks the entries with a bit offset that grows by 20 and
wraps at 32. Each entry takes three registered steps: extraction from the
64-bit pair, the parity and range check, and the placement decision. An
all-zero entry is skipped and the walk goes on to entry 203. A good entry reads
its macro's word, takes the next free slot of its kind with the fused flag set
and writes the word back. A bad entry, including one whose macro has no free
slot, is skipped, and the index of the first one is reported with
``FUSE_ENTRY``. The index after the last non-empty entry is kept as the next
append point for Program.

The image becomes valid when the entries are done, before the chains are
shifted. A chain error during the shifts replaces ``FUSE_ENTRY`` as the code,
and ``entry`` keeps the bad index.

5 Fuse programming
==================

The programmer walks the image from macro 0 to 135, and within a macro row
slots 0 to 3 then I/O slots 0 to 3. For every enabled, unfused slot it builds
the entry at the append point in three registered steps: fields and position
(``20j`` as ``16j + 4j``), parity, and alignment into a 64-bit data and mask
pair. It then issues the requests below, one at a time and each held until its
acknowledge.

1. Every bit but the kind, one program request for each word the entry
   touches, lower word first, then a read of each word. The entry's bits must
   read as written with the kind bits still zero.
2. The kind bits in one program request, then a read of each word. The whole
   entry must read as written.
3. On a mismatch in either step, every bit of the entry in one request per
   word, which makes it kind 3, then a read of each word. These reads are not
   checked, and are issued so that every programmed word is read back before
   the next entry starts.

After a good read-back the slot's fused flag is set and the word is written
back. After a mismatch the slot is retried once in the next entry, and a second
mismatch ends with ``FUSE_VERIFY``. An append point at 204 ends with
``FUSE_FULL``. Both leave the remaining slots unfused. Program while the image
is not valid ends at once with ``IMAGE_VALID``.

6 Window
========

A request is taken in the first cycle ``win_req_i`` is high and the unit's
window port is idle. The RAM is read in that cycle, the word is formatted in
the next, and ``win_ack_o`` is high in the cycle after that, two cycles after
the request. The word holds the slot address in bits 8:0, the enable in bit 16,
the fused flag in bit 17 and the outcome in bits 26:24. While the image is not
valid the window reads zero, because the RAM contents are not reset.

7 Assertions
============

The concurrent assertions of the unit are listed below.

===============================  ============================================
Assertion                        Property
===============================  ============================================
``a_one_command``                No command is accepted while one runs
``a_one_agent``                  At most one agent asks for the image
``a_win_latency``                A window request is answered within 14 cycles
``a_win_ack_with_req``           An acknowledge meets a held request
``a_rd_held``, ``a_pg_held``     Fuse requests are held and stable until the
                                 acknowledge
``a_one_fuse_request``           Never a read and a program at once
``a_pg_inside_entry``            A program request touches only the bits of
                                 the entry being written
``a_body_without_kind``          The first step never blows a kind bit
``a_kind_alone``                 The kind request holds only kind bits
``a_kind_body_verified``         The kind bits follow a clean read-back
``a_append_only``                Programming never goes below the append point
``a_spares_fit``                 A result never holds more lines than the
                                 free slots of its kind
``a_spares_offered``             The spares write goes to all eight slots,
                                 in the cycle after all eight were ready
``a_prepare_spares_written``     A Prepare without error ends one cycle
                                 after its spares write
``a_row_prefix``                 Enabled row slots form a prefix
``a_io_prefix``                  Enabled I/O slots form a prefix
``a_result_macro``               The merged result belongs to the slot's macro
``a_update_without_error``       No update strobe after a mismatch
===============================  ============================================

8 Verification
==============

The directed cocotb tests of ``dv/tests/unit/test_repair_unit.py`` run the unit
in ``tb_repair_unit`` with the fuse array model and a model of the 17 chains.
Expected values come from the repair reference model. They cover load with
every kind of bad entry, all-zero gaps and entries at both ends of the store,
two loads in a row, window reads during a load, Prepare, Merge with and without
apply, a faulty spare row on retest, Abort, programming with a full store,
refused body and kind bits, a second mismatch, a core reset between the two
words of a straddling entry followed by a load, and a chain return error. The
unit has not yet run inside ``bgw_top``, and abort of a running Load or
Program is not implemented, because the unit has no abort input.

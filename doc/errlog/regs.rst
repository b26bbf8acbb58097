=============
Register file
=============

``bgw_el_regs`` is the APB4 slave of the error logger. It holds the
configuration, ``IRQ_STATUS`` and ``IRQ_ENABLE``, ``fatal_o``, the injection
and command registers and the two window indices, and reads every other
register from the unit that owns the value. The register map, its reset
values and the access rules are those of the interface specification
(Bangweulu-BISR error logger: interface, section 8). ``IRQ_STATUS`` runs on
the power-on reset and every other register of the unit on the warm reset.

1 Structure
===========

The unit is split into the two modules below. Both use the types and
register addresses of ``bgw_el_pkg``.

======================  =======================================================
Module                  Contents
======================  =======================================================
``bgw_el_regs``         APB request and response, address decode and access
                        rules, configuration, injection, commands, interrupt,
                        ``fatal_o``, read data of its own registers
``bgw_el_regs_read``    Read data of the counters, time base, ``UNTRACKED``,
                        ``STALE_ACKS``, ``LOST_EVENTS``, first-error registers,
                        log head and the two windows, and the 48-bit snapshot
======================  =======================================================

The read module decodes its own addresses and returns a hit and a word that
is zero unless it hits. The register file ORs that word with its own. The
two decoders cover disjoint addresses, which ``a_one_hit`` checks.

The bit positions of the line fields (set, way, macro) and of the bit and
word fields are shared by several registers and are kept in ``bgw_el_pkg``
(``ElFieldSetLo`` and the others). ``sw/bgw_errlog_regs.h`` gives the same map
to software.

2 APB slave
===========

2.1 Transfers
-------------

The request (write, word address, write data and whether every strobe is
set) is registered at the edge that ends the setup phase. The access is
performed from those registers in the first cycle of the access phase, and
``prdata_o``, ``pslverr_o`` and ``pready_o`` are registered at its end, so
every transfer has one wait state and no APB input reaches logic beyond a
register. The two low address bits are not stored. ``pready_q`` blocks a new
capture in the completing cycle, in which ``psel_i`` and ``penable_i`` are
still high.

The request and response registers are cleared by the warm reset, so
``pready_o`` is low from ``W0`` to ``W1``. A transfer whose setup phase fell
in the reset is captured in the first cycle after ``W1`` and takes one more
wait state.

A transfer whose performing edge would be ``W0`` is not performed there.
``warm_enter_i`` (high in the cycle before ``W0``) holds the request, the
reset then clears it, and the transfer is captured again after ``W1``. Without
this hold a ``LOG_POP`` or ``FIRST_CLEAR`` at ``W0`` would act on the sticky
log at ``W0`` and again after the reset.

2.2 Access rules
----------------

A transfer that breaks one of the rules below completes with ``pslverr_o``
high, reads as zero and changes nothing.

================================================================  ============
Access                                                            Kind
================================================================  ============
Address not in the map                                            Read, write
Read-only register                                                Write
``pstrb_i`` other than ``4'hF``                                   Write
``THRESHOLD`` or ``WAY_CAP`` with bits 3:0 zero                   Write
``TIMEOUT`` with bits 31:0 zero                                   Write
``CMD`` with operation 3                                           Write
``CMD`` while ``CMD_STATUS.BUSY`` is set                          Write
``INJECT1`` while ``STATUS.INJECT_BUSY`` is set                   Write
================================================================  ============

The zero test of ``THRESHOLD`` and ``WAY_CAP`` looks at the field only, so a
write of ``0x10`` is refused because it would load a threshold of zero. The
write-only registers ``FIRST_CLEAR`` and ``LOG_POP`` read as zero without an
error. Unlisted bits of a written register are ignored and read as zero.

3 Registers
===========

3.1 Configuration
-----------------

``CTRL``, ``THRESHOLD``, ``WAY_CAP``, ``LEAK_PERIOD``, ``TIMEOUT``,
``IRQ_ENABLE``, ``TABLE_INDEX`` and ``TRACK_INDEX`` drive the other units
straight from their registers, so every write takes effect at its performing
edge. A ``LEAK_PERIOD_LO`` or ``LEAK_PERIOD_HI`` write changes only its own
half of the 48-bit period.

3.2 Interrupt
-------------

Each bit of ``IRQ_STATUS`` is set at the edge that ends the cycle in which
its cause is high, from the signals below. A write of one clears a bit at
the performing edge unless its cause is high in the same cycle. ``irq_o`` is a
register loaded with the OR of ``IRQ_STATUS & IRQ_ENABLE``, so it follows that
value one edge later.

==================  ==========================================================
Bit                 Cause signal
==================  ==========================================================
``EVENT``           ``event_written_i`` from the log
``DATA_LOST``       ``data_lost_i``, the data ingress's ``lost_o``
``TAG_LOST``        ``tag_lost_i``, the tag ingress's ``lost_o``
``REFUSED``         ``refused_i`` from the retire unit
``TIMEOUT``         ``timed_out_i`` from the retire unit
``LOG_DROP``        ``event_dropped_i`` from the log
``UNCORRECTABLE``   either input register valid with ``uncorrectable`` set
``CMD_DONE``        ``cmd_done_i`` from the retire unit
``STALE_ACK``       ``stale_ack_i`` from the retire unit
``UNTRACKED``       ``untracked_i`` from the tracker
``SATURATED``       ``saturate_i``, the OR of both ingresses' ``saturate_o``
==================  ==========================================================

The register file passes each pulse on as the top connects it, so a bit is
set at the edge at which its unit raises the pulse. The tracker's
``untracked_o`` is presented in the cycle that its update edge starts, so
``UNTRACKED`` is set one edge after that update.

3.3 Fatal output
----------------

``fatal_o`` is set at the edge that ends a cycle in which an input register
holds an uncorrectable report of a kind whose fatal enable is set in
``CTRL`` in that cycle. That edge is edge 2 of a report in cycle 0. A write of
one to ``FATAL.FATAL`` clears it at the performing edge unless a fatal report
sets it at the same edge. The warm reset clears it. ``STATUS.FATAL`` and
``FATAL.FATAL`` read the same register.

3.4 Injection
-------------

A write of ``INJECT1`` copies ``INJECT0`` and the written word into a report
register and sets ``inject_valid_o`` from the next cycle until the edge that
ends a cycle with ``inject_take_i`` high. ``STATUS.INJECT_BUSY`` is
``inject_valid_o``. Because the sent report is a copy, ``INJECT0`` can be
written while an injection waits without changing the report offered to the
tracker, and ``INJECT0`` and ``INJECT1`` read back what was last written.

3.5 Commands
------------

A write of ``CMD`` loads the operation, set and way, sets ``cmd_valid_o``
from the next cycle until the edge that ends a cycle with ``cmd_take_i`` high,
sets ``CMD_STATUS.BUSY`` and clears ``DONE``. ``cmd_done_i`` clears ``BUSY``,
sets ``DONE`` and loads ``RESULT`` and the table index from ``cmd_result_i``
and ``cmd_index_i``, all at the edge that ends its cycle.

``cmd_done_i`` is taken whether or not ``BUSY`` is set. A command that the
insert stage took just before a warm reset can return its result in the
cycle after ``W1``, and ``CMD_STATUS`` then shows it.

3.6 Read views
--------------

The read module forms each word from the other units' outputs in the cycle
before the performing edge. ``LOG_HEAD0`` to ``LOG_HEAD4`` read as zero while
the log shows no event (``head_valid_o`` low). ``STATUS.LOG_EMPTY`` is set
when the log's ``count_o`` is zero, so it clears at the write edge of an
event, before the event is shown. ``TABLE_DATA`` and ``TRACK_DATA`` show the
entry as the unit drives it, also when it is not valid or free.

A read of a counter's low word or of ``TIME_LO`` stores the id of the value
(0 to 9 for the counters, 10 for the time base) and its high word with the
``SATURATED`` bit in a snapshot register. A read of a high word returns the
snapshot when the stored id is its own, and the present high word otherwise.
Reads of other registers leave the snapshot as it is. The snapshot is cleared
by the warm reset, so the first high-word read after it returns the present
high word.

4 Links to the other units
==========================

Every output is a register except the four pulses below, which are gated
from registers by ``perform`` (the first cycle of the access phase). Each
pulses in the cycle that ends at the performing edge of a write that passes
the access rules. Their address and data conditions are decoded when the
setup phase is captured, so each pulse leaves a register through one gate.

===================  ===========================================================
Output               Write
===================  ===========================================================
``unpark_o``         ``THRESHOLD`` or ``WAY_CAP``
``leak_restart_o``   ``LEAK_PERIOD_LO`` or ``LEAK_PERIOD_HI``
``log_pop_o``        ``LOG_POP`` with bit 0 set
``first_clear_o``    ``FIRST_CLEAR``, bit 0 clears ``FIRST_UE`` and bit 1
                     ``FIRST_CE``
===================  ===========================================================

``table_index_o`` and ``track_index_o`` are the window registers. The retire
unit and the tracker answer them combinationally, and ``TABLE_DATA`` and
``TRACK_DATA`` read that answer.

5 Assertions
============

Each module carries its own assertions. The ones below check behaviour that
the other units or the tests rely on.

=============================  ===============================================
Assertion                      Property
=============================  ===============================================
``a_pready_access``            ``pready_o`` only in an access phase
``a_pready_pulse``             ``pready_o`` high for one cycle
``a_one_wait``                 a performed access is answered in the next cycle
``a_req_matches``              the registered request equals the held payload
``a_unpark_rule`` and others   each pulse agrees with the access rules
``a_cmd_held``                 ``cmd_valid_o`` and ``cmd_o`` held until taken
``a_inject_held``              ``inject_valid_o`` and the report held until
                               taken
``a_irq_raised``,              ``irq_o`` follows ``IRQ_STATUS & IRQ_ENABLE``
``a_irq_lowered``              one edge later
``a_fatal_wins``               a fatal report sets ``fatal_o``, a clear
                               included
``a_config_legal``             ``THRESHOLD``, ``WAY_CAP`` and ``TIMEOUT`` never
                               zero
``a_snap_taken``               a low-word read stores its value's id
=============================  ===============================================

The APB master's side (setup followed by access, payload held until
``pready_o``) is stated as assumptions.

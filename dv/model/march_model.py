# =============================================================================
# march_model.py
# Transaction model of the March engine and faulty macros
# =============================================================================
"""Transaction model of the March engine, the collar compare and a macro.

The model follows the interface specification: sections 4.1 and 4.2 (test
request, data background, fail report and the latency ``L``), section 5
(operation stream, address orders, session length, reset program) and
section 7.1 (repair register).

Main entry points:

* :class:`Element` -- one element descriptor, convertible to and from the
  ``ELEM`` register word.
* :data:`MARCH_C_MINUS` -- the reset program.
* :func:`address_sequence` -- word addresses of one element.
* :func:`session_ops` -- the full operation stream of a session as a list of
  :class:`Op`, one per cycle.
* :func:`latency` and :func:`session_cycles` -- ``L`` and ``CYCLES``.
* :class:`MacroModel` -- a macro with spares, active repair and injected
  faults, using the same fault semantics as the testbench macro model. Its
  :meth:`MacroModel.run` returns the expected fail report of every read.
"""

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Slice constants
# -----------------------------------------------------------------------------
MUX = 4
SPARES = 4
DATA_WORDS, DATA_BITS, DATA_READ_LAT = 1024, 144, 1
TAG_WORDS, TAG_BITS, TAG_READ_LAT = 2048, 72, 2
TAG_GROUP = 16
NUM_GROUPS = 17
NUM_SLOTS = 8
REPORT_IOS = 4
FAIL_COUNT_SAT = 5

ORDER_ROW_FAST = 0
ORDER_COL_FAST = 1
ORDER_COMPLEMENT = 2
ORDER_RESERVED = 3

BG_SOLID, BG_CHECKER, BG_ROW_STRIPE, BG_COL_STRIPE = range(4)

# Fault kinds, as coded on the harness fault port
FAULT_NONE = 0
FAULT_STUCK0 = 1
FAULT_STUCK1 = 2
FAULT_TRANS_UP = 3    # a 0 -> 1 write leaves 0
FAULT_TRANS_DOWN = 4  # a 1 -> 0 write leaves 1
FAULT_COUPLING = 5    # aggressor transition acts on the victim
FAULT_DECODER = 6     # row also or instead accesses another row
FAULT_READ_WRITE = 7  # read right after a write to the cell returns the old value

# Coupling parameter: bits 1:0 trigger, bits 3:2 effect
CF_RISE, CF_FALL, CF_ANY = 0, 1, 2
CF_INVERT, CF_FORCE0, CF_FORCE1 = 0, 4, 8
# Decoder parameter
AF_INSTEAD, AF_ALSO = 0, 1


def geometry(group):
    """Return (words, bits, read latency) of a group's macros."""
    if group == TAG_GROUP:
        return TAG_WORDS, TAG_BITS, TAG_READ_LAT
    return DATA_WORDS, DATA_BITS, DATA_READ_LAT


def latency(depth, read_lat_max):
    """Issue-to-report latency ``L = 2 * Depth + ReadLatMax + 3``."""
    return 2 * depth + read_lat_max + 3


# -----------------------------------------------------------------------------
# Program
# -----------------------------------------------------------------------------
@dataclass
class Element:
    """One March element: direction (0 up, 1 down), order and operations.

    ``ops`` is a list of (write, inverse) pairs, 1 to 8 long.
    """

    down: int
    order: int
    ops: list = field(default_factory=list)

    def to_word(self):
        """ELEM register word (section 6.2 of the interface specification)."""
        word = (self.down & 1) | ((self.order & 3) << 1) | (((len(self.ops) - 1) & 7) << 3)
        for k, (write, inverse) in enumerate(self.ops):
            word |= ((write & 1) | ((inverse & 1) << 1)) << (8 + 2 * k)
        return word

    @classmethod
    def from_word(cls, word):
        last = (word >> 3) & 7
        ops = [((word >> (8 + 2 * k)) & 1, (word >> (9 + 2 * k)) & 1) for k in range(last + 1)]
        return cls((word & 1), (word >> 1) & 3, ops)

    @classmethod
    def parse(cls, text):
        """Element from text such as ``"down col r0 w1"``.

        Direction is ``up`` or ``down``, order ``row``, ``col``, ``comp`` or
        ``rsvd``, and each operation ``r0``, ``r1``, ``w0`` or ``w1`` (1 is
        the inverse data).
        """
        words = text.split()
        down = {"up": 0, "down": 1}[words[0]]
        order = {"row": ORDER_ROW_FAST, "col": ORDER_COL_FAST,
                 "comp": ORDER_COMPLEMENT, "rsvd": ORDER_RESERVED}[words[1]]
        ops = [(1 if w[0] == "w" else 0, int(w[1])) for w in words[2:]]
        return cls(down, order, ops)


def parse_program(text):
    """Program from text, one element a line; ``#`` starts a comment."""
    elements = []
    for line in text.splitlines():
        line = line.split("#")[0].strip()
        if line:
            elements.append(Element.parse(line))
    return elements


MARCH_C_MINUS = parse_program("""
    up   col w0
    up   col r0 w1
    up   col r1 w0
    down col r0 w1
    down col r1 w0
    up   col r0
""")


def program_ops_per_word(elements):
    return sum(len(e.ops) for e in elements)


# -----------------------------------------------------------------------------
# Address orders and data
# -----------------------------------------------------------------------------
def address_sequence(words, order, down):
    """Word addresses of one element in issue order (section 5.1)."""
    if order == ORDER_ROW_FAST:
        rows = words // MUX
        seq = [(i % rows) * MUX + i // rows for i in range(words)]
    elif order == ORDER_COMPLEMENT:
        seq = [i // 2 if i % 2 == 0 else (words - 1) - i // 2 for i in range(words)]
    else:
        seq = list(range(words))
    if down:
        seq.reverse()
    return seq


def bg_bit(bg, addr):
    row, mux = addr >> 2, addr & 3
    if bg == BG_SOLID:
        return 0
    if bg == BG_CHECKER:
        return (row ^ mux) & 1
    if bg == BG_ROW_STRIPE:
        return row & 1
    return mux & 1


def data_bit(bg, addr, inverse):
    """Data bit of every I/O of word ``addr`` (section 4.1)."""
    return bg_bit(bg, addr) ^ (inverse & 1)


@dataclass(frozen=True)
class Op:
    write: int
    addr: int
    bg: int
    inverse: int


def backgrounds(bg_mask):
    return [b for b in range(4) if (bg_mask >> b) & 1]


def session_ops(elements, bg_mask, words):
    """Operation stream of a session, one entry per cycle."""
    ops = []
    for bg in backgrounds(bg_mask):
        for element in elements:
            seq = address_sequence(words, element.order, element.down)
            element_ops = element.ops
            for addr in seq:
                for write, inverse in element_ops:
                    ops.append(Op(write, addr, bg, inverse))
    return ops


def session_op_count(elements, bg_mask, words):
    """``ops = |BG_MASK| * sum of (last_op + 1) * N`` (section 5.2)."""
    return len(backgrounds(bg_mask)) * program_ops_per_word(elements) * words


def session_cycles(elements, bg_mask, words, depth, read_lat_max):
    """Documented ``CYCLES = ops + L``."""
    return session_op_count(elements, bg_mask, words) + latency(depth, read_lat_max)


# -----------------------------------------------------------------------------
# Fail report
# -----------------------------------------------------------------------------
FAIL_BITS = 47


@dataclass(frozen=True)
class FailReport:
    valid: int
    row: int
    count: int
    ios: tuple
    eos: int = 0
    abort: int = 0

    def pack(self):
        word = (self.valid << 46) | ((self.row & 0x1FF) << 37) | ((self.count & 7) << 34)
        for k, io in enumerate(self.ios):
            word |= (io & 0xFF) << (2 + 8 * k)
        return word | (self.eos << 1) | self.abort

    @classmethod
    def unpack(cls, word):
        ios = tuple((word >> (2 + 8 * k)) & 0xFF for k in range(REPORT_IOS))
        return cls((word >> 46) & 1, (word >> 37) & 0x1FF, (word >> 34) & 7, ios,
                   (word >> 1) & 1, word & 1)

    @classmethod
    def from_failing(cls, row, failing):
        """Report of a read whose failing logical I/Os are ``failing``."""
        failing = sorted(failing)
        first = failing[:REPORT_IOS] + [0] * (REPORT_IOS - min(len(failing), REPORT_IOS))
        return cls(1, row, min(len(failing), FAIL_COUNT_SAT), tuple(first))

    def failure_only(self):
        """The report without the marker bits."""
        return FailReport(self.valid, self.row, self.count, self.ios)


# -----------------------------------------------------------------------------
# Repair register
# -----------------------------------------------------------------------------
def decode_repair(reg):
    """Winning row and I/O slots of a 76-bit repair register (section 7.1).

    Returns (rows, ios): lists of (slot, address) pairs for the slots that
    are enabled and not overridden by a higher slot with the same address.
    """
    row_slots = [((reg >> (10 * k + 9)) & 1, (reg >> (10 * k)) & 0x1FF) for k in range(SPARES)]
    io_slots = [((reg >> (40 + 9 * k + 8)) & 1, (reg >> (40 + 9 * k)) & 0xFF) for k in range(SPARES)]

    def winners(slots):
        result = []
        for k, (en, addr) in enumerate(slots):
            if en and not any(e2 and a2 == addr for e2, a2 in slots[k + 1:]):
                result.append((k, addr))
        return result

    return winners(row_slots), winners(io_slots)


def encode_repair(rows=(), ios=()):
    """76-bit repair register from (slot, address) pairs."""
    reg = 0
    for k, addr in rows:
        reg |= (1 << (10 * k + 9)) | ((addr & 0x1FF) << (10 * k))
    for k, addr in ios:
        reg |= (1 << (40 + 9 * k + 8)) | ((addr & 0xFF) << (40 + 9 * k))
    return reg


# -----------------------------------------------------------------------------
# Faulty macro
# -----------------------------------------------------------------------------
@dataclass
class Fault:
    """One fault in physical coordinates (row up to Rows+3, column 4*io+mux).

    Spare row ``k`` is physical row ``Rows + k`` and spare I/O ``k`` is
    physical I/O ``Bits + k``. For a coupling fault (``row``, ``col``) is the
    victim and (``arow``, ``acol``) the aggressor. For a decoder fault
    ``row`` is the faulty row and ``arow`` the other row.
    """

    kind: int
    row: int
    col: int = 0
    arow: int = 0
    acol: int = 0
    param: int = 0


class MacroModel:
    """Behaviour of one macro under a stream of operations.

    The state starts all zero, as after the harness's array clear, and is
    kept across calls of :meth:`run`.
    """

    def __init__(self, words, bits, faults=(), repair=0):
        self.words = words
        self.bits = bits
        self.rows = words // MUX
        self.width = bits + SPARES
        self.faults = list(faults)
        self.mem = {}
        self.set_repair(repair)
        self.armed = {}

    def set_repair(self, reg):
        rows, ios = decode_repair(reg)
        self.row_map = {addr: self.rows + k for k, addr in rows}
        self.io_map = {addr: self.bits + k for k, addr in ios if addr < self.bits}
        redir = sum(1 << i for i in self.io_map)
        self.wmask = (((1 << self.bits) - 1) & ~redir) | sum(1 << p for p in self.io_map.values())
        self.logical_mask = ((1 << self.bits) - 1) & ~redir

    # Physical row of a logical row, then the decoder fault
    def _phys_row(self, row):
        phys = self.row_map.get(row, row)
        for f in self.faults:
            if f.kind == FAULT_DECODER and not (f.param & AF_ALSO) and f.row == phys:
                return f.arow
        return phys

    def _write_row(self, prow, mux, bit):
        if prow >= self.rows + SPARES:
            return
        key = (prow, mux)
        old = self.mem.get(key, 0)
        wmask = self.wmask
        new = (old & ~wmask) | (wmask if bit else 0)
        for idx, f in enumerate(self.faults):
            if f.kind in (FAULT_NONE, FAULT_COUPLING, FAULT_DECODER):
                continue
            if f.row != prow or (f.col & 3) != mux:
                continue
            b = f.col >> 2
            if b >= self.width:
                continue
            ob, nb = (old >> b) & 1, (new >> b) & 1
            if f.kind == FAULT_STUCK0:
                new &= ~(1 << b)
            elif f.kind == FAULT_STUCK1:
                new |= 1 << b
            elif f.kind == FAULT_TRANS_UP and not ob and nb:
                new &= ~(1 << b)
            elif f.kind == FAULT_TRANS_DOWN and ob and not nb:
                new |= 1 << b
            elif f.kind == FAULT_READ_WRITE and (wmask >> b) & 1:
                self.next_armed[idx] = ob
        self.mem[key] = new
        for f in self.faults:
            if f.kind != FAULT_COUPLING or f.arow != prow or (f.acol & 3) != mux:
                continue
            b = f.acol >> 2
            if b >= self.width or not (wmask >> b) & 1:
                continue
            ob, nb = (old >> b) & 1, (new >> b) & 1
            if ob == nb:
                continue
            trig = f.param & 3
            if (trig == CF_RISE and not nb) or (trig == CF_FALL and nb):
                continue
            vb = f.col >> 2
            if f.row >= self.rows + SPARES or vb >= self.width:
                continue
            vkey = (f.row, f.col & 3)
            value = self.mem.get(vkey, 0)
            effect = f.param & 0xC
            if effect == CF_INVERT:
                value ^= 1 << vb
            elif effect == CF_FORCE0:
                value &= ~(1 << vb)
            else:
                value |= 1 << vb
            self.mem[vkey] = value

    def _read_row(self, prow, mux):
        word = self.mem.get((prow, mux), 0) if prow < self.rows + SPARES else 0
        for idx, f in enumerate(self.faults):
            if f.row != prow or (f.col & 3) != mux:
                continue
            b = f.col >> 2
            if b >= self.width:
                continue
            if f.kind == FAULT_STUCK0:
                word &= ~(1 << b)
            elif f.kind == FAULT_STUCK1:
                word |= 1 << b
            elif f.kind == FAULT_READ_WRITE and idx in self.armed:
                word = (word & ~(1 << b)) | (self.armed[idx] << b)
        logical = word & self.logical_mask
        for io, pio in self.io_map.items():
            logical |= ((word >> pio) & 1) << io
        return logical

    def access(self, op):
        """Apply one operation; return the failing I/Os of a read, else None."""
        self.next_armed = {}
        row, mux = op.addr >> 2, op.addr & 3
        prow = self._phys_row(row)
        expect = data_bit(op.bg, op.addr, op.inverse)
        result = None
        if op.write:
            self._write_row(prow, mux, expect)
            for f in self.faults:
                if f.kind == FAULT_DECODER and (f.param & AF_ALSO) and f.row == prow:
                    self._write_row(f.arow, mux, expect)
        else:
            diff = self._read_row(prow, mux) ^ (((1 << self.bits) - 1) if expect else 0)
            result = []
            while diff:
                low = diff & -diff
                result.append(low.bit_length() - 1)
                diff ^= low
        self.armed = self.next_armed
        return result

    def idle(self):
        """A cycle without an operation."""
        self.armed = {}

    def run(self, ops):
        """Expected reports of a back-to-back operation stream.

        Returns a dict from operation index to :class:`FailReport` for every
        read that fails.
        """
        reports = {}
        for index, op in enumerate(ops):
            failing = self.access(op)
            if failing:
                reports[index] = FailReport.from_failing(op.addr >> 2, failing)
        return reports

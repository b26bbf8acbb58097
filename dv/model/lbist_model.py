#!/usr/bin/env python3
# =============================================================================
# lbist_model.py
# Reference model of the logic test subsystem
# =============================================================================
"""Reference model of ``bgw_lbist_top`` and of the testbench's slice.

Chains are held as bit planes: plane ``j`` is a 256-bit integer whose bit
``c`` is cell ``j`` of chain ``c``, so one shift of every chain is one
rotation of the plane list.

Times passed to the slice are in core clock periods. A transition fault needs
a change exactly one period before a capture, so shift edges of the tester
clock may be given any time that is never one period before a capture.
"""

import os
import re
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

# -----------------------------------------------------------------------------
# Fixed configuration
# -----------------------------------------------------------------------------
NUM_CHAINS = 256
NUM_CHANNELS = 8
CHAINS_PER_CHANNEL = NUM_CHAINS // NUM_CHANNELS
LFSR_WIDTH = 64
MISR_WIDTH = 64
WORD64 = (1 << 64) - 1
ALL_CHAINS = (1 << NUM_CHAINS) - 1

LFSR_POLY = 0x2000000400000201
MISR_POLY = 0x1B
INJECT_POS = (4, 12, 20, 28, 36, 44, 52, 60)

T0 = 4
T1 = 2

# Register offsets
REG = {
    "ID": 0x00, "MODE": 0x04, "CMD": 0x08, "STATUS": 0x0C, "ERROR": 0x10,
    "SEED_LO": 0x14, "SEED_HI": 0x18, "PATTERNS": 0x1C, "SHIFT_LEN": 0x20,
    "CLOCKING": 0x24, "QUIESCE_TIMEOUT": 0x28, "EXPECT_LO": 0x2C,
    "EXPECT_HI": 0x30, "MISR_LO": 0x34, "MISR_HI": 0x38,
    "PATTERNS_DONE": 0x3C, "CYCLES_LO": 0x40, "CYCLES_HI": 0x44,
    "IRQ_STATUS": 0x48, "IRQ_ENABLE": 0x4C, "MASK0": 0x50,
}
ID_VALUE = 0x42474C01

MODE_FUNCTIONAL = 0
MODE_LBIST = 1
MODE_COMPRESSED = 2
MODE_BYPASS = 3

CMD_START = 1
CMD_ABORT = 2

STATUS_BUSY = 1 << 0
STATUS_DONE = 1 << 1
STATUS_PASS = 1 << 2
STATUS_FAIL = 1 << 3
STATUS_ABORTED = 1 << 4
STATUS_ERROR = 1 << 5
STATUS_TEST_MODE = 1 << 6
STATUS_BOOT_DONE = 1 << 7
STATUS_PHASE_SHIFT = 8

IRQ_DONE = 1 << 0
IRQ_FAIL = 1 << 1
IRQ_ERROR = 1 << 2

ERROR_NONE = 0
ERROR_MODE = 1
ERROR_RANGE = 2
ERROR_TIMEOUT = 3
ERROR_SLICE_RESET = 4

PHASE_IDLE = 0
PHASE_QUIESCE = 1
PHASE_HANDOVER = 2
PHASE_INIT = 3
PHASE_FIRST_LOAD = 4
PHASE_SETTLE = 5
PHASE_CAPTURE = 6
PHASE_SETTLE_AFTER = 7
PHASE_UNLOAD = 8
PHASE_COMPARE = 9

DEFAULT_MAX_LEN = 32


def mask_register(offset_index):
    """Offset of ``MASK0`` to ``MASK7``."""
    return REG["MASK0"] + 4 * offset_index


def clocking_word(divider, capture, settle):
    return (divider & 0xF) | ((capture & 0x7) << 8) | ((settle & 0xF) << 16)


def parity(value):
    return value.bit_count() & 1


# -----------------------------------------------------------------------------
# LFSR, MISR and compaction
# -----------------------------------------------------------------------------
def inject_word(channels):
    """Injection word ``J`` of eight channel bits."""
    word = 0
    for channel, position in enumerate(INJECT_POS):
        if (channels >> channel) & 1:
            word |= 1 << position
    return word


def lfsr_step(state, channels=0):
    """One step of the LFSR, with the channel bits injected."""
    feedback = LFSR_POLY if state >> 63 else 0
    return ((state << 1) & WORD64) ^ feedback ^ inject_word(channels)


def lfsr_advance(state, steps):
    for _ in range(steps):
        state = lfsr_step(state)
    return state


def misr_step(state, inputs):
    feedback = MISR_POLY if state >> 63 else 0
    return ((state << 1) & WORD64) ^ feedback ^ inputs


def _nibble_table():
    table = []
    for byte in range(256):
        low = parity(byte & 0xF)
        high = parity(byte >> 4)
        table.append(low | (high << 1))
    return table


_NIBBLE = _nibble_table()


def misr_input(outputs, mask=0):
    """MISR input ``d`` of the chain outputs, with masked chains removed."""
    kept = outputs & ~mask & ALL_CHAINS
    data = kept.to_bytes(NUM_CHAINS // 8, "little")
    word = 0
    for index, byte in enumerate(data):
        if byte:
            word |= _NIBBLE[byte] << (2 * index)
    return word


def compressed_outputs(outputs, mask=0):
    """``tester_so_o`` in compressed mode."""
    kept = outputs & ~mask & ALL_CHAINS
    result = 0
    for channel in range(NUM_CHANNELS):
        group = (kept >> (CHAINS_PER_CHANNEL * channel)) & 0xFFFFFFFF
        result |= parity(group) << channel
    return result


def bypass_outputs(outputs):
    """``tester_so_o`` in bypass mode, mask not applied."""
    result = 0
    for channel in range(NUM_CHANNELS):
        chain = CHAINS_PER_CHANNEL * channel + CHAINS_PER_CHANNEL - 1
        result |= ((outputs >> chain) & 1) << channel
    return result


def bypass_inputs(channels, outputs):
    """``chain_si_o`` in bypass mode: each channel's chains in series."""
    result = 0
    for channel in range(NUM_CHANNELS):
        first = CHAINS_PER_CHANNEL * channel
        result |= ((channels >> channel) & 1) << first
        for k in range(1, CHAINS_PER_CHANNEL):
            result |= ((outputs >> (first + k - 1)) & 1) << (first + k)
    return result


# -----------------------------------------------------------------------------
# Phase shifter
# -----------------------------------------------------------------------------
def repo_root():
    return Path(os.environ.get("BGW_ROOT", str(Path(__file__).resolve().parents[2])))


_ROW = re.compile(r"^\s*(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$")


class PhaseShifter:
    """Taps of every chain, read from the specification's table.

    ``inputs(state)`` gives ``chain_si_o`` as a 256-bit integer. Eight tables,
    one for each byte of the LFSR, keep a step to eight look-ups.
    """

    def __init__(self, path=None):
        if path is None:
            path = repo_root() / "doc" / "lbist" / "phase_shifter.rst"
        taps = {}
        for line in Path(path).read_text().splitlines():
            match = _ROW.match(line)
            if match:
                values = [int(v) for v in match.groups()]
                taps[values[0]] = tuple(values[1:])
        if sorted(taps) != list(range(NUM_CHAINS)):
            raise ValueError(f"phase-shifter table in {path} lacks chains")
        self.taps = [taps[c] for c in range(NUM_CHAINS)]
        for row in self.taps:
            if len(set(row)) != 5 or max(row) >= LFSR_WIDTH:
                raise ValueError(f"bad phase-shifter row {row}")
        self._tables = []
        for byte_index in range(LFSR_WIDTH // 8):
            per_bit = []
            for bit in range(8):
                position = 8 * byte_index + bit
                word = 0
                for chain, row in enumerate(self.taps):
                    if position in row:
                        word |= 1 << chain
                per_bit.append(word)
            table = [0] * 256
            for value in range(1, 256):
                low = value & -value
                table[value] = table[value ^ low] ^ per_bit[low.bit_length() - 1]
            self._tables.append(table)

    def inputs(self, state):
        result = 0
        for byte_index, table in enumerate(self._tables):
            result ^= table[(state >> (8 * byte_index)) & 0xFF]
        return result

    def chain_bit(self, state, chain):
        bit = 0
        for tap in self.taps[chain]:
            bit ^= (state >> tap) & 1
        return bit


_SHIFTER = None


def phase_shifter():
    global _SHIFTER
    if _SHIFTER is None:
        _SHIFTER = PhaseShifter()
    return _SHIFTER


# -----------------------------------------------------------------------------
# Run timing
# -----------------------------------------------------------------------------
def pattern_cycles(shift_len, divider, capture, settle):
    return shift_len * divider + 2 * settle + capture


def run_cycles(patterns, shift_len, divider, capture, settle):
    """``CYCLES`` of a whole run."""
    return (T0 + patterns * pattern_cycles(shift_len, divider, capture, settle)
            + shift_len * divider + T1)


@dataclass(frozen=True)
class Edge:
    """One core edge of a run, counted from ``e0``."""

    edge: int
    pulse: int
    scan_en: int
    lfsr: str
    misr: str
    phase: int


def edge_schedule(patterns, shift_len, divider, capture, settle, functional=True):
    """Every edge from ``e0 + 1`` to ``E + 2`` with its pulse and scan enable.

    ``functional`` is set when the slice had its functional clock at ``e0``,
    which gives the pulse at edge 1.
    """
    edges = []
    edges.append(Edge(1, int(functional), 0, "hold", "hold", PHASE_HANDOVER))
    edges.append(Edge(2, 0, 0, "hold", "hold", PHASE_HANDOVER))
    edges.append(Edge(3, 0, 0, "hold", "hold", PHASE_HANDOVER))
    edges.append(Edge(4, 1, 1, "load", "clear", PHASE_INIT))
    step = shift_len * divider
    for k in range(1, step + 1):
        pulse = int(k % divider == 0)
        edges.append(Edge(4 + k, pulse, 1, "step" if pulse else "hold", "hold",
                          PHASE_FIRST_LOAD))
    for p in range(1, patterns + 1):
        base = 4 + step + (p - 1) * pattern_cycles(shift_len, divider, capture, settle)
        for k in range(1, settle + 1):
            edges.append(Edge(base + k, 0, 0, "hold", "hold", PHASE_SETTLE))
        for k in range(1, capture + 1):
            edges.append(Edge(base + settle + k, 1, 0, "hold", "hold", PHASE_CAPTURE))
        for k in range(1, settle + 1):
            edges.append(Edge(base + settle + capture + k, 0, 0, "hold", "hold",
                              PHASE_SETTLE_AFTER))
        start = base + 2 * settle + capture
        for k in range(1, step + 1):
            pulse = int(k % divider == 0)
            edges.append(Edge(start + k, pulse, 1, "step" if pulse else "hold",
                              "compact" if pulse else "hold", PHASE_UNLOAD))
    end = 4 + step + patterns * pattern_cycles(shift_len, divider, capture, settle)
    edges.append(Edge(end + 1, 0, 0, "hold", "hold", PHASE_COMPARE))
    edges.append(Edge(end + 2, 0, 0, "hold", "hold", PHASE_COMPARE))
    assert end + 2 == run_cycles(patterns, shift_len, divider, capture, settle)
    return edges


# -----------------------------------------------------------------------------
# Slice model
# -----------------------------------------------------------------------------
FAULT_NONE = 0
FAULT_STUCK0 = 1
FAULT_STUCK1 = 2
FAULT_SLOW_RISE = 3
FAULT_SLOW_FALL = 4
FAULT_BROKEN = 5

FAULT_NAMES = {
    FAULT_NONE: "none", FAULT_STUCK0: "stuck-at-0", FAULT_STUCK1: "stuck-at-1",
    FAULT_SLOW_RISE: "slow-to-rise", FAULT_SLOW_FALL: "slow-to-fall",
    FAULT_BROKEN: "broken chain",
}

MAX_FAULTS = 8


@dataclass(frozen=True)
class Fault:
    """A slice fault: ``cell`` is the flat cell number, except for a broken
    chain, which is given by ``chain`` and ``position`` (cell ``j``)."""

    kind: int
    cell: int = 0
    chain: int = 0
    position: int = 0

    def __str__(self):
        if self.kind == FAULT_BROKEN:
            return f"{FAULT_NAMES[self.kind]} {self.chain} at cell {self.position}"
        return f"{FAULT_NAMES[self.kind]} at cell {self.cell}"


def chain_lengths(max_len):
    return [max_len - ((5 * c) % 11) for c in range(NUM_CHAINS)]


@dataclass
class _Transition:
    changed_at: object = None
    before: int = 0


class SliceModel:
    """The testbench's slice: 256 chains, capture function, faults, X chains.

    ``values`` and ``unknown`` are lists of bit planes. A cell of an X chain
    holds an unknown value after a capture, kept as a set bit of ``unknown``.
    """

    def __init__(self, max_len=DEFAULT_MAX_LEN, faults=(), x_chains=0):
        if max_len < 11:
            raise ValueError("chain lengths need a MaxLen of 11 or more")
        self.max_len = max_len
        self.lengths = chain_lengths(max_len)
        self.starts = []
        total = 0
        for length in self.lengths:
            self.starts.append(total)
            total += length
        self.cells = total
        self.length_groups = {}
        for chain, length in enumerate(self.lengths):
            self.length_groups[length] = self.length_groups.get(length, 0) | (1 << chain)
        self.faults = list(faults)
        self.x_chains = x_chains
        self._flat = []
        for chain, length in enumerate(self.lengths):
            for cell in range(length):
                self._flat.append((chain, cell))
        count = self.cells
        self._next = [(i + 1) % count for i in range(count)]
        self._gather7 = [(7 * i + 3) % count for i in range(count)]
        self._gather13 = [(13 * i + 5) % count for i in range(count)]
        self._x_cells = [i for i, (chain, _) in enumerate(self._flat) if (x_chains >> chain) & 1]
        self.reset()

    # Location of a flat cell
    def locate(self, cell):
        return self._flat[cell]

    def flat(self, chain, position):
        return self.starts[chain] + position

    def reset(self):
        self.values = deque([0] * self.max_len)
        self.unknown = deque([0] * self.max_len)
        self.track = {f.cell: _Transition() for f in self.faults
                      if f.kind in (FAULT_SLOW_RISE, FAULT_SLOW_FALL)}

    def copy(self):
        other = SliceModel.__new__(SliceModel)
        other.__dict__.update(self.__dict__)
        other.values = deque(self.values)
        other.unknown = deque(self.unknown)
        other.track = {k: _Transition(v.changed_at, v.before) for k, v in self.track.items()}
        other.faults = list(self.faults)
        return other

    def set_faults(self, faults):
        self.faults = list(faults)
        self.track = {f.cell: _Transition() for f in self.faults
                      if f.kind in (FAULT_SLOW_RISE, FAULT_SLOW_FALL)}

    def set_x_chains(self, x_chains):
        self.x_chains = x_chains
        self._x_cells = [i for i, (chain, _) in enumerate(self._flat)
                         if (x_chains >> chain) & 1]

    # Cell access
    def cell(self, chain, position):
        """Value of one cell, or None when unknown."""
        if (self.unknown[position] >> chain) & 1:
            return None
        return (self.values[position] >> chain) & 1

    def chain_value(self, chain):
        """Cells of one chain as an integer, bit ``j`` for cell ``j``; None if any is unknown."""
        value = 0
        for position in range(self.lengths[chain]):
            bit = self.cell(chain, position)
            if bit is None:
                return None
            value |= bit << position
        return value

    def load_chain(self, chain, value):
        for position in range(self.lengths[chain]):
            bit = 1 << chain
            if (value >> position) & 1:
                self.values[position] |= bit
            else:
                self.values[position] &= ~bit
            self.unknown[position] &= ~bit

    def outputs(self):
        """``chain_so_i`` as a 256-bit integer and its unknown bits."""
        value = 0
        unknown = 0
        for length, chains in self.length_groups.items():
            value |= self.values[length - 1] & chains
            unknown |= self.unknown[length - 1] & chains
        return value, unknown

    def _tracked(self):
        return {cell: self._get_flat(cell) for cell in self.track}

    def _get_flat(self, cell):
        chain, position = self._flat[cell]
        return (self.values[position] >> chain) & 1

    def _note_changes(self, before, time):
        for cell, old in before.items():
            new = self._get_flat(cell)
            if new != old:
                self.track[cell].changed_at = time
                self.track[cell].before = old

    def shift(self, inputs, time=None, unknown_inputs=0):
        """One shift of every chain; returns the outputs shifted out."""
        before = self._tracked() if self.track else None
        out = self.outputs()
        self.values.pop()
        self.values.appendleft(inputs & ALL_CHAINS)
        self.unknown.pop()
        self.unknown.appendleft(unknown_inputs & ALL_CHAINS)
        for fault in self.faults:
            if fault.kind == FAULT_BROKEN:
                self.values[fault.position] &= ~(1 << fault.chain)
                self.unknown[fault.position] &= ~(1 << fault.chain)
        if before is not None:
            self._note_changes(before, time)
        return out

    def capture(self, time=None):
        """One capture pulse at core time ``time``."""
        before = self._tracked() if self.track else None
        count = self.cells
        values = [0] * count
        unknown = [0] * count
        for i, (chain, position) in enumerate(self._flat):
            values[i] = (self.values[position] >> chain) & 1
            unknown[i] = (self.unknown[position] >> chain) & 1

        # Logic's view
        for i in self._x_cells:
            values[i] = 0
            unknown[i] = 0
        for fault in self.faults:
            if fault.kind in (FAULT_SLOW_RISE, FAULT_SLOW_FALL):
                entry = self.track[fault.cell]
                if (time is not None and entry.changed_at is not None
                        and entry.changed_at == time - 1 and not unknown[fault.cell]):
                    rose = entry.before == 0 and values[fault.cell] == 1
                    fell = entry.before == 1 and values[fault.cell] == 0
                    if (fault.kind == FAULT_SLOW_RISE and rose) or \
                            (fault.kind == FAULT_SLOW_FALL and fell):
                        values[fault.cell] = entry.before

        # Capture function, three-valued
        gather_next = self._next
        gather7 = self._gather7
        gather13 = self._gather13
        new_values = [0] * count
        new_unknown = [0] * count
        any_unknown = any(unknown)
        for i in range(count):
            a = values[i] ^ values[gather_next[i]]
            p = values[gather7[i]]
            q = values[gather13[i]]
            if any_unknown:
                xa = unknown[i] | unknown[gather_next[i]]
                xp = unknown[gather7[i]]
                xq = unknown[gather13[i]]
                known_zero = (not xp and p == 0) or (not xq and q == 0)
                if known_zero:
                    xand, vand = 0, 0
                else:
                    xand, vand = xp | xq, p & q
                new_unknown[i] = xa | xand
                new_values[i] = 0 if new_unknown[i] else a ^ vand
            else:
                new_values[i] = a ^ (p & q)

        for i in self._x_cells:
            new_values[i] = 0
            new_unknown[i] = 1
        for fault in self.faults:
            if fault.kind == FAULT_STUCK0:
                new_values[fault.cell] = 0
                new_unknown[fault.cell] = 0
            elif fault.kind == FAULT_STUCK1:
                new_values[fault.cell] = 1
                new_unknown[fault.cell] = 0

        planes = [0] * self.max_len
        xplanes = [0] * self.max_len
        for i, (chain, position) in enumerate(self._flat):
            if new_values[i]:
                planes[position] |= 1 << chain
            if new_unknown[i]:
                xplanes[position] |= 1 << chain
        self.values = deque(planes)
        self.unknown = deque(xplanes)
        if before is not None:
            self._note_changes(before, time)


# -----------------------------------------------------------------------------
# LBIST run
# -----------------------------------------------------------------------------
@dataclass
class RunResult:
    signature: int
    patterns_done: int
    cycles: int
    interval: list = field(default_factory=list)
    unknown: bool = False
    lfsr: int = 0

    def passes(self, expect):
        return not self.unknown and self.signature == expect


class LbistModel:
    """The subsystem's LFSR and MISR with the slice model beside them.

    A core reset returns the LFSR and the MISR to zero. An ``lfsr`` of None
    stands for an unknown value, whose init pulse shifts unknown bits into
    the chains.
    """

    def __init__(self, max_len=DEFAULT_MAX_LEN, faults=(), x_chains=0, lfsr=0):
        self.slice = SliceModel(max_len, faults, x_chains)
        self.shifter = phase_shifter()
        self.lfsr = lfsr
        self.misr = 0

    def core_reset(self, lfsr=0):
        self.lfsr = lfsr
        self.misr = 0

    def slice_reset(self):
        self.slice.reset()

    def _chain_inputs(self):
        if self.lfsr is None:
            return 0, ALL_CHAINS
        return self.shifter.inputs(self.lfsr), 0

    def run(self, seed, patterns, shift_len, divider=1, capture=2, settle=4, mask=0):
        """One whole run; returns its :class:`RunResult`."""
        slice_model = self.slice
        step = shift_len * divider
        unknown = False
        interval = []

        # Init pulse
        inputs, unknown_inputs = self._chain_inputs()
        slice_model.shift(inputs, T0, unknown_inputs)
        self.lfsr = seed & WORD64
        self.misr = 0

        # First load
        for j in range(1, shift_len + 1):
            slice_model.shift(self.shifter.inputs(self.lfsr), T0 + j * divider)
            self.lfsr = lfsr_step(self.lfsr)

        for p in range(1, patterns + 1):
            base = T0 + step + (p - 1) * pattern_cycles(shift_len, divider, capture, settle)
            for k in range(1, capture + 1):
                slice_model.capture(base + settle + k)
            start = base + 2 * settle + capture
            for j in range(1, shift_len + 1):
                outputs, outputs_unknown = slice_model.shift(
                    self.shifter.inputs(self.lfsr), start + j * divider)
                if outputs_unknown & ~mask & ALL_CHAINS:
                    unknown = True
                self.misr = misr_step(self.misr, misr_input(outputs, mask))
                self.lfsr = lfsr_step(self.lfsr)
            interval.append(None if unknown else self.misr)

        return RunResult(
            signature=self.misr,
            patterns_done=patterns,
            cycles=run_cycles(patterns, shift_len, divider, capture, settle),
            interval=interval,
            unknown=unknown,
            lfsr=self.lfsr,
        )


def good_signature(seed, patterns, shift_len, divider=1, capture=2, settle=4, mask=0,
                   max_len=DEFAULT_MAX_LEN, faults=(), x_chains=0, lfsr=0):
    """Signature of a run on a freshly reset slice."""
    model = LbistModel(max_len, faults, x_chains, lfsr)
    return model.run(seed, patterns, shift_len, divider, capture, settle, mask)


# -----------------------------------------------------------------------------
# Tester modes
# -----------------------------------------------------------------------------
class TesterModel:
    """Shift edges and capture bursts of the tester modes on a slice model.

    ``compressed_edge`` and ``bypass_edge`` return the ``tester_so_o`` value
    strobed before the edge (None where an unknown bit reaches it).
    """

    def __init__(self, slice_model, lfsr=0, mask=0):
        self.slice = slice_model
        self.shifter = phase_shifter()
        self.lfsr = lfsr
        self.mask = mask

    def compressed_outputs(self):
        outputs, unknown = self.slice.outputs()
        if unknown & ~self.mask & ALL_CHAINS:
            return None
        return compressed_outputs(outputs, self.mask)

    def bypass_outputs(self):
        outputs, unknown = self.slice.outputs()
        channels_unknown = bypass_outputs(unknown)
        if channels_unknown:
            return None
        return bypass_outputs(outputs)

    def compressed_edge(self, channels, update=False, time=None):
        strobe = self.compressed_outputs()
        self.slice.shift(self.shifter.inputs(self.lfsr), time)
        self.lfsr = 0 if update else lfsr_step(self.lfsr, channels)
        return strobe

    def bypass_edge(self, channels, time=None):
        strobe = self.bypass_outputs()
        outputs, unknown = self.slice.outputs()
        inputs = bypass_inputs(channels, outputs)
        unknown_inputs = bypass_inputs(0, unknown)
        self.slice.shift(inputs, time, unknown_inputs)
        return strobe

    def capture_burst(self, capture, time):
        """``capture`` pulses on consecutive core edges from ``time``."""
        for k in range(capture):
            self.slice.capture(time + k)

    def compressed_pattern(self, channel_bits, time=None):
        """A whole compressed pattern: ``channel_bits[k-1]`` at edge ``k``.

        The first edge carries the update. Returns the strobes before every
        edge.
        """
        strobes = []
        for k, channels in enumerate(channel_bits, start=1):
            edge_time = None if time is None else time + k
            strobes.append(self.compressed_edge(channels, update=(k == 1), time=edge_time))
        return strobes


def compressed_chain_bits(channel_bits):
    """Chain inputs of every edge of a compressed pattern, from a cleared LFSR.

    Returns a list whose entry ``k-1`` is ``chain_si_o`` at edge ``k``.
    """
    shifter = phase_shifter()
    state = None
    result = []
    for k, channels in enumerate(channel_bits, start=1):
        result.append(shifter.inputs(state if state is not None else 0))
        state = 0 if k == 1 else lfsr_step(state, channels)
    return result


# -----------------------------------------------------------------------------
# Self-checks of the model
# -----------------------------------------------------------------------------
def _poly_mulmod(a, b, poly, degree):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if (a >> degree) & 1:
            a ^= poly
    return result


def _poly_powmod(exponent, poly, degree):
    result = 1
    base = 2
    while exponent:
        if exponent & 1:
            result = _poly_mulmod(result, base, poly, degree)
        base = _poly_mulmod(base, base, poly, degree)
        exponent >>= 1
    return result


def self_check():
    """Properties that the model must have whatever the design does."""
    import random

    rng = random.Random(7)
    failures = []

    def check(condition, text):
        if not condition:
            failures.append(text)

    # LFSR step is multiplication by x
    full_lfsr = (1 << 64) | LFSR_POLY
    for _ in range(200):
        state = rng.getrandbits(64)
        check(lfsr_step(state) == _poly_mulmod(state, 2, full_lfsr, 64), "LFSR step is not x times")

    # LFSR polynomial primitive: order 2^64 - 1
    order = (1 << 64) - 1
    factors = (3, 5, 17, 257, 641, 65537, 6700417)
    product = 1
    for factor in factors:
        product *= factor
    check(product == order, "factors of 2^64 - 1")
    check(_poly_powmod(order, full_lfsr, 64) == 1, "x^(2^64-1) is not 1")
    for factor in factors:
        check(_poly_powmod(order // factor, full_lfsr, 64) != 1,
              f"LFSR period divides (2^64-1)/{factor}")

    # LFSR period from a state: x^k times
    state = 1
    for _ in range(1000):
        state = lfsr_step(state)
    check(state == _poly_powmod(1000, full_lfsr, 64), "LFSR after 1000 steps")

    # Injection is linear and enters at the listed bits
    for channel, position in enumerate(INJECT_POS):
        check(lfsr_step(0, 1 << channel) == 1 << position, f"injector {channel}")

    # MISR linearity
    full_misr = (1 << 64) | MISR_POLY
    check(misr_step(1 << 63, 0) == MISR_POLY, "MISR feedback")
    a = [rng.getrandbits(64) for _ in range(50)]
    b = [rng.getrandbits(64) for _ in range(50)]
    sa = sb = sab = 0
    for x, y in zip(a, b):
        sa, sb, sab = misr_step(sa, x), misr_step(sb, y), misr_step(sab, x ^ y)
    check(sab == sa ^ sb, "MISR not linear")
    check(_poly_mulmod(5, 2, full_misr, 64) == misr_step(5, 0), "MISR step is not x times")

    # MISR input and channel compaction
    outputs = rng.getrandbits(256)
    mask = rng.getrandbits(256)
    word = misr_input(outputs, mask)
    kept = outputs & ~mask
    for i in range(64):
        expected = parity((kept >> (4 * i)) & 0xF)
        check((word >> i) & 1 == expected, f"MISR input bit {i}")
    check(misr_input(outputs, ALL_CHAINS) == 0, "full mask leaves input")
    so = compressed_outputs(outputs, mask)
    for g in range(8):
        check((so >> g) & 1 == parity((kept >> (32 * g)) & 0xFFFFFFFF), f"channel {g}")

    # Phase shifter against the tap rows
    shifter = phase_shifter()
    for _ in range(20):
        state = rng.getrandbits(64)
        vector = shifter.inputs(state)
        for chain in range(0, 256, 17):
            check((vector >> chain) & 1 == shifter.chain_bit(state, chain), f"shifter chain {chain}")
    check(shifter.taps[0] == (62, 53, 25, 14, 8), "shifter row 0")
    check(shifter.taps[255] == (58, 39, 21, 15, 13), "shifter row 255")

    # Cycle formula against the edge schedule
    for args in ((1, 1, 1, 1, 2), (3, 5, 2, 2, 4), (2, 7, 8, 4, 15), (4, 3, 4, 3, 2)):
        edges = edge_schedule(*args)
        check(edges[-1].edge == run_cycles(*args), f"schedule end {args}")
        check([e.edge for e in edges] == list(range(1, edges[-1].edge + 1)), f"schedule gaps {args}")
        patterns, shift_len = args[0], args[1]
        check(sum(e.misr == "compact" for e in edges) == patterns * shift_len, f"compacts {args}")
        check(sum(e.lfsr == "step" for e in edges) == (patterns + 1) * shift_len, f"steps {args}")
        check(sum(e.pulse and not e.scan_en for e in edges) == patterns * args[3] + 1,
              f"capture pulses {args}")
    check(run_cycles(10, 16, 1, 2, 2) == 4 + 10 * (16 + 4 + 2) + 16 + 2, "formula")

    # Slice model: lengths, determinism, reset
    lengths = chain_lengths(32)
    check(lengths[0] == 32 and lengths[1] == 27 and lengths[255] == 32 - (1275 % 11), "lengths")
    first = good_signature(0x1234, 6, 32, max_len=32)
    second = good_signature(0x1234, 6, 32, max_len=32)
    check(first.signature == second.signature and not first.unknown, "slice not deterministic")
    other = good_signature(0x1235, 6, 32, max_len=32)
    check(other.signature != first.signature, "seed does not matter")

    # Interval signature: a shorter run ends where the longer run was
    short = good_signature(0x1234, 3, 32, max_len=32)
    check(short.signature == first.interval[2], "interval signature")

    # Divider and settle leave the data path alone without transition faults
    slow = good_signature(0x1234, 6, 32, divider=4, settle=9, max_len=32)
    check(slow.signature == first.signature, "divider changes a good signature")

    # Stuck-at faults change the signature; a masked X chain does not
    for value, kind in ((0, FAULT_STUCK0), (1, FAULT_STUCK1)):
        faulty = good_signature(0x1234, 6, 32, max_len=32, faults=[Fault(kind, cell=100)])
        check(faulty.signature != first.signature, f"stuck-at-{value} not seen")
    x_chain = 1 << 40
    unmasked = good_signature(0x1234, 6, 32, max_len=32, x_chains=x_chain)
    check(unmasked.unknown, "unmasked X chain not flagged")
    masked = good_signature(0x1234, 6, 32, max_len=32, x_chains=x_chain, mask=x_chain)
    check(not masked.unknown, "masked X chain leaks")

    # Transition faults need two capture pulses
    rise = [Fault(FAULT_SLOW_RISE, cell=c) for c in (10, 500, 3000)]
    for fault_set in (rise, [Fault(FAULT_SLOW_FALL, cell=c) for c in (10, 500, 3000)]):
        one = good_signature(0x99, 8, 32, capture=1, max_len=32, faults=fault_set)
        one_good = good_signature(0x99, 8, 32, capture=1, max_len=32)
        check(one.signature == one_good.signature, "transition fault seen with K = 1")
        two = good_signature(0x99, 8, 32, capture=2, max_len=32, faults=fault_set)
        two_good = good_signature(0x99, 8, 32, capture=2, max_len=32)
        check(two.signature != two_good.signature, "transition fault missed with K = 2")

    # Compressed mode: a cleared LFSR gives zero inputs at the second edge
    bits = compressed_chain_bits([0xFF, 0x01, 0x00])
    check(bits[1] == 0, "update edge does not clear")
    check(bits[2] == shifter.inputs(lfsr_step(0, 0x01)), "injection reaches the chains")

    return failures


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def _number(text):
    return int(text, 0)


def main(argv):
    import argparse

    parser = argparse.ArgumentParser(description="Logic test subsystem model")
    sub = parser.add_subparsers(dest="command", required=True)
    sig = sub.add_parser("signature", help="signature of a run on a reset slice")
    sig.add_argument("--max-len", type=int, default=DEFAULT_MAX_LEN)
    sig.add_argument("--seed", type=_number, default=1)
    sig.add_argument("--patterns", type=int, default=1024)
    sig.add_argument("--shift-len", type=int, default=1024)
    sig.add_argument("--divider", type=int, default=1)
    sig.add_argument("--capture", type=int, default=2)
    sig.add_argument("--settle", type=int, default=4)
    sig.add_argument("--mask", type=_number, default=0)
    sig.add_argument("--x-chains", type=_number, default=0)
    sig.add_argument("--lfsr", type=_number, default=0,
                     help="LFSR before the init pulse, zero after a core reset")
    sig.add_argument("--decimal", action="store_true", help="print in decimal")
    sub.add_parser("check", help="self-checks of the model")
    args = parser.parse_args(argv)

    if args.command == "check":
        failures = self_check()
        for text in failures:
            print(f"FAIL: {text}")
        print(f"model check: {len(failures)} failures")
        return 1 if failures else 0

    result = good_signature(args.seed, args.patterns, args.shift_len, args.divider,
                            args.capture, args.settle, args.mask, args.max_len,
                            x_chains=args.x_chains, lfsr=args.lfsr)
    if result.unknown:
        print("signature holds unknown bits", file=sys.stderr)
        return 1
    print(result.signature if args.decimal else f"{result.signature:016x}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

# =============================================================================
# lbist_encoder.py
# Care-bit encoder for compressed tester patterns
# =============================================================================

import os
import random
import re
from dataclasses import dataclass, field
from pathlib import Path

# -----------------------------------------------------------------------------
# Decompressor constants
# -----------------------------------------------------------------------------
LFSR_WIDTH   = 64
LFSR_MASK    = (1 << LFSR_WIDTH) - 1
LFSR_POLY    = 0x2000000400000201
NUM_CHAINS   = 256
NUM_CHANNELS = 8
INJECT_POS   = (4, 12, 20, 28, 36, 44, 52, 60)
EXTRA_EDGES  = 8


# -----------------------------------------------------------------------------
# Phase-shifter table
# -----------------------------------------------------------------------------
def _table_path():
    root = os.environ.get("BGW_ROOT", str(Path(__file__).resolve().parents[2]))
    return Path(root) / "doc" / "lbist" / "phase_shifter.rst"


def load_taps(path=None):
    """Five LFSR bits of each chain, read from the specification's table."""
    taps = {}
    row = re.compile(r"^\s*(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$")
    for line in Path(path or _table_path()).read_text().splitlines():
        match = row.match(line)
        if match:
            values = [int(v) for v in match.groups()]
            taps[values[0]] = tuple(values[1:])
    if sorted(taps) != list(range(NUM_CHAINS)):
        raise ValueError("phase-shifter table does not list every chain once")
    for chain, bits in taps.items():
        if len(set(bits)) != 5 or max(bits) >= LFSR_WIDTH:
            raise ValueError(f"chain {chain}: bad taps {bits}")
    return [taps[c] for c in range(NUM_CHAINS)]


TAPS = load_taps()
TAP_MASKS = [sum(1 << t for t in bits) for bits in TAPS]


# -----------------------------------------------------------------------------
# LFSR and phase shifter
# -----------------------------------------------------------------------------
def inject_word(channels):
    """Injection vector J of one edge from its eight channel bits."""
    word = 0
    for channel, position in enumerate(INJECT_POS):
        if (channels >> channel) & 1:
            word |= 1 << position
    return word


def lfsr_step(state, channels=0):
    """One step of the LFSR with the channel bits injected."""
    feedback = LFSR_POLY if (state >> (LFSR_WIDTH - 1)) & 1 else 0
    return ((state << 1) & LFSR_MASK) ^ feedback ^ inject_word(channels)


def phase_shift(state):
    """Chain inputs of one LFSR state, chain ``c`` in bit ``c``."""
    word = 0
    for chain, mask in enumerate(TAP_MASKS):
        if (state & mask).bit_count() & 1:
            word |= 1 << chain
    return word


def chain_bit(state, chain):
    return (state & TAP_MASKS[chain]).bit_count() & 1


# -----------------------------------------------------------------------------
# Replay of channel data
# -----------------------------------------------------------------------------
# A pattern is a list of N channel words, one for each shift edge, the first
# being the clearing edge with tester_update_i high.
def edge_states(channel_data, start_state=0):
    """LFSR state before each edge of a pattern, edge 1 first.

    Edge 1 carries the update and clears the LFSR, so its channel bits and
    the state it starts from reach no chain cell that a pattern loads.
    """
    states = []
    state = start_state
    for edge, channels in enumerate(channel_data, start=1):
        states.append(state)
        state = 0 if edge == 1 else lfsr_step(state, channels)
    return states


def expand(channel_data, lengths, start_state=0):
    """Chain contents after a pattern, as one list of cells per chain.

    Cell ``j`` of a chain, counted from its scan input, holds the value
    shifted in at edge ``N - j``.
    """
    states = edge_states(channel_data, start_state)
    edges = len(channel_data)
    contents = []
    for chain, length in enumerate(lengths):
        if length > edges:
            raise ValueError(f"chain {chain} longer than the pattern")
        contents.append([chain_bit(states[edges - 1 - j], chain) for j in range(length)])
    return contents


def shift_in_words(channel_data, start_state=0):
    """``chain_si_o`` at each edge of a pattern."""
    return [phase_shift(s) for s in edge_states(channel_data, start_state)]


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------
@dataclass
class Encoding:
    """Outcome of one pattern: channel data, or the care bit that failed."""

    ok: bool
    edges: int
    channel_data: list = field(default_factory=list)
    care_bits: int = 0
    rank: int = 0
    conflict: tuple = None


def pattern_edges(longest):
    return longest + EXTRA_EDGES


def encode(care, longest, fill=None):
    """Channel data that loads every care bit of ``care``.

    ``care`` maps (chain, cell) to the bit wanted there, with cells counted
    from the scan input and below ``longest``, the longest chain used.
    ``fill`` is a random.Random for the free channel bits, or None for
    zeros. The result's ``conflict`` names the first care bit that cannot be
    met together with the ones before it.
    """
    edges = pattern_edges(longest)
    by_edge = {}
    for (chain, cell), value in care.items():
        if not 0 <= chain < NUM_CHAINS or not 0 <= cell < longest:
            raise ValueError(f"care bit outside the chains: {(chain, cell)}")
        by_edge.setdefault(edges - cell, []).append((chain, cell, value & 1))

    # Symbolic state: bit t of the LFSR as a set of channel variables.
    # Variable 8 * (k - 2) + g is channel g at edge k, for k from 2 to N - 1.
    symbolic = [0] * LFSR_WIDTH
    pivots = {}
    result = Encoding(ok=True, edges=edges, care_bits=len(care))

    for edge in range(2, edges + 1):
        for chain, cell, value in sorted(by_edge.get(edge, ())):
            row = 0
            for tap in TAPS[chain]:
                row ^= symbolic[tap]
            rhs = value

            # Reduction on the newest variable
            while row:
                top = row.bit_length() - 1
                if top not in pivots:
                    pivots[top] = (row, rhs)
                    break
                pivot_row, pivot_rhs = pivots[top]
                row ^= pivot_row
                rhs ^= pivot_rhs
            if not row and rhs:
                result.ok = False
                result.conflict = (chain, cell, value)
                result.rank = len(pivots)
                return result

        if edge < edges:
            base = NUM_CHANNELS * (edge - 2)
            top_bit = symbolic[LFSR_WIDTH - 1]
            shifted = [0] + symbolic[:-1]
            for t in range(LFSR_WIDTH):
                if (LFSR_POLY >> t) & 1:
                    shifted[t] ^= top_bit
            for channel, position in enumerate(INJECT_POS):
                shifted[position] ^= 1 << (base + channel)
            symbolic = shifted

    # Back substitution, oldest variable first
    variables = NUM_CHANNELS * (edges - 2)
    solution = 0
    for index in range(variables):
        if index in pivots:
            row, rhs = pivots[index]
            below = row & ((1 << index) - 1)
            bit = rhs ^ ((below & solution).bit_count() & 1)
        else:
            bit = fill.getrandbits(1) if fill else 0
        solution |= bit << index

    def free_word():
        return fill.getrandbits(NUM_CHANNELS) if fill else 0

    data = [free_word()]
    for edge in range(2, edges):
        data.append((solution >> (NUM_CHANNELS * (edge - 2))) & 0xFF)
    data.append(free_word())
    result.channel_data = data
    result.rank = len(pivots)
    return result


def check(care, encoding, lengths, start_state=0):
    """Care bits that the replayed channel data does not load."""
    contents = expand(encoding.channel_data, lengths, start_state)
    return [(c, j, v) for (c, j), v in sorted(care.items()) if contents[c][j] != v]


# -----------------------------------------------------------------------------
# Random patterns
# -----------------------------------------------------------------------------
def random_care(rng, lengths, count):
    """``count`` care bits at distinct random cells, with random values."""
    cells = []
    for chain, length in enumerate(lengths):
        cells.extend((chain, j) for j in range(length))
    return {cell: rng.getrandbits(1) for cell in rng.sample(cells, count)}


def care_limit(longest, share=0.8):
    """Care bits at ``share`` of the injected variables, ``8 N`` of them."""
    return int(share * NUM_CHANNELS * pattern_edges(longest))


def random_pattern(seed, lengths, share=0.8):
    rng = random.Random(seed)
    care = random_care(rng, lengths, care_limit(max(lengths), share))
    return care, rng

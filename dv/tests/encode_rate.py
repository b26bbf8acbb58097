#!/usr/bin/env python3
# =============================================================================
# encode_rate.py
# Encoding rate of random compressed patterns
# =============================================================================

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.lbist_encoder import (  # noqa: E402
    NUM_CHAINS, NUM_CHANNELS, care_limit, chain_bit, check, edge_states, encode,
    pattern_edges, random_pattern,
)

# -----------------------------------------------------------------------------
# Target
# -----------------------------------------------------------------------------
TARGET = 0.99
SHARE  = 0.8
RUNS   = ((32, 500), (1024, 50))


def seed_of(longest, index):
    return 1_000_003 * longest + index


def unencodable(care, longest):
    """Second opinion on a miss, from replayed unit injections.

    Each channel bit's effect on the care cells is found by replaying a
    pattern with that bit alone set, and the system is eliminated on the
    oldest variable in shuffled order, so it shares no step with the encoder.
    """
    edges = pattern_edges(longest)
    cells = sorted(care)
    rows = [0] * len(cells)
    for variable in range(NUM_CHANNELS * (edges - 2)):
        data = [0] * edges
        data[1 + variable // NUM_CHANNELS] = 1 << (variable % NUM_CHANNELS)
        states = edge_states(data)
        for index, (chain, cell) in enumerate(cells):
            if chain_bit(states[edges - 1 - cell], chain):
                rows[index] |= 1 << variable

    order = list(range(len(cells)))
    random.Random(len(cells)).shuffle(order)
    pivots = {}
    for index in order:
        row, rhs = rows[index], care[cells[index]]
        while row:
            low = (row & -row).bit_length() - 1
            if low not in pivots:
                pivots[low] = (row, rhs)
                break
            row ^= pivots[low][0]
            rhs ^= pivots[low][1]
        if not row and rhs:
            return True
    return False


def measure(longest, count, share):
    lengths = [longest] * NUM_CHAINS
    misses = []
    wrong = []
    for index in range(count):
        seed = seed_of(longest, index)
        care, rng = random_pattern(seed, lengths, share)
        start_state = rng.getrandbits(64)
        result = encode(care, longest, fill=rng)
        if not result.ok:
            misses.append((seed, result))
            continue

        # Replay from a random state before the clearing edge
        errors = check(care, result, lengths, start_state)
        if errors:
            wrong.append((seed, errors))
    return misses, wrong


def main():
    parser = argparse.ArgumentParser(description="Encoding rate of random compressed patterns")
    parser.add_argument("--share", type=float, default=SHARE)
    args = parser.parse_args()

    failed = False
    for longest, count in RUNS:
        misses, wrong = measure(longest, count, args.share)
        encoded = count - len(misses)
        rate = encoded / count
        met = rate >= TARGET
        print(f"shift length {longest:5d}: {pattern_edges(longest)} edges, "
              f"{care_limit(longest, args.share)} care bits, "
              f"{encoded}/{count} encoded ({100 * rate:.1f}%, target "
              f"{100 * TARGET:.0f}%) {'met' if met else 'MISSED'}")
        for seed, result in misses:
            chain, cell, value = result.conflict
            care, _ = random_pattern(seed, [longest] * NUM_CHAINS, args.share)
            confirmed = unencodable(care, longest)
            print(f"  miss: seed {seed}, care bit {value} at chain {chain} cell {cell}, "
                  f"rank {result.rank} of {result.care_bits}, "
                  f"{'no solution' if confirmed else 'SOLVABLE by replay'}")
            failed |= not confirmed
        for seed, errors in wrong:
            print(f"  replay error: seed {seed}, {len(errors)} care bits not loaded, "
                  f"first {errors[0]}")
        failed |= not met or bool(wrong)

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

# =============================================================================
# test_lbist_core_reset.py
# Core resets at random sub-cycle offsets against the edge monitor
# =============================================================================
"""Core resets at random sub-cycle offsets in every phase of an LBIST run, of a
tester shift and of a capture burst.

The core reset takes effect at the second ``clk_i`` edge after ``rst_ni``
falls (specification, section 3.2). The harness's edge monitor
(``bgw_lb_edge_monitor``) fails any test in which a gate enable, the
multiplexer select, the slice-side state or a strobe into it changes other
than at a rising edge of ``clk_i``, or the tester gate's enable changes close
to a rising edge of ``test_clk_i``, or the tester raises ``test_clk_i`` while
``rst_ni`` is low in a tester mode. Every case checks it, beside the outcome
that the reused reset suites check: the run or burst as scheduled up to the
edge at which the reset takes effect, no pulse after it, a held or
functional slice as the specification gives, reset values and a later run or
session against the model.

The offsets are drawn from ``COCOTB_RANDOM_SEED``, and each case's label
names its offset, so a failing case can be run again with the same seed.
"""

import random

from lbist_env import CLK_PERIOD_PS, lbist_test
from model import lbist_model as lm
from test_lbist_ctl_reset import phase_points, run_config
from test_lbist_edges import LOW_PHASE_PS, core_reset_run_cases, tester_burst_resets
from test_lbist_edges_tck import TESTER_CYCLE_PS, TESTER_RISE_PS, core_reset_shift_cases

# Offsets around a core edge: a whole period, never on the edge itself
EDGE_SPAN_PS = LOW_PHASE_PS - 1


def rng_of(env, salt):
    return random.Random(env.seed * 7919 + salt)


def edge_offset(rng):
    """An offset from a core edge's rise, in ps, within one period and not zero."""
    offset = 0
    while offset == 0:
        offset = rng.randint(-EDGE_SPAN_PS, EDGE_SPAN_PS)
    return offset


# -----------------------------------------------------------------------------
# LBIST run
# -----------------------------------------------------------------------------
def run_phase_points(config):
    """An edge of every phase of the run, the hand-over edges and the run's end, from e0."""
    done = config.cycles()
    points = [("quiesce wait", None), ("e0-2", -2), ("e0-1", -1), ("e0", 0), ("e0+1", 1),
              ("e0+2", 2), ("e0+3", 3)]
    points += [(name, point) for name, point in phase_points(config) if point != 1]
    points += [("E+1", done - 1), ("E+2", done)]
    return points


@lbist_test(test_clock=False)
async def core_reset_random_in_run(env):
    """Core reset at a random sub-cycle offset near an edge of every phase of an LBIST run,
    twice each: no change off the core clock's edges, the run as scheduled up to the reset's
    edge, held or functional slice, reset values, then a run against the model."""
    rng = rng_of(env, 1)
    config = run_config(env, 0xC0DE5)
    cases = [(name, point, edge_offset(rng)) for name, point in run_phase_points(config)
             for _ in range(2)]
    env.dut._log.info(f"run cases: {cases}")
    await core_reset_run_cases(env, window=None, cases=cases)


# -----------------------------------------------------------------------------
# Tester shift
# -----------------------------------------------------------------------------
def shift_offset(rng):
    """A reset fall from a tester rise, in ps: anywhere in the tester cycle around it."""
    offset = 0
    while offset == 0:
        offset = rng.randint(-TESTER_RISE_PS + 1000, TESTER_CYCLE_PS - TESTER_RISE_PS - 1)
    return offset


@lbist_test(test_clock=False)
async def core_reset_random_in_shift(env):
    """Core reset at random offsets from a tester clock edge and random core clock phases in
    compressed and bypass shifts: whole tester pulses, none after the reset, the slice held,
    then a session and a run against the model."""
    rng = rng_of(env, 2)
    cases = [(mode, shift_offset(rng), rng.randrange(1, CLK_PERIOD_PS))
             for mode in (lm.MODE_COMPRESSED, lm.MODE_BYPASS) for _ in range(5)]
    env.dut._log.info(f"shift cases: {cases}")
    await core_reset_shift_cases(env, (lm.MODE_COMPRESSED, lm.MODE_BYPASS), cases=cases)


# -----------------------------------------------------------------------------
# Capture burst
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def core_reset_random_in_burst(env):
    """Core reset at a random sub-cycle offset near every edge of a capture burst, from the
    scan enable's fall to the hand-back to the tester clock: the burst as scheduled up to the
    reset's edge, no cut pulse, the slice held."""
    rng = rng_of(env, 3)

    def cases_of(bench):
        last = bench.settle + bench.capture_count + 6
        return [(target, edge_offset(rng)) for target in range(1, last + 1)]

    await tester_burst_resets(env, "core", cases_of=cases_of)

# =============================================================================
# test_lbist_hunt.py
# Logic test corners found in review
# =============================================================================

import cocotb

from lbist_env import CLK_PERIOD_PS, RunConfig, lbist_test
from lbist_tester import TesterDriver
from model import lbist_model as lm
from model.lbist_model import REG
from test_lbist_ctl import (
    TapTiming, TimedApb, by_edge, configure, irq_done_pending, level, tap_enable_edge,
)


# -----------------------------------------------------------------------------
# START from the TAP right behind an APB write that leaves a tester mode
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def start_behind_tester_exit(env):
    """APB leaves compressed mode at w, a TAP START lands at w+1: the run follows the model.

    The clock controller is still returning the multiplexer when the take
    arrives, which its own take assertion must accept.
    """
    tap = await env.tap_init()
    driver = TesterDriver(env.dut, CLK_PERIOD_PS)
    driver.park()
    timing = TapTiming(env)
    await timing.learn_grid()
    await irq_done_pending(env)
    base, performed, err, _, _ = await tap_enable_edge(env, timing)
    assert err == 0
    natural = performed - base

    # Configured in LBIST mode, then the slice taken by compressed mode
    config = RunConfig(seed=0x7E57_0001, patterns=2, shift_len=env.max_len)
    written = await configure(env, config)
    prediction = env.predict(written)
    await env.cycles(12)
    assert await tap.write(REG["MODE"], lm.MODE_COMPRESSED) == 0
    await env.cycles(12)
    assert level(env.dut.test_mode_o) == 1

    # APB write of LBIST and the TAP START in the same cycle
    bus = TimedApb(env)
    await env.edge_log_start()
    base = await timing.align()
    task = cocotb.start_soon(bus.write("MODE", lm.MODE_LBIST, edge=base + natural))
    await tap.reg_scan(REG["CMD"], lm.CMD_START, write=1, issue=1)
    _, err = await tap.result()
    exit_write = await task
    assert exit_write.err == 0 and exit_write.edge == base + natural, f"MODE write {exit_write}"
    assert err == 0, "TAP START refused"
    status = await env.wait_done(config.cycles() + 200)
    records = await env.edge_log_stop()
    edges = by_edge(records)

    # TAP served one edge after APB, taken one edge later with the slice held
    e0 = exit_write.edge + 2
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle, functional=False)
    wrong = [f"e0+{step.edge}" for step in schedule
             if (edges[e0 + step.edge].pulse, edges[e0 + step.edge].scan_en)
             != (step.pulse, step.scan_en)]
    assert not wrong, f"run sequence differs at {wrong[:6]}"
    outcome = await env.collect(written, prediction, written.expect, status, e0 - 1)
    env.check(outcome, "run started behind a tester exit")

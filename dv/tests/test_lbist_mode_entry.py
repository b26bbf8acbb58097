# =============================================================================
# test_lbist_mode_entry.py
# Tester mode entry soon after an exit, edge by edge at the clock controller
# =============================================================================
"""A tester mode entered soon after an exit keeps the edges of both.

An APB exit from compressed mode is performed at ``x`` and a TAP write of
compressed mode at ``w = x + g``. The specification (section 6.5) gives the
exit's edges, the tester gate off after ``x+1`` and the multiplexer on the
core clock at ``x+3``, and the entry's edges, the multiplexer on the tester
clock at ``w+3`` and the tester gate passing ``test_clk_i`` from ``w+4``. With
``test_clk_i`` low, as the tester protocol keeps it around a mode change, no
pin shows the select or the gate, so the test reads them in the clock
controller at every core edge. A compressed pattern after the entry then
matches the model.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge

from lbist_env import lbist_test
from model import lbist_model as lm
from model.lbist_model import REG
from test_lbist_ctl import TimedApb
from test_lbist_hunt2 import random_pattern, tap_session

GAPS = (1, 2, 3, 4)


async def probe_occ(env, log):
    """Select and tester gate enable after each core edge, read at the falling edge."""
    occ = env.dut.u_top.u_occ
    while True:
        await FallingEdge(env.dut.clk_i)
        log[env.edge] = (int(occ.tester_sel_q.value), int(occ.tester_en_q.value),
                         int(env.dut.test_mode_o.value), int(env.dut.scan_clk_o.value),
                         int(env.dut.u_top.u_regs.mode_q.value))


def expected_at(edge, exit_edge, write):
    """(select, tester gate enable) after ``edge`` from the specification's section 6.5."""
    select = 0 if exit_edge + 3 <= edge < write + 3 else 1
    enable = 0 if exit_edge + 1 <= edge < write + 4 else 1
    return select, enable


@lbist_test(test_clock=False)
async def tester_entry_after_exit(env):
    """APB exit from compressed mode at x, TAP write of compressed mode at w = x+1 to x+4: the
    multiplexer on the core clock at x+3 and on the tester clock at w+3, the tester gate off
    from x+1 and passing test_clk_i from w+4, the slice held, then a pattern against the model."""
    tap, bench, timing, natural = await tap_session(env)
    bus = TimedApb(env)
    rng = random.Random(0xE7)
    failures = []
    for gap in GAPS:
        await bench.enter(lm.MODE_COMPRESSED)
        await env.cycles(8)

        base = await timing.align()
        write = base + natural
        exit_edge = write - gap
        apb = cocotb.start_soon(bus.write("MODE", lm.MODE_FUNCTIONAL, edge=exit_edge))
        log = {}
        probe = cocotb.start_soon(probe_occ(env, log))
        await tap.reg_scan(REG["MODE"], lm.MODE_COMPRESSED, write=1, issue=1)
        done = await apb
        _, err = await tap.result()
        await env.cycles(4)
        probe.cancel()
        label = f"exit at x = {exit_edge}, entry at w = x+{gap}"
        assert (done.edge, done.err) == (exit_edge, 0), f"{label}: APB exit {done}"
        assert err == 0, f"{label}: TAP write of compressed mode refused"
        assert await env.read("MODE") == lm.MODE_COMPRESSED, f"{label}: MODE"
        performed = [edge for edge in sorted(log) if edge > exit_edge
                     and log[edge][4] == lm.MODE_COMPRESSED]
        assert performed and performed[0] == write, (
            f"{label}: TAP write performed at {performed[:1]}, planned at {write}")

        wrong = []
        for edge in range(exit_edge - 1, write + 8):
            select, enable, test_mode, scan, _ = log[edge]
            if (select, enable) != expected_at(edge, exit_edge, write) or (test_mode, scan) != (1, 0):
                wrong.append(f"edge {edge}: select {select} gate {enable} test_mode_o {test_mode}")
        if wrong:
            failures.append(f"{label}: " + "; ".join(wrong[:4]))
            env.dut._log.error(failures[-1])

        # The tester clock then drives the chains from the held slice
        bench.mode = lm.MODE_COMPRESSED
        await random_pattern(bench, rng, f"{label}: pattern after the entry")
        await bench.capture()
    assert not failures, f"{len(failures)} of {len(GAPS)} gaps fail: " + " | ".join(failures)

# =============================================================================
# test_lbist_cov_occ.py
# Tester mode entry at the end of a run hand-over
# =============================================================================
"""Expected edges follow the logic test interface specification, section 6.5:
with the mode write performed at edge w, the multiplexer moves to the tester
clock at edge w+3 and the tester gate passes test_clk_i from edge w+4."""

import cocotb
from unit.test_lb_occ_unit import COMP, LBIST, Bench, check_functional, level


@cocotb.parametrize(offset=[2, 3, 4])
@cocotb.test()
async def tester_entry_after_take(dut, offset):
    """A tester mode written ``offset`` edges after the take enters with the specified edges."""
    bench = Bench(dut)
    await bench.start()
    dut.mode_i.value = LBIST
    await bench.edges(6)

    # Take at e0, as after an acknowledge, with no run pulse after it
    e0 = bench.edge
    dut.take_i.value = 1
    await bench.at_edge(e0 + 1)
    dut.take_i.value = 0
    if offset > 2:
        await bench.at_edge(e0 + offset - 1)
    w = await bench.write_mode(COMP)
    assert w == e0 + offset
    await bench.at_edge(w + 10)

    check_functional(bench, e0 - 5, e0 + 1)
    assert bench.pulses(e0 + 2, bench.edge) == [], "core pulse after the take"
    assert level(dut.test_mode_o) == 1
    assert bench.change_edge("clk_sel_o", e0, w + 8, 1) == w + 3, (
        f"select at {bench.change_edge('clk_sel_o', e0, w + 8, 1)}, write at {w}")
    assert bench.change_edge("tester_en_o", e0, w + 8, 1) == w + 4, (
        f"tester gate at {bench.change_edge('tester_en_o', e0, w + 8, 1)}, write at {w}")
    bench.check_clean()

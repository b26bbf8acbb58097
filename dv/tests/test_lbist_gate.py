# =============================================================================
# test_lbist_gate.py
# Synthesized subsystem leaves reset from X
# =============================================================================

import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lbist_env import CLK_PERIOD_PS, TCK_PERIOD_PS, TEST_CLK_OFFSET_PS, TEST_CLK_PERIOD_PS

RESET_CYCLES = 8
RESET_WATCH = 200
SAMPLE_DELAY_PS = 400

# Control outputs of the subsystem, as the harness names them
CONTROL_OUTPUTS = (
    "scan_clk_o", "scan_en_o", "test_mode_o", "quiesce_req_o", "irq_o", "apb_pready",
    "apb_pslverr", "lbist_done_o", "lbist_pass_o", "tdo_en_o", "tester_so_o", "chain_si_o",
)

# Values of an idle subsystem in functional mode, held in reset and after it
# without any access. TDO is enabled only in Shift-IR and Shift-DR, which the
# TAP never reaches with TMS low.
IDLE_VALUES = {
    "scan_en_o": 0,
    "test_mode_o": 0,
    "quiesce_req_o": 0,
    "irq_o": 0,
    "apb_pready": 0,
    "apb_pslverr": 0,
    "lbist_done_o": 0,
    "tdo_en_o": 0,
    "tester_so_o": 0,
}

# Outputs that the slice and TAP resets set asynchronously. The others come from
# core registers, which a netlist from X holds unknown until the core reset
# takes effect at edge r, the second clk_i edge after rst_ni falls.
ASYNC_RESET_OUTPUTS = ("scan_clk_o", "test_mode_o", "tdo_en_o")
BEFORE_EDGE_R = 1

INPUTS = (
    "tester_se_i", "tester_update_i", "tester_si_i", "tms_i", "tdi_i", "fault_we_i",
    "fault_index_i", "fault_kind_i", "fault_cell_i", "fault_chain_i", "fault_position_i",
    "x_chains_i", "x_literal_i", "probe_chain_i", "monitor_en_i", "edge_log_i", "apb_psel",
    "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot",
    "boot_en_i",
)


# -----------------------------------------------------------------------------
# Sampling
# -----------------------------------------------------------------------------
class Watch:
    """Control outputs at a point in the high and the low phase of every core cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.samples = 0
        self.unknown = []
        self.wrong = []

    def sample(self, stage, clock_high, outputs):
        dut = self.dut
        self.samples += 1
        where = f"{stage} cycle {self.cycle} {'high' if clock_high else 'low'}"
        unknown = [f"{name}={getattr(dut, name).value}" for name in outputs
                   if not getattr(dut, name).value.is_resolvable]
        if unknown:
            self.unknown.append(f"{where}: {', '.join(unknown)}")
        expected = dict(IDLE_VALUES, scan_clk_o=int(clock_high))
        wrong = []
        for name, value in expected.items():
            seen = getattr(dut, name).value
            if seen.is_resolvable and int(seen) != value:
                wrong.append(f"{name}={seen} (expected {value})")
        if wrong:
            self.wrong.append(f"{where}: {', '.join(wrong)}")

    async def cycles(self, stage, count, outputs=CONTROL_OUTPUTS):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
            await Timer(SAMPLE_DELAY_PS, unit="ps")
            self.sample(stage, True, outputs)
            await FallingEdge(self.dut.clk_i)
            await Timer(SAMPLE_DELAY_PS, unit="ps")
            self.sample(stage, False, outputs)
            self.cycle += 1


async def start_test_clock(dut):
    await RisingEdge(dut.clk_i)
    await Timer(TEST_CLK_OFFSET_PS, unit="ps")
    Clock(dut.test_clk_i, TEST_CLK_PERIOD_PS, unit="ps").start(start_high=True)


# -----------------------------------------------------------------------------
# Reset from unknown state
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_from_x(dut):
    """From X, every control output is known once its reset has taken effect, and in every
    cycle after the release."""
    dut.rst_ni.value = 0
    dut.trst_ni.value = 0
    dut.slice_rst_ni.value = 0
    dut.test_clk_i.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.x_seed_i.value = 1
    dut.quiesce_delay_i.value = 8

    await Timer(1, unit="ps")
    unknown_at_start = [name for name in CONTROL_OUTPUTS
                        if not getattr(dut, name).value.is_resolvable]
    dut._log.info(f"control outputs unknown before any clock: {unknown_at_start or 'none'}")

    # Clocks, all three running through reset and after it
    Clock(dut.clk_i, CLK_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.tck_i, TCK_PERIOD_PS, unit="ps").start(start_high=False)
    cocotb.start_soon(start_test_clock(dut))

    watch = Watch(dut)
    started = time.monotonic()
    await watch.cycles("reset", BEFORE_EDGE_R, ASYNC_RESET_OUTPUTS)
    await watch.cycles("reset", RESET_CYCLES - BEFORE_EDGE_R)

    # Release in the low phase, after the last sample in reset
    dut.slice_rst_ni.value = 1
    dut.trst_ni.value = 1
    dut.rst_ni.value = 1
    await watch.cycles("after reset", RESET_WATCH)
    seconds = time.monotonic() - started
    dut._log.info(f"{watch.cycle} core cycles in {seconds:.1f} s, {watch.samples} samples")

    assert watch.samples == 2 * (RESET_CYCLES + RESET_WATCH)
    assert not watch.unknown, (
        f"{len(watch.unknown)} samples with unknown control outputs:\n  "
        + "\n  ".join(watch.unknown[:20]))
    assert not watch.wrong, (
        f"{len(watch.wrong)} samples with control outputs off their idle values:\n  "
        + "\n  ".join(watch.wrong[:20]))

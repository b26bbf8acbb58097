# =============================================================================
# test_gate.py
# Synthesized controller on the slice harness, reset from X
# =============================================================================

import time

import cocotb

from slice_env import SliceEnv

RESET_WATCH = 200

# Control outputs of the interface specification, section 2, as the harness
# shows them
CONTROL_OUTPUTS = (
    "test_req_o", "irq_o", "apb_pready", "apb_pslverr", "bisr_done_o",
    "rep_shift_o", "rep_update_o", "fuse_rd_req_o", "fuse_pg_req_o", "tdo_en_o",
)
DATA_OUTPUTS = (
    "apb_prdata", "tdo_o", "bisr_pass_o", "rep_sdi_o", "fuse_rd_addr_o",
    "fuse_pg_addr_o", "fuse_pg_data_o",
)


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def unknown_outputs(dut, names):
    return [f"{name}={getattr(dut, name).value}" for name in names
            if not getattr(dut, name).value.is_resolvable]


class Speed:
    """Wall-clock time per simulated core cycle over a stretch of the test."""

    def __init__(self, env):
        self.env = env
        self.cycle = env.mon.cycle
        self.time = time.monotonic()

    def log(self, what):
        cycles = self.env.mon.cycle - self.cycle
        seconds = time.monotonic() - self.time
        rate = cycles / seconds if seconds else 0.0
        self.env.dut._log.info(f"speed, {what}: {cycles} cycles in {seconds:.1f} s, "
                               f"{rate:.1f} cycles/s")
        self.cycle = self.env.mon.cycle
        self.time = time.monotonic()


# -----------------------------------------------------------------------------
# Reset from unknown state
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known from the end of reset, starting from X."""
    env = SliceEnv(dut)
    await env.start(tck=True)
    await env.cycles(4)
    in_reset = unknown_outputs(dut, CONTROL_OUTPUTS)
    dut._log.info(f"control outputs unknown in reset: {in_reset or 'none'}")

    speed = Speed(env)
    await env.reset()
    problems = []
    for _ in range(RESET_WATCH):
        await env.cycles(1)
        unknown = unknown_outputs(dut, CONTROL_OUTPUTS)
        if unknown:
            problems.append(f"cycle {env.mon.cycle}: {', '.join(unknown)}")
    speed.log("idle after reset")
    data_unknown = unknown_outputs(dut, DATA_OUTPUTS)
    dut._log.info(f"data outputs unknown {RESET_WATCH} cycles after reset: "
                  f"{data_unknown or 'none'}")
    assert not problems, f"{len(problems)} cycles with unknown control outputs:\n  " + \
        "\n  ".join(problems[:20])

# =============================================================================
# test_lb_formal_props.py
# Random traffic through the logic test proof wrappers
# =============================================================================
"""The sequencer and clock controller wrappers in formal/ state their proof
properties as concurrent assertions when built without FORMAL. Each failed
assertion adds one to errors_o. The stimulus keeps to the environment that
the proofs assume, at sizes larger than the proofs use."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
MODE_FUNC, MODE_LBIST, MODE_COMP, MODE_BYPASS = range(4)
ERR_NONE, ERR_TIMEOUT, ERR_SLICE_RESET = 0, 3, 4

# lb_seq_status_t, most significant field first
STATUS_FIELDS = [("busy", 1), ("phase", 4), ("done", 1), ("pass_", 1), ("fail", 1),
                 ("aborted", 1), ("err", 3), ("patterns_done", 24), ("cycles", 40)]

MAX_PATTERNS = 6
EXPECT = 0x0123_4567_89AB_CDEF


def status_of(value):
    fields = {}
    for name, width in reversed(STATUS_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


# -----------------------------------------------------------------------------
# Sequencer
# -----------------------------------------------------------------------------
class SeqDriver:
    """Runs with random configurations, handshakes, aborts and slice resets."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.outcomes = {"pass": 0, "fail": 0, "aborted": 0, "timeout": 0, "slice reset": 0}

    def configure(self):
        rng, dut = self.rng, self.dut
        dut.patterns_i.value = rng.randint(1, MAX_PATTERNS)
        dut.shift_len_i.value = rng.choice([1, 2, 3, rng.randint(4, 12)])
        dut.divider_i.value = rng.choice([1, 2, 4, 8])
        dut.capture_i.value = rng.randint(1, 4)
        dut.settle_i.value = rng.randint(2, 15)
        dut.timeout_i.value = rng.randint(1, 20)
        dut.expect_i.value = EXPECT

    def idle_inputs(self):
        dut = self.dut
        dut.start_i.value = 0
        dut.abort_i.value = 0
        dut.quiesce_ack_i.value = 0
        dut.slice_in_reset_i.value = 0

    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        dut.slice_taken_i.value = 0
        dut.misr_i.value = 0
        self.configure()
        dut.rst_ni.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def status(self):
        return status_of(int(self.dut.status_o.value))

    async def run(self):
        """One run from a start to the cycle after its done pulse."""
        rng, dut = self.rng, self.dut
        skip = rng.random() < 0.3
        ack_after = rng.choice([1, 2, rng.randint(1, 25), None])
        abort_at = rng.choice([None, None, rng.randint(1, 12), rng.randint(1, 400)])
        reset_at = rng.choice([None] * 4 + [rng.randint(0, 8), rng.randint(0, 300)])
        core_reset_at = rng.choice([None] * 12 + [rng.randint(1, 300)])

        dut.slice_taken_i.value = int(skip)
        dut.misr_i.value = EXPECT if rng.random() < 0.6 else EXPECT ^ (1 << rng.randrange(64))
        dut.start_i.value = 1
        dut.slice_in_reset_i.value = int(reset_at == 0)
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0

        cycle = 0
        while True:
            cycle += 1
            if core_reset_at == cycle:
                self.idle_inputs()
                dut.rst_ni.value = 0
                await FallingEdge(dut.clk_i)
                await FallingEdge(dut.clk_i)
                dut.rst_ni.value = 1
                await FallingEdge(dut.clk_i)
                return
            dut.quiesce_ack_i.value = int(ack_after is not None and cycle >= ack_after)
            dut.abort_i.value = int(abort_at == cycle)
            dut.slice_in_reset_i.value = int(reset_at is not None and reset_at <= cycle < reset_at + 3)
            await FallingEdge(dut.clk_i)
            status = self.status()
            if status["done"]:
                break
            assert cycle < 20000, "run did not end"

        if status["pass_"]:
            self.outcomes["pass"] += 1
        elif status["fail"]:
            self.outcomes["fail"] += 1
        elif status["aborted"]:
            self.outcomes["aborted"] += 1
        elif status["err"] == ERR_TIMEOUT:
            self.outcomes["timeout"] += 1
        elif status["err"] == ERR_SLICE_RESET:
            self.outcomes["slice reset"] += 1

        # The done cycle, then a few idle cycles with a new configuration,
        # which must stand one cycle before the next start
        self.idle_inputs()
        await FallingEdge(dut.clk_i)
        if rng.random() < 0.5:
            self.configure()
        for _ in range(rng.randint(1, 4)):
            await FallingEdge(dut.clk_i)


async def seq_traffic(dut, rng):
    driver = SeqDriver(dut, rng)
    await driver.reset()
    for _ in range(200):
        await driver.run()
    dut._log.info("run outcomes: %s", ", ".join(f"{k} {v}" for k, v in driver.outcomes.items()))
    assert driver.outcomes["pass"] and driver.outcomes["aborted"] and driver.outcomes["timeout"], \
        "a run outcome was never reached"


# -----------------------------------------------------------------------------
# Clock controller
# -----------------------------------------------------------------------------
class OccDriver:
    """Tester modes with capture bursts, LBIST hand-overs and resets alone,
    keeping the tester protocol of the interface specification."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.mode = MODE_FUNC
        self.bursts = 0
        self.takes = 0
        self.core_resets = 0
        self.slice_resets = 0

    async def cycles(self, count, se=0, pulse=None):
        dut = self.dut
        for _ in range(count):
            dut.tester_se_i.value = se
            dut.pulse_i.value = pulse() if pulse else 0
            await FallingEdge(dut.clk_i)
            if int(dut.slice_in_reset_o.value) and self.mode in (MODE_COMP, MODE_BYPASS):
                # The register file drops a tester mode while the slice is in reset
                self.mode = MODE_FUNC
                dut.mode_i.value = MODE_FUNC

    async def set_mode(self, mode):
        """Mode write with tester_se_i low 10 cycles before and 8 after."""
        await self.cycles(12)
        self.mode = mode
        self.dut.mode_i.value = mode
        await self.cycles(10)

    async def burst(self):
        rng = self.rng
        await self.cycles(rng.randint(1, 30), se=1)
        settle = max(int(self.dut.settle_i.value), 2)
        capture = min(max(int(self.dut.capture_i.value), 1), 4)
        await self.cycles(settle + capture + 10 + rng.randint(1, 6))
        self.bursts += 1

    async def run(self):
        """Take, then sequencer pulses from e0+4 for a while."""
        rng, dut = self.rng, self.dut
        if self.mode != MODE_LBIST:
            await self.set_mode(MODE_LBIST)
        dut.take_i.value = 1
        await self.cycles(1)
        dut.take_i.value = 0
        self.takes += 1
        await self.cycles(1)
        await self.cycles(1)
        await self.cycles(rng.randint(1, 60), pulse=lambda: int(rng.random() < 0.6))
        await self.cycles(rng.randint(0, 3))

    async def core_reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.take_i.value = 0
        self.mode = MODE_FUNC
        dut.mode_i.value = MODE_FUNC
        await self.cycles(self.rng.randint(1, 4))
        dut.rst_ni.value = 1
        await self.cycles(2)
        self.core_resets += 1

    async def slice_reset(self):
        dut = self.dut
        dut.slice_rst_ni.value = 0
        await self.cycles(self.rng.randint(1, 4))
        dut.slice_rst_ni.value = 1
        await self.cycles(6)
        self.slice_resets += 1


async def occ_traffic(dut, rng):
    driver = OccDriver(dut, rng)
    cocotb.start_soon(Clock(dut.test_clk_i, 24, unit="ns").start())
    dut.mode_i.value = MODE_FUNC
    dut.take_i.value = 0
    dut.pulse_i.value = 0
    dut.tester_se_i.value = 0
    dut.capture_i.value = 2
    dut.settle_i.value = 3
    dut.rst_ni.value = 0
    dut.slice_rst_ni.value = 0
    await driver.cycles(4)
    dut.rst_ni.value = 1
    dut.slice_rst_ni.value = 1
    await driver.cycles(4)

    for _ in range(80):
        draw = rng.random()
        if draw < 0.35:
            if driver.mode not in (MODE_COMP, MODE_BYPASS):
                await driver.set_mode(rng.choice([MODE_COMP, MODE_BYPASS]))
            # CLOCKING changes only between bursts
            dut.capture_i.value = rng.randint(0, 7)
            dut.settle_i.value = rng.randint(0, 15)
            for _ in range(rng.randint(1, 3)):
                await driver.burst()
        elif draw < 0.45:
            await driver.set_mode(rng.choice([MODE_FUNC, MODE_LBIST, MODE_COMP, MODE_BYPASS]))
        elif draw < 0.75:
            await driver.run()
        elif draw < 0.85:
            await driver.core_reset()
        else:
            await driver.slice_reset()
        await driver.cycles(rng.randint(0, 5))

    dut._log.info("bursts %d, takes %d, core resets %d, slice resets %d",
                  driver.bursts, driver.takes, driver.core_resets, driver.slice_resets)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_traffic(dut):
    """Runs the wrapper's own traffic and reads its check counters."""
    rng = random.Random(cocotb.RANDOM_SEED)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await RisingEdge(dut.clk_i)
    if hasattr(dut, "status_o"):
        await seq_traffic(dut, rng)
    else:
        await occ_traffic(dut, rng)
    checks = int(dut.checks_o.value)
    errors = int(dut.errors_o.value)
    dut._log.info("checks %d, failed checks %d", checks, errors)
    assert checks > 0, "no check was exercised"
    assert errors == 0, f"{errors} concurrent checks failed"

# =============================================================================
# lbist_env.py
# Shared cocotb environment of the logic test harness
# =============================================================================
"""Shared cocotb environment of the ``tb_lbist`` harness.

Usage::

    @lbist_test()
    async def good_slice(env):
        config = RunConfig(seed=0x1234, patterns=8, shift_len=env.max_len)
        await env.run_and_check(config)

``lbist_test`` starts the clocks and resets, hands the test an
:class:`LbistEnv`, and checks the clock monitor when the test ends.

Edge numbering: the harness's ``cycle_o`` counts rising edges of ``clk_i``,
and edge ``n`` is the edge after which it reads ``n``. The cycle that ends at
edge ``n`` is the one in which it reads ``n - 1``. An APB transfer is
recorded with the edge at which it is performed (the edge at which
``pready_o`` rises). The edge log (:meth:`LbistEnv.edge_log`) gives, for
each edge, whether a scan pulse rose with it and the values that
``scan_en_o``, ``quiesce_req_o``, ``quiesce_ack_i``, ``test_mode_o``,
``pready_o`` and ``irq_o`` held in the cycle that ends at it.
"""

import os
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

from model import lbist_model as lm
from model.lbist_model import (
    FAULT_NONE, MAX_FAULTS, REG, Fault, LbistModel, RunResult,
)

# -----------------------------------------------------------------------------
# Clocks: 600 MHz core, TCK and the tester clock at whole multiples of it
# -----------------------------------------------------------------------------
CLK_PERIOD_PS = 1666
TCK_PERIOD_PS = 12 * CLK_PERIOD_PS
TEST_CLK_PERIOD_PS = 6 * CLK_PERIOD_PS
TEST_CLK_OFFSET_PS = 400

IR_IDCODE = 0x1
IR_REG = 0x8
IR_STATUS = 0x9
IR_BYPASS = 0xF
TAP_STATUS_BITS = 10

EDGE_LOG = "lbist_edges.log"

ALL_WORD = 0xFFFFFFFF


# -----------------------------------------------------------------------------
# Run configuration and records
# -----------------------------------------------------------------------------
@dataclass
class RunConfig:
    """Configuration registers of one run. ``expect`` of None takes the
    model's signature, so a good run passes."""

    seed: int = 1
    patterns: int = 4
    shift_len: int = 32
    divider: int = 1
    capture: int = 2
    settle: int = 4
    timeout: int = 4096
    mask: int = 0
    expect: int = None

    def clocking(self):
        return lm.clocking_word(self.divider, self.capture, self.settle)

    def cycles(self):
        return lm.run_cycles(self.patterns, self.shift_len, self.divider, self.capture,
                             self.settle)


@dataclass(frozen=True)
class ApbDone:
    edge: int
    write: int
    offset: int
    wdata: int
    err: int
    rdata: int


@dataclass(frozen=True)
class EdgeRecord:
    edge: int
    pulse: int
    scan_en: int
    quiesce_req: int
    quiesce_ack: int
    test_mode: int
    pready: int
    irq: int


@dataclass
class RunOutcome:
    """What the registers showed after a run, beside the model's result."""

    config: RunConfig
    model: RunResult
    expect: int
    status: int
    error: int
    signature: int
    patterns_done: int
    cycles: int
    start_edge: int
    irq_status: int = 0
    extra: dict = field(default_factory=dict)


def _bit(value, index):
    return (value >> index) & 1


def _value(handle):
    value = handle.value
    return value.to_unsigned() if value.is_resolvable else None


# -----------------------------------------------------------------------------
# Test access port through cocotbext-jtag
# -----------------------------------------------------------------------------
class LbistTap:
    """The subsystem's TAP: register access, status and IDCODE scans."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        bus = JTAGBus(self.dut, signals={"tck": "tck_i", "tms": "tms_i",
                                         "tdi": "tdi_i", "tdo": "tdo_o"})
        self.jtag = JTAGDriver(bus, period=TCK_PERIOD_PS, unit="ps", logging_enabled=False)
        device = JTAGDevice(name="lbist", idcode=env.id_code, ir_len=4)
        device.add_jtag_reg("IDCODE", 32, IR_IDCODE)
        device.add_jtag_reg("REG_ACCESS", 48, IR_REG)
        device.add_jtag_reg("STATUS", TAP_STATUS_BITS, IR_STATUS)
        device.add_jtag_reg("BYPASS", 1, IR_BYPASS)
        self.jtag.add_device(device)
        self.jtag.explict_ir = True

    def park(self):
        """The driver leaves TMS high after a scan; lower it and stop TCK in Run-Test/Idle."""
        self.jtag.tx_fsm.state = "RUN_TEST_IDLE"
        self.dut.tms_i.value = 0
        self.jtag.clock_gated = True

    async def trst(self, cycles=3):
        """TAP reset by ``trst_ni``, then TMS high so both sides are in Test-Logic-Reset."""
        dut = self.dut
        self.jtag.clock_gated = True
        dut.trst_ni.value = 0
        dut.tms_i.value = 1
        await Timer(cycles * TCK_PERIOD_PS, unit="ps")
        dut.trst_ni.value = 1
        await Timer(TCK_PERIOD_PS, unit="ps")
        self.jtag.tx_fsm.reset_state()
        self.jtag.rx_fsm.reset_state()
        await self.jtag.reset_fsm(6)
        self.jtag.clock_gated = True

    async def scan(self, name, value):
        await self.jtag.write(name, value)
        self.park()
        return self.jtag.ret_val

    async def reg_scan(self, offset=0, wdata=0, write=0, issue=0):
        value = ((wdata & ALL_WORD) | ((offset & 0x3FFF) << 32) | (write << 46)
                 | (issue << 47))
        out = await self.scan("REG_ACCESS", value)
        return out & ALL_WORD, _bit(out, 32), _bit(out, 33)

    async def result(self, polls=50):
        """Poll until the access is done; returns (rdata, err)."""
        for _ in range(polls):
            rdata, done, err = await self.reg_scan()
            if done:
                return rdata, err
        raise AssertionError(f"TAP register access not done after {polls} scans")

    async def write(self, offset, data):
        """TAP register write; returns the error status."""
        await self.reg_scan(offset, data, write=1, issue=1)
        _, err = await self.result()
        return err

    async def read(self, offset):
        """TAP register read; returns (data, err)."""
        await self.reg_scan(offset, issue=1)
        return await self.result()

    async def status(self):
        return await self.scan("STATUS", 0) & ((1 << TAP_STATUS_BITS) - 1)

    async def idcode(self):
        return await self.scan("IDCODE", 0)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class LbistEnv:
    """Clocks, resets, APB, TAP, slice controls and the model of one test.

    ``model`` follows the slice and the LFSR across runs: a slice reset
    clears its cells, and a core reset returns its LFSR and MISR to zero.
    """

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) if seed is None else seed
        self.apb = None
        self.tap = None
        self.max_len = None
        self.id_code = 0x0000_0003
        self.model = None
        self.faults = []
        self.x_chains = 0
        self.transfers = []
        self._test_clock = None
        self._log_file = None

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, test_clock=True, boot_en=0):
        """Start the clocks with every reset asserted, then release them.

        The slice reset ends first, then the TAP and core resets, with
        ``boot_en_i`` at ``boot_en``.
        """
        dut = self.dut
        dut.rst_ni.value = 0
        dut.trst_ni.value = 0
        dut.slice_rst_ni.value = 0
        dut.boot_en_i.value = boot_en
        for name in ("tester_se_i", "tester_update_i", "tester_si_i", "tms_i", "tdi_i",
                     "tck_i", "test_clk_i", "fault_we_i", "fault_index_i", "fault_kind_i",
                     "fault_cell_i", "fault_chain_i", "fault_position_i", "x_chains_i",
                     "x_literal_i", "probe_chain_i", "monitor_en_i", "edge_log_i"):
            getattr(dut, name).value = 0
        # The core reset takes effect two core edges after rst_ni falls, so a transfer that
        # an earlier test left open keeps its APB inputs until then; undriven ones start at 0
        apb_names = ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                     "apb_pstrb", "apb_pprot")
        held = [name for name in apb_names if getattr(dut, name).value.is_resolvable]
        for name in apb_names:
            if name not in held:
                getattr(dut, name).value = 0
        dut.x_seed_i.value = 1
        dut.quiesce_delay_i.value = 8
        cocotb.start_soon(Clock(dut.clk_i, CLK_PERIOD_PS, unit="ps").start(start_high=False))
        await Timer(1, unit="ps")
        self.max_len = int(dut.max_len_o.value)
        self.model = LbistModel(self.max_len)
        if test_clock:
            await self.test_clock(True)
        await ClockCycles(dut.clk_i, 4)
        for name in held:
            getattr(dut, name).value = 0
        dut.slice_rst_ni.value = 1
        await ClockCycles(dut.clk_i, 4)
        dut.trst_ni.value = 1
        await self.core_reset(boot_en=boot_en)
        dut.monitor_en_i.value = 1
        bus = ApbBus.from_prefix(dut, "apb")
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=200000, seednum=self.seed)
        # The host must not raise on PSLVERR: the transfer helpers return it.
        self.apb.pslverr_present = False
        self.apb.log.setLevel("WARNING")

    async def test_clock(self, running):
        """Start or stop ``test_clk_i``; it stops low, and starts 400 ps after a core edge."""
        dut = self.dut
        if running and self._test_clock is None:
            await RisingEdge(dut.clk_i)
            await Timer(TEST_CLK_OFFSET_PS, unit="ps")
            self._test_clock = Clock(dut.test_clk_i, TEST_CLK_PERIOD_PS, unit="ps")
            self._test_clock.start(start_high=True)
        elif not running and self._test_clock is not None:
            await FallingEdge(dut.test_clk_i)
            self._test_clock.stop()
            self._test_clock = None
            dut.test_clk_i.value = 0

    async def core_reset(self, cycles=4, boot_en=0, lfsr=0):
        """Core reset alone, asserted after a falling edge and released after a rising edge.

        Returns once the block's own reset has ended (two cycles after the pin).
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.boot_en_i.value = boot_en
        await ClockCycles(dut.clk_i, cycles)
        await Timer(100, unit="ps")
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        if self.model is not None:
            self.model.core_reset(lfsr)

    async def slice_reset(self, cycles=4):
        """Pulse ``slice_rst_ni``; the slice model's cells clear with it."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.slice_rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.slice_rst_ni.value = 1
        await ClockCycles(dut.clk_i, 4)
        self.model.slice_reset()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    @property
    def edge(self):
        """Edge count of the harness (``cycle_o``)."""
        return int(self.dut.cycle_o.value)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    async def _transfer(self, write, offset, data=0, strb=0xF):
        dut = self.dut
        if write:
            self.apb.write_nowait(offset, data & ALL_WORD, strb=strb)
        else:
            self.apb.read_nowait(offset)
        while True:
            await FallingEdge(dut.clk_i)
            if (str(dut.apb_psel.value) == "1" and str(dut.apb_penable.value) == "1"
                    and str(dut.apb_pready.value) == "1"):
                break
        err = dut.apb_pslverr.value
        err = int(err) if err.is_resolvable else -1
        rdata = _value(dut.apb_prdata)
        done = ApbDone(self.edge, int(write), offset, data if write else 0, err, rdata)
        self.transfers.append(done)
        await self.apb.wait()
        self.apb.queue_rx.clear()
        return done

    async def apb_write(self, offset, data, strb=0xF):
        """One APB write; returns PSLVERR (1, 0, or -1 for unknown)."""
        return (await self._transfer(1, offset, data, strb)).err

    async def apb_read(self, offset):
        """One APB read; returns (data or None when unknown, PSLVERR)."""
        done = await self._transfer(0, offset)
        return done.rdata, done.err

    async def write(self, name, data, expect_err=0):
        offset = REG[name] if isinstance(name, str) else name
        err = await self.apb_write(offset, data)
        assert err == expect_err, f"write 0x{data:x} to {name}: PSLVERR {err}, expected {expect_err}"
        return err

    async def read(self, name, expect_err=0):
        offset = REG[name] if isinstance(name, str) else name
        data, err = await self.apb_read(offset)
        assert err == expect_err, f"read of {name}: PSLVERR {err}, expected {expect_err}"
        assert data is not None, f"read of {name}: unknown data"
        return data

    async def read64(self, low, high):
        return await self.read(low) | (await self.read(high) << 32)

    # -------------------------------------------------------------------------
    # TAP
    # -------------------------------------------------------------------------
    async def tap_init(self):
        if self.tap is None:
            self.tap = LbistTap(self)
        await self.tap.trst()
        return self.tap

    # -------------------------------------------------------------------------
    # Slice model controls
    # -------------------------------------------------------------------------
    async def set_faults(self, faults):
        """Load up to eight faults into the slice model and the Python model."""
        faults = list(faults)
        assert len(faults) <= MAX_FAULTS
        dut = self.dut
        entries = faults + [Fault(FAULT_NONE)] * (MAX_FAULTS - len(faults))
        await FallingEdge(dut.clk_i)
        for index, fault in enumerate(entries):
            dut.fault_we_i.value = 1
            dut.fault_index_i.value = index
            dut.fault_kind_i.value = fault.kind
            dut.fault_cell_i.value = fault.cell
            dut.fault_chain_i.value = fault.chain
            dut.fault_position_i.value = fault.position
            await FallingEdge(dut.clk_i)
        dut.fault_we_i.value = 0
        self.faults = faults
        self.model.slice.set_faults(faults)

    async def set_x_chains(self, chains, seed=1, literal=False):
        """Chains that capture unknown values: drawn from ``seed``, or x."""
        dut = self.dut
        dut.x_chains_i.value = chains
        dut.x_seed_i.value = seed
        dut.x_literal_i.value = int(literal)
        self.x_chains = chains
        self.model.slice.set_x_chains(chains)
        await FallingEdge(dut.clk_i)

    def set_quiesce_delay(self, pulses):
        """Functional pulses before the acknowledge; 0 never acknowledges."""
        self.dut.quiesce_delay_i.value = pulses

    def chain_cells(self, chain):
        """Cells of one chain of the slice model, bit ``j`` for cell ``j``."""
        self.dut.probe_chain_i.value = chain
        return self.dut.probe_cells_o

    # -------------------------------------------------------------------------
    # Edge log
    # -------------------------------------------------------------------------
    async def edge_log_start(self):
        path = Path(EDGE_LOG)
        if self._log_file is None:
            self._log_file = open(path)  # noqa: SIM115
        self._log_file.read()
        await FallingEdge(self.dut.clk_i)
        self.dut.edge_log_i.value = 1

    async def edge_log_stop(self):
        """Stop the log and return the records taken since the start."""
        await FallingEdge(self.dut.clk_i)
        self.dut.edge_log_i.value = 0
        await Timer(1, unit="ps")
        await FallingEdge(self.dut.clk_i)
        records = []
        for line in self._log_file.read().splitlines():
            words = line.split()
            if len(words) != 3:
                continue
            bits = words[2]
            values = [int(b) if b in "01" else -1 for b in bits]
            records.append(EdgeRecord(int(words[0]), int(words[1]), *values))
        return records

    # -------------------------------------------------------------------------
    # Runs
    # -------------------------------------------------------------------------
    async def configure(self, config):
        """Write LBIST mode, every configuration register of a run, and the mask."""
        await self.write("MODE", lm.MODE_LBIST)
        expect = config.expect
        if expect is None:
            expect = 0
        await self.write("SEED_LO", config.seed & ALL_WORD)
        await self.write("SEED_HI", config.seed >> 32)
        await self.write("PATTERNS", config.patterns)
        await self.write("SHIFT_LEN", config.shift_len)
        await self.write("CLOCKING", config.clocking())
        await self.write("QUIESCE_TIMEOUT", config.timeout)
        await self.write("EXPECT_LO", expect & ALL_WORD)
        await self.write("EXPECT_HI", expect >> 32)
        for word in range(8):
            await self.write(lm.mask_register(word), (config.mask >> (32 * word)) & ALL_WORD)

    def predict(self, config):
        """The model's result of a run from the present state; the model moves on."""
        return self.model.run(config.seed, config.patterns, config.shift_len, config.divider,
                              config.capture, config.settle, config.mask)

    async def start_run(self):
        """Write ``START``; returns the edge at which it is performed."""
        done = await self._transfer(1, REG["CMD"], lm.CMD_START)
        assert done.err == 0, "START refused"
        return done.edge

    async def wait_done(self, limit, poll=None):
        """Poll ``STATUS`` until ``DONE``; returns it. ``limit`` is in core cycles."""
        if poll is None:
            poll = max(16, min(512, limit // 40))
        start = self.edge
        while True:
            status = await self.read("STATUS")
            if status & lm.STATUS_DONE and not status & lm.STATUS_BUSY:
                return status
            assert self.edge - start < limit, \
                f"run not done after {self.edge - start} cycles, STATUS 0x{status:x}"
            await ClockCycles(self.dut.clk_i, poll)

    async def run(self, config, quiesce_slack=None):
        """Configure, predict, start and wait; returns a :class:`RunOutcome`.

        The model's signature is written as ``EXPECT`` unless the configuration
        gives one.
        """
        prediction = self.predict(config)
        assert not prediction.unknown, "model signature holds unknown bits"
        expect = prediction.signature if config.expect is None else config.expect
        written = RunConfig(**{**config.__dict__, "expect": expect})
        await self.configure(written)
        await self.write("IRQ_STATUS", ALL_WORD)
        start_edge = await self.start_run()
        slack = config.timeout + 200 if quiesce_slack is None else quiesce_slack
        status = await self.wait_done(config.cycles() + slack)
        return await self.collect(config, prediction, expect, status, start_edge)

    async def collect(self, config, prediction, expect, status, start_edge):
        outcome = RunOutcome(
            config=config,
            model=prediction,
            expect=expect,
            status=status,
            error=await self.read("ERROR"),
            signature=await self.read64("MISR_LO", "MISR_HI"),
            patterns_done=await self.read("PATTERNS_DONE"),
            cycles=await self.read64("CYCLES_LO", "CYCLES_HI"),
            start_edge=start_edge,
            irq_status=await self.read("IRQ_STATUS"),
        )
        return outcome

    def check(self, outcome, what=""):
        """Signature, PASS or FAIL, PATTERNS_DONE and CYCLES against the model."""
        model = outcome.model
        config = outcome.config
        label = f"{what} " if what else ""
        status = outcome.status
        assert outcome.signature == model.signature, (
            f"{label}MISR 0x{outcome.signature:016x}, model 0x{model.signature:016x} ({config})")
        passes = model.signature == outcome.expect
        assert bool(status & lm.STATUS_PASS) == passes and bool(status & lm.STATUS_FAIL) != passes, (
            f"{label}STATUS 0x{status:x}, model {'pass' if passes else 'fail'}")
        assert not status & (lm.STATUS_ABORTED | lm.STATUS_ERROR), f"{label}STATUS 0x{status:x}"
        assert outcome.error == lm.ERROR_NONE, f"{label}ERROR {outcome.error}"
        assert outcome.patterns_done == model.patterns_done, (
            f"{label}PATTERNS_DONE {outcome.patterns_done}, model {model.patterns_done}")
        assert outcome.cycles == model.cycles, (
            f"{label}CYCLES {outcome.cycles}, model {model.cycles} ({config})")
        irq = lm.IRQ_DONE | (0 if passes else lm.IRQ_FAIL)
        assert outcome.irq_status == irq, (
            f"{label}IRQ_STATUS 0x{outcome.irq_status:x}, expected 0x{irq:x}")
        assert status & lm.STATUS_TEST_MODE, f"{label}slice not held in test mode after the run"

    async def run_and_check(self, config, what=""):
        outcome = await self.run(config)
        self.check(outcome, what)
        return outcome

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def close(self):
        if self._log_file is not None:
            self._log_file.close()
            self._log_file = None

    def check_clock_monitor(self):
        errors = int(self.dut.clock_errors_o.value)
        assert errors == 0, f"clock monitor saw {errors} errors"


def lbist_test(test_clock=True, boot_en=0, **kwargs):
    """cocotb test on a started :class:`LbistEnv`, with the clock monitor checked at the end."""

    def wrap(body):
        async def run(dut):
            env = LbistEnv(dut)
            await env.start(test_clock=test_clock, boot_en=boot_en)
            try:
                await body(env)
            finally:
                env.close()
            env.check_clock_monitor()

        run.__doc__ = body.__doc__
        run.__module__ = body.__module__
        run.__qualname__ = body.__qualname__
        return cocotb.test(name=body.__name__, **kwargs)(run)

    return wrap

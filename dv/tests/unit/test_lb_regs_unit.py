# =============================================================================
# test_lb_regs_unit.py
# Directed cases of the logic test register file
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

PERIOD = 10

# -----------------------------------------------------------------------------
# Register map and fields of the interface specification
# -----------------------------------------------------------------------------
ID = 0x00
MODE = 0x04
CMD = 0x08
STATUS = 0x0C
ERROR = 0x10
SEED_LO = 0x14
SEED_HI = 0x18
PATTERNS = 0x1C
SHIFT_LEN = 0x20
CLOCKING = 0x24
QUIESCE_TIMEOUT = 0x28
EXPECT_LO = 0x2C
EXPECT_HI = 0x30
MISR_LO = 0x34
MISR_HI = 0x38
PATTERNS_DONE = 0x3C
CYCLES_LO = 0x40
CYCLES_HI = 0x44
IRQ_STATUS = 0x48
IRQ_ENABLE = 0x4C
MASK0 = 0x50
NUM_MASKS = 8

ID_VALUE = 0x42474C01
START, ABORT = 1, 2
FUNC, LBIST, COMP, BYPASS = 0, 1, 2, 3

BUSY, DONE, PASS, FAIL, ABORTED, ERR, TEST_MODE, BOOT_DONE = (1 << b for b in range(8))
IRQ_DONE, IRQ_FAIL, IRQ_ERROR = 1, 2, 4
E_NONE, E_MODE, E_RANGE, E_TIMEOUT, E_SLICE_RESET = range(5)

# Read-write fields: register, writable bits
RW_FIELDS = {
    SEED_LO: 0xFFFFFFFF, SEED_HI: 0xFFFFFFFF, PATTERNS: 0xFFFFFF, SHIFT_LEN: 0x7FF,
    CLOCKING: 0x000F070F, QUIESCE_TIMEOUT: 0xFFFF, EXPECT_LO: 0xFFFFFFFF,
    EXPECT_HI: 0xFFFFFFFF, IRQ_ENABLE: 0x7,
    **{MASK0 + 4 * k: 0xFFFFFFFF for k in range(NUM_MASKS)},
}
READ_ONLY = [ID, STATUS, ERROR, MISR_LO, MISR_HI, PATTERNS_DONE, CYCLES_LO, CYCLES_HI]
PROTECTED = [MODE, SEED_LO, SEED_HI, PATTERNS, SHIFT_LEN, CLOCKING, QUIESCE_TIMEOUT,
             EXPECT_LO, EXPECT_HI] + [MASK0 + 4 * k for k in range(NUM_MASKS)]

# Parameters of the testbench's instance
BOOT_SEED = 0x0123456789ABCDEF
BOOT_SHIFT_LEN = 100
BOOT_DIVIDER, BOOT_CAPTURE, BOOT_SETTLE = 2, 3, 5
BOOT_TIMEOUT = 300
BOOT_EXPECT = 0xFEDCBA9876543210
BOOT_MASK_WORD = 0xA5A50F0F


def clocking(divider, capture, settle):
    return divider | (capture << 8) | (settle << 16)


def reset_values(patterns):
    values = {
        ID: ID_VALUE, MODE: FUNC, CMD: 0, STATUS: 0, ERROR: 0,
        SEED_LO: BOOT_SEED & 0xFFFFFFFF, SEED_HI: BOOT_SEED >> 32,
        PATTERNS: patterns, SHIFT_LEN: BOOT_SHIFT_LEN,
        CLOCKING: clocking(BOOT_DIVIDER, BOOT_CAPTURE, BOOT_SETTLE),
        QUIESCE_TIMEOUT: BOOT_TIMEOUT,
        EXPECT_LO: BOOT_EXPECT & 0xFFFFFFFF, EXPECT_HI: BOOT_EXPECT >> 32,
        MISR_LO: 0, MISR_HI: 0, PATTERNS_DONE: 0, CYCLES_LO: 0, CYCLES_HI: 0,
        IRQ_STATUS: 0, IRQ_ENABLE: 0,
    }
    for k in range(NUM_MASKS):
        values[MASK0 + 4 * k] = BOOT_MASK_WORD
    return values


def misr_model(count):
    """MISR value that the modeled run drives after count cycles."""
    return (0x9E3779B97F4A7C15 * count) & ((1 << 64) - 1)


def edge_now():
    return int(round(get_sim_time(unit="ns"))) // PERIOD


# -----------------------------------------------------------------------------
# Environment: APB and TAP drivers, sequencer model, monitors
# -----------------------------------------------------------------------------
class Xfer:
    def __init__(self, rdata, err, waits, edge):
        self.rdata = rdata
        self.err = err
        self.waits = waits
        self.edge = edge


class Env:
    """Drives both register ports and models the sequencer's status contract."""

    def __init__(self, dut):
        self.dut = dut
        self.run_cycles = 20
        self.outcome = {"pass": 1, "fail": 0, "err": E_NONE}
        self.starts = []
        self.aborts = []
        self.done_edges = []
        self.seq_busy = 0
        self.seq_count = 0
        self.errors = []
        self.hold_done = None

    def check(self, cond, text):
        if not cond:
            self.errors.append(f"edge {edge_now()}: {text}")

    def init_inputs(self, boot=0):
        d = self.dut
        d.psel_i.value = 0
        d.penable_i.value = 0
        d.pwrite_i.value = 0
        d.paddr_i.value = 0
        d.pwdata_i.value = 0
        d.pstrb_i.value = 0
        d.tap_valid_i.value = 0
        d.tap_write_i.value = 0
        d.tap_addr_i.value = 0
        d.tap_wdata_i.value = 0
        d.boot_en_i.value = boot
        d.slice_taken_i.value = 0
        d.slice_rst_ni.value = 1
        self.drive_seq(busy=0, done=0)

    def drive_seq(self, busy, done, passed=0, fail=0, aborted=0, err=0):
        d = self.dut
        d.seq_busy_i.value = busy
        d.seq_phase_i.value = 4 if busy else 0
        d.seq_done_i.value = done
        d.seq_pass_i.value = passed
        d.seq_fail_i.value = fail
        d.seq_aborted_i.value = aborted
        d.seq_err_i.value = err
        d.seq_cycles_i.value = self.seq_count
        d.seq_patterns_done_i.value = self.seq_count // 3
        d.misr_i.value = misr_model(self.seq_count)

    async def reset(self, boot=0, cycles=4):
        d = self.dut
        self.init_inputs(boot)
        d.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(d.clk_i)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        self.seq_busy = 0
        self.release_edge = edge_now() + 1

    async def sequencer(self):
        """Busy from the edge after start_o, done one cycle after busy falls."""
        d = self.dut
        remaining = 0
        while True:
            await ReadOnly()
            start = int(d.start_o.value)
            abort = int(d.abort_o.value)
            if start:
                self.starts.append(edge_now())
            if abort:
                self.aborts.append(edge_now())
            await RisingEdge(d.clk_i)
            if not int(d.rst_ni.value):
                self.seq_busy = 0
                self.seq_count = 0
                self.drive_seq(0, 0)
                continue
            if start:
                self.seq_busy = 1
                self.seq_count = 0
                remaining = self.run_cycles
                self.drive_seq(1, 0)
            elif self.seq_busy:
                self.seq_count += 1
                remaining -= 1
                if abort or remaining == 0 or self.hold_done == "now":
                    self.seq_busy = 0
                    self.hold_done = None
                    self.done_edges.append(edge_now() + 1)
                    if abort:
                        self.drive_seq(0, 1, aborted=1)
                    else:
                        self.drive_seq(0, 1, passed=self.outcome["pass"],
                                       fail=self.outcome["fail"], err=self.outcome["err"])
                else:
                    self.drive_seq(1, 0)
            else:
                self.drive_seq(0, 0)

    async def apb(self, addr, write=0, data=0, strb=0xF):
        """One transfer, started just after a rising edge."""
        d = self.dut
        d.psel_i.value = 1
        d.penable_i.value = 0
        d.pwrite_i.value = write
        d.paddr_i.value = addr
        d.pwdata_i.value = data
        d.pstrb_i.value = strb if write else 0
        await RisingEdge(d.clk_i)
        d.penable_i.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(d.pready_o.value):
                result = Xfer(int(d.prdata_o.value), int(d.pslverr_o.value), waits, edge_now())
                break
            waits += 1
            await RisingEdge(d.clk_i)
        await RisingEdge(d.clk_i)
        d.psel_i.value = 0
        d.penable_i.value = 0
        return result

    async def tap(self, addr, write=0, data=0):
        """One core-side access, request held until the response."""
        d = self.dut
        d.tap_valid_i.value = 1
        d.tap_write_i.value = write
        d.tap_addr_i.value = addr
        d.tap_wdata_i.value = data
        while True:
            await RisingEdge(d.clk_i)
            await ReadOnly()
            if int(d.tap_ready_o.value):
                result = Xfer(int(d.tap_rdata_o.value), int(d.tap_err_o.value), 0, edge_now())
                break
        await RisingEdge(d.clk_i)
        d.tap_valid_i.value = 0
        return result

    async def read(self, addr):
        x = await self.apb(addr)
        self.check(not x.err, f"read of 0x{addr:02X} failed")
        self.check(x.waits == 1, f"read of 0x{addr:02X} took {x.waits} wait states")
        return x.rdata

    async def write(self, addr, data, expect_err=0, strb=0xF):
        x = await self.apb(addr, 1, data, strb)
        self.check(x.err == expect_err,
                   f"write 0x{data:X} to 0x{addr:02X}: pslverr {x.err}, expected {expect_err}")
        self.check(x.rdata == 0, f"write to 0x{addr:02X} returned prdata 0x{x.rdata:X}")
        self.check(x.waits == 1, f"write to 0x{addr:02X} took {x.waits} wait states")
        return x

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    async def wait_done(self, limit=500):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(self.dut.tap_status_o.value) & DONE:
                await RisingEdge(self.dut.clk_i)
                return
        self.check(False, "run did not end")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def setup(dut, boot=0):
    Clock(dut.clk_i, PERIOD, unit="ns").start()
    env = Env(dut)
    cocotb.start_soon(env.sequencer())
    await env.reset(boot)
    await RisingEdge(dut.clk_i)
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_values_and_timing(dut):
    """Every register reads its reset value with one wait state."""
    env = await setup(dut)
    expected = reset_values(1024)
    for addr, value in expected.items():
        got = await env.read(addr)
        env.check(got == value, f"0x{addr:02X} reads 0x{got:08X}, expected 0x{value:08X}")
    env.check(int(dut.seed_o.value) == BOOT_SEED, "seed port")
    env.check(int(dut.mask_o.value) == int(f"{BOOT_MASK_WORD:08X}" * 8, 16), "mask port")
    env.check(int(dut.start_o.value) == 0 and int(dut.irq_o.value) == 0, "idle outputs")

    # Back-to-back transfers, and prdata zero while pready is low
    for addr in (ID, SEED_LO, ID):
        got = await env.read(addr)
        env.check(got == expected[addr], f"back-to-back read of 0x{addr:02X}")
    env.finish()


@cocotb.test()
async def read_write_fields(dut):
    """Writable bits land, other bits read zero, from APB and the TAP."""
    env = await setup(dut)
    rng = random.Random(7)
    model = reset_values(1024)
    for _ in range(3):
        for addr, bits in RW_FIELDS.items():
            value = rng.getrandbits(32)
            if rng.random() < 0.5:
                await env.write(addr, value)
            else:
                x = await env.tap(addr, 1, value)
                env.check(x.err == 0 and x.rdata == 0, f"TAP write to 0x{addr:02X}")
            model[addr] = value & bits
        for addr in RW_FIELDS:
            got = await env.read(addr)
            env.check(got == model[addr], f"0x{addr:02X} reads 0x{got:X}, model 0x{model[addr]:X}")
            x = await env.tap(addr)
            env.check(x.err == 0 and x.rdata == model[addr], f"TAP read of 0x{addr:02X}")

    # Configuration ports follow the registers
    seed = (model[SEED_HI] << 32) | model[SEED_LO]
    expect = (model[EXPECT_HI] << 32) | model[EXPECT_LO]
    env.check(int(dut.seed_o.value) == seed, "seed port")
    env.check(int(dut.expect_o.value) == expect, "expect port")
    env.check(int(dut.patterns_o.value) == model[PATTERNS], "patterns port")
    env.check(int(dut.shift_len_o.value) == model[SHIFT_LEN], "shift length port")
    env.check(int(dut.divider_o.value) == model[CLOCKING] & 0xF, "divider port")
    env.check(int(dut.capture_o.value) == (model[CLOCKING] >> 8) & 0x7, "capture port")
    env.check(int(dut.settle_o.value) == (model[CLOCKING] >> 16) & 0xF, "settle port")
    env.check(int(dut.timeout_o.value) == model[QUIESCE_TIMEOUT], "timeout port")
    mask = 0
    for k in range(NUM_MASKS):
        mask |= model[MASK0 + 4 * k] << (32 * k)
    env.check(int(dut.mask_o.value) == mask, "mask port")
    env.finish()


@cocotb.test()
async def refused_accesses(dut):
    """Unmapped, read-only, strobe and command errors change nothing."""
    env = await setup(dut)
    expected = reset_values(1024)

    # Unmapped offsets, misaligned ones included
    for addr in (0x70, 0x74, 0xFC, 0x01, 0x16, 0x52, 0x6E):
        x = await env.apb(addr)
        env.check(x.err == 1 and x.rdata == 0, f"read of unmapped 0x{addr:02X}")
        await env.write(addr, 0xFFFFFFFF, expect_err=1)
    for addr in (0x100, 0x104, 0x2000, 0x3FFC):
        for write in (0, 1):
            x = await env.tap(addr, write, 0xFFFFFFFF)
            env.check(x.err == 1 and x.rdata == 0, f"TAP access to unmapped 0x{addr:04X}")

    # Read-only registers
    for addr in READ_ONLY:
        await env.write(addr, 0xFFFFFFFF, expect_err=1)
        x = await env.tap(addr, 1, 0xFFFFFFFF)
        env.check(x.err == 1, f"TAP write to read-only 0x{addr:02X}")

    # Partial strobes
    for strb in (0x0, 0x1, 0x7, 0xE):
        await env.write(SEED_LO, 0x5555AAAA, expect_err=1, strb=strb)

    # Unknown command codes and the command register read
    for code in (0, 3, 0x101, 0x80000001, 0xFFFFFFFF):
        await env.write(CMD, code, expect_err=1)
    env.check(await env.read(CMD) == 0, "CMD reads as zero")

    for addr, value in expected.items():
        got = await env.read(addr)
        env.check(got == value, f"0x{addr:02X} changed to 0x{got:X}")
    env.check(not env.starts and not env.aborts, "a refused access issued a command")
    env.finish()


@cocotb.test()
async def mode_sources(dut):
    """Tester modes only from the TAP, and a slice reset drops them."""
    env = await setup(dut)
    for value in (COMP, BYPASS, 0x6, 0xFFFFFFFF):
        await env.write(MODE, value, expect_err=1)
        env.check(await env.read(MODE) == FUNC, f"APB write of 0x{value:X} changed MODE")
    await env.write(MODE, LBIST)
    env.check(await env.read(MODE) == LBIST, "APB write of LBIST")
    env.check(int(dut.mode_o.value) == LBIST, "mode port")
    await env.write(MODE, 0x5)
    env.check(await env.read(MODE) == LBIST, "upper bits of MODE ignored")

    for value in (COMP, BYPASS):
        x = await env.tap(MODE, 1, value)
        env.check(x.err == 0, f"TAP write of mode {value}")
        env.check(await env.read(MODE) == value, f"TAP write of mode {value} not kept")

    # A slice reset returns a tester mode to functional and keeps LBIST
    dut.slice_rst_ni.value = 0
    await env.idle(4)
    env.check(await env.read(MODE) == FUNC, "tester mode kept through a slice reset")
    await env.tap(MODE, 1, COMP)
    env.check(await env.read(MODE) == FUNC, "tester mode taken during a slice reset")
    await env.write(MODE, LBIST)
    await env.idle(2)
    env.check(await env.read(MODE) == LBIST, "slice reset changed LBIST")
    dut.slice_rst_ni.value = 1
    await env.idle(6)
    x = await env.tap(MODE, 1, BYPASS)
    env.check(x.err == 0 and await env.read(MODE) == BYPASS, "tester mode after the slice reset")
    env.finish()


@cocotb.test()
async def start_refusals(dut):
    """START outside LBIST mode or out of range records its error code."""
    env = await setup(dut)
    await env.write(CMD, START, expect_err=1)
    env.check(await env.read(ERROR) == E_MODE, "ERROR after START in functional mode")
    env.check(await env.read(STATUS) == ERR, "STATUS.ERROR after the MODE error")
    await env.write(MODE, LBIST)

    good = {PATTERNS: 5, SHIFT_LEN: 1024, CLOCKING: clocking(8, 4, 2), QUIESCE_TIMEOUT: 1}
    bad = [
        (PATTERNS, 0), (SHIFT_LEN, 0), (SHIFT_LEN, 1025), (SHIFT_LEN, 2047),
        (CLOCKING, clocking(0, 2, 4)), (CLOCKING, clocking(3, 2, 4)),
        (CLOCKING, clocking(16 - 1, 2, 4)), (CLOCKING, clocking(1, 0, 4)),
        (CLOCKING, clocking(1, 5, 4)), (CLOCKING, clocking(1, 7, 4)),
        (CLOCKING, clocking(1, 2, 0)), (CLOCKING, clocking(1, 2, 1)),
        (QUIESCE_TIMEOUT, 0),
    ]
    for addr, value in bad:
        for a, v in good.items():
            await env.write(a, v)
        await env.write(addr, value)
        await env.write(CMD, START, expect_err=1)
        env.check(await env.read(ERROR) == E_RANGE, f"0x{addr:02X} = 0x{value:X} not a RANGE error")
        env.check(await env.read(STATUS) & (BUSY | ERR) == ERR, "STATUS after a RANGE error")
    env.check(not env.starts, "a refused START started a run")

    # The same fields at the edges of their ranges are accepted
    for a, v in good.items():
        await env.write(a, v)
    env.run_cycles = 6
    await env.write(CMD, START)
    env.check(len(env.starts) == 1, "START at the range limits not issued")
    env.check(await env.read(ERROR) == E_NONE, "accepted START left the error code")
    await env.wait_done()

    # The MODE error wins over a range error
    await env.write(PATTERNS, 0)
    await env.write(MODE, FUNC)
    await env.write(CMD, START, expect_err=1)
    env.check(await env.read(ERROR) == E_MODE, "MODE error not first")
    env.finish()


@cocotb.test()
async def run_and_busy(dut):
    """A run from START to DONE, with writes refused while BUSY."""
    env = await setup(dut)
    await env.write(MODE, LBIST)
    await env.write(IRQ_ENABLE, IRQ_DONE)
    env.run_cycles = 1000
    x = await env.write(CMD, START)
    env.check(env.starts == [x.edge], f"start_o at {env.starts}, write performed at {x.edge}")

    # Busy before the sequencer's busy rises: a TAP read right behind the write
    # is served in the cycle after the START is performed
    status = await env.read(STATUS)
    env.check(status & BUSY and not status & DONE, f"STATUS 0x{status:X} in the run")

    before = {a: await env.read(a) for a in PROTECTED}
    for addr in PROTECTED:
        await env.write(addr, before[addr] ^ 0x1, expect_err=1)
        x = await env.tap(addr, 1, before[addr] ^ 0x1)
        env.check(x.err == 1, f"TAP write to 0x{addr:02X} while busy")
    await env.write(CMD, START, expect_err=1)
    x = await env.tap(CMD, 1, START)
    env.check(x.err == 1, "TAP START while busy")
    for addr in PROTECTED:
        env.check(await env.read(addr) == before[addr], f"0x{addr:02X} changed while busy")
    env.check(await env.read(ERROR) == E_NONE, "START while busy set an error code")
    await env.write(IRQ_ENABLE, IRQ_DONE | IRQ_FAIL)
    env.check(len(env.starts) == 1, "second start_o")

    # Live counts and the MISR pass through
    await env.idle(3)
    cycles_lo = await env.read(CYCLES_LO)
    env.check(0 < cycles_lo == env.seq_count - 1, f"CYCLES_LO {cycles_lo} during the run")
    env.hold_done = "now"
    await env.wait_done()
    count = env.seq_count
    env.check(await env.read(CYCLES_LO) == count, "CYCLES_LO after the run")
    env.check(await env.read(CYCLES_HI) == 0, "CYCLES_HI after the run")
    env.check(await env.read(PATTERNS_DONE) == count // 3, "PATTERNS_DONE after the run")
    misr = misr_model(count)
    env.check(await env.read(MISR_LO) == misr & 0xFFFFFFFF, "MISR_LO")
    env.check(await env.read(MISR_HI) == misr >> 32, "MISR_HI")
    status = await env.read(STATUS)
    env.check(status & 0xFF == DONE | PASS, f"STATUS 0x{status:X} after a passing run")
    env.check(await env.read(IRQ_STATUS) == IRQ_DONE, "IRQ_STATUS after a passing run")
    env.check(int(dut.irq_o.value) == 1, "irq_o after a passing run")
    env.check(int(dut.lbist_done_o.value) == 0, "lbist_done_o after a run that is not the boot run")

    # Configuration writable again after DONE
    await env.write(SEED_LO, 0x1234)
    env.check(await env.read(SEED_LO) == 0x1234, "SEED_LO after the run")
    await env.write(IRQ_STATUS, IRQ_DONE)
    await env.idle(2)
    env.check(int(dut.irq_o.value) == 0, "irq_o after the clear")
    env.finish()


@cocotb.test()
async def busy_until_done_edge(dut):
    """BUSY covers every cycle from the START edge to the DONE edge."""
    env = await setup(dut)
    await env.write(MODE, LBIST)
    for length in (1, 2, 7):
        env.run_cycles = length
        task = cocotb.start_soon(env.write(CMD, START))
        # tap_status_o holds STATUS of the previous cycle
        trace = []
        for _ in range(length + 12):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            trace.append((edge_now(), int(dut.tap_status_o.value)))
        await RisingEdge(dut.clk_i)
        await task
        perform = env.starts[-1]
        done = env.done_edges[-1]
        for edge, status in trace:
            seen = edge - 1
            busy = bool(status & BUSY)
            flag = bool(status & DONE)
            env.check(busy == (perform <= seen < done),
                      f"run of {length}: BUSY {busy} after edge {seen}, start {perform}, done {done}")
            if seen >= perform:
                env.check(flag == (seen >= done), f"run of {length}: DONE {flag} after edge {seen}")
            env.check((status >> 8) == LBIST, "tap_status MODE field")
    env.finish()


@cocotb.test()
async def outcomes_and_interrupts(dut):
    """FAIL, TIMEOUT and SLICE_RESET outcomes set their flags and causes."""
    env = await setup(dut)
    await env.write(MODE, LBIST)
    await env.write(IRQ_ENABLE, IRQ_FAIL | IRQ_ERROR)
    env.run_cycles = 5
    cases = [
        ({"pass": 0, "fail": 1, "err": E_NONE}, DONE | FAIL, IRQ_DONE | IRQ_FAIL, E_NONE),
        ({"pass": 0, "fail": 0, "err": E_TIMEOUT}, DONE | ERR, IRQ_DONE | IRQ_ERROR, E_TIMEOUT),
        ({"pass": 0, "fail": 0, "err": E_SLICE_RESET}, DONE | ERR, IRQ_DONE | IRQ_ERROR,
         E_SLICE_RESET),
        ({"pass": 1, "fail": 0, "err": E_NONE}, DONE | PASS, IRQ_DONE, E_NONE),
    ]
    for outcome, status, causes, code in cases:
        env.outcome = outcome
        await env.write(CMD, START)
        await env.wait_done()
        got = await env.read(STATUS)
        env.check(got & 0xFF == status, f"{outcome}: STATUS 0x{got:X}")
        env.check(await env.read(ERROR) == code, f"{outcome}: ERROR")
        env.check(await env.read(IRQ_STATUS) == causes, f"{outcome}: IRQ_STATUS")
        env.check(int(dut.irq_o.value) == int(bool(causes & (IRQ_FAIL | IRQ_ERROR))),
                  f"{outcome}: irq_o")
        await env.write(IRQ_STATUS, 0x7)
        env.check(await env.read(IRQ_STATUS) == 0, "IRQ_STATUS after the clear")

    # irq_o follows an enable one cycle later
    env.outcome = {"pass": 1, "fail": 0, "err": E_NONE}
    await env.write(IRQ_ENABLE, 0)
    await env.write(CMD, START)
    await env.wait_done()
    env.check(int(dut.irq_o.value) == 0, "irq_o while disabled")
    trace = {}

    async def watch():
        for _ in range(8):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            trace[edge_now()] = int(dut.irq_o.value)

    watcher = cocotb.start_soon(watch())
    x = await env.write(IRQ_ENABLE, IRQ_DONE)
    await watcher
    await RisingEdge(dut.clk_i)
    env.check(trace.get(x.edge) == 0 and trace.get(x.edge + 1) == 1,
              f"irq_o {trace} around the enable performed at {x.edge}")
    env.finish()


@cocotb.test()
async def event_wins_over_clear(dut):
    """A DONE event and a clearing write in the same cycle leave the bit set."""
    env = await setup(dut)
    await env.write(MODE, LBIST)
    await env.write(IRQ_ENABLE, IRQ_DONE)
    env.run_cycles = 1000
    await env.write(CMD, START)
    await env.write(CMD, START, expect_err=1)
    await env.write(CMD, ABORT)
    await env.wait_done()
    env.check(await env.read(IRQ_STATUS) == IRQ_DONE, "IRQ_STATUS after the abort")

    # Second run, ended by the model in the cycle in which the clear is performed
    env.run_cycles = 1000
    await env.write(CMD, START)
    await env.idle(3)
    task = cocotb.start_soon(env.write(IRQ_STATUS, IRQ_DONE))
    await RisingEdge(dut.clk_i)
    env.hold_done = "now"
    await task
    await env.idle(3)
    env.check(env.done_edges[-1] == task.result().edge,
              f"done at {env.done_edges[-1]}, clear performed at {task.result().edge}")
    env.check(await env.read(IRQ_STATUS) == IRQ_DONE, "the event lost to the clear")
    env.check(int(dut.irq_o.value) == 1, "irq_o after the event")
    env.finish()


@cocotb.test()
async def abort_rules(dut):
    """ABORT stops a run, and does nothing outside one."""
    env = await setup(dut)
    await env.write(CMD, ABORT)
    env.check(not env.aborts, "abort_o while idle")
    env.check(await env.read(STATUS) == 0, "ABORT while idle changed STATUS")
    await env.write(MODE, LBIST)
    env.run_cycles = 1000
    await env.write(CMD, START)
    await env.idle(5)
    x = await env.write(CMD, ABORT)
    env.check(env.aborts == [x.edge], f"abort_o at {env.aborts}, performed at {x.edge}")
    await env.wait_done()
    status = await env.read(STATUS)
    env.check(status & 0xFF == DONE | ABORTED, f"STATUS 0x{status:X} after the abort")

    # ABORT through the TAP right behind an APB START, before the sequencer is busy
    env.run_cycles = 1000
    start_task = cocotb.start_soon(env.write(CMD, START))
    await RisingEdge(dut.clk_i)
    x = await env.tap(CMD, 1, ABORT)
    await start_task
    env.check(x.err == 0, "TAP ABORT refused")
    env.check(env.aborts[-1] == x.edge and x.edge == env.starts[-1] + 1,
              f"abort at {env.aborts[-1]}, start at {env.starts[-1]}")
    await env.wait_done()
    env.check(await env.read(STATUS) & ABORTED, "abort before the sequencer's busy lost")
    env.finish()


@cocotb.test()
async def apb_and_tap_meet(dut):
    """APB first and TAP in the next cycle, so the TAP write lands last."""
    env = await setup(dut)
    d = dut
    d.psel_i.value = 1
    d.pwrite_i.value = 1
    d.paddr_i.value = SEED_LO
    d.pwdata_i.value = 0xAAAA0001
    d.pstrb_i.value = 0xF
    await RisingEdge(d.clk_i)
    d.penable_i.value = 1
    tap_task = cocotb.start_soon(env.tap(SEED_LO, 1, 0x5555_0002))
    await ReadOnly()
    await RisingEdge(d.clk_i)
    await ReadOnly()
    env.check(int(d.pready_o.value) == 1, "APB not served first")
    apb_edge = edge_now()
    await RisingEdge(d.clk_i)
    d.psel_i.value = 0
    d.penable_i.value = 0
    x = await tap_task
    env.check(x.edge == apb_edge + 1, f"TAP served at {x.edge}, APB at {apb_edge}")
    env.check(await env.read(SEED_LO) == 0x55550002, "TAP write did not land last")

    # A TAP read in the same cycle sees the APB write
    task = cocotb.start_soon(env.write(SEED_HI, 0x0BADF00D))
    await RisingEdge(d.clk_i)
    x = await env.tap(SEED_HI)
    await task
    env.check(x.rdata == 0x0BADF00D, f"TAP read 0x{x.rdata:X} beside the APB write")
    env.finish()


@cocotb.test()
async def open_transfer_at_reset(dut):
    """A transfer open when the reset ends completes in the third cycle."""
    env = await setup(dut)
    d = dut
    await env.write(SEED_LO, 0x77)
    d.rst_ni.value = 0
    d.psel_i.value = 1
    d.penable_i.value = 1
    d.pwrite_i.value = 0
    d.paddr_i.value = ID
    await env.idle(3)
    await FallingEdge(d.clk_i)
    d.rst_ni.value = 1
    ready = []
    while len(ready) < 6:
        await RisingEdge(d.clk_i)
        await ReadOnly()
        ready.append(int(d.pready_o.value))
        if ready[-1]:
            env.check(int(d.prdata_o.value) == ID_VALUE and not int(d.pslverr_o.value),
                      "open read after reset")
            break
    # The first cycle ends at the first edge after the release
    env.check(ready == [0, 1], f"pready in the second and third cycles {ready}")
    await RisingEdge(d.clk_i)
    d.psel_i.value = 0
    d.penable_i.value = 0
    await RisingEdge(d.clk_i)
    env.check(await env.read(SEED_LO) == BOOT_SEED & 0xFFFFFFFF, "SEED_LO after reset")
    env.check(await env.read(ID) == ID_VALUE, "first access after reset")
    env.finish()


@cocotb.test()
async def boot_run(dut):
    """The boot run starts at the first edge and drives lbist_done_o."""
    Clock(dut.clk_i, PERIOD, unit="ns").start()
    env = Env(dut)
    cocotb.start_soon(env.sequencer())
    env.run_cycles = 1000
    env.outcome = {"pass": 1, "fail": 0, "err": E_NONE}
    await env.reset(boot=1)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    first = edge_now()
    env.check(int(dut.start_o.value) == 1, "start_o not at the first edge")
    env.check(int(dut.tap_status_o.value) == (LBIST << 8) | BUSY,
              f"tap_status 0x{int(dut.tap_status_o.value):X} in the first cycle")
    await RisingEdge(dut.clk_i)
    env.check(env.starts == [first], f"boot start_o at {env.starts}")
    env.check(int(dut.mode_o.value) == LBIST, "mode port after the boot start")

    # Configuration and commands refused, ABORT and IRQ_ENABLE allowed
    for addr in PROTECTED:
        await env.write(addr, 0, expect_err=1)
    await env.write(IRQ_ENABLE, IRQ_DONE)
    env.check(await env.read(MODE) == LBIST, "MODE in the boot run")
    env.hold_done = "now"
    await env.wait_done()
    env.check(int(dut.lbist_done_o.value) == 1 and int(dut.lbist_pass_o.value) == 1,
              "boot outputs after a passing boot run")
    env.check(await env.read(STATUS) & 0xFF == DONE | PASS | BOOT_DONE, "STATUS after the boot run")

    # A later failing run leaves them
    env.outcome = {"pass": 0, "fail": 1, "err": E_NONE}
    env.run_cycles = 4
    await env.write(CMD, START)
    await env.wait_done()
    env.check(int(dut.lbist_done_o.value) == 1 and int(dut.lbist_pass_o.value) == 1,
              "a later run changed the boot outputs")
    env.check(await env.read(STATUS) & 0xFF == DONE | FAIL | BOOT_DONE, "STATUS after the later run")

    # An aborted boot run reports done without pass
    env.run_cycles = 1000
    await env.reset(boot=1)
    await env.idle(3)
    env.check(int(dut.lbist_done_o.value) == 0, "lbist_done_o kept through a core reset")
    await env.write(CMD, ABORT)
    await env.wait_done()
    env.check(int(dut.lbist_done_o.value) == 1 and int(dut.lbist_pass_o.value) == 0,
              "boot outputs after an aborted boot run")

    # Without boot_en_i nothing starts
    count = len(env.starts)
    await env.reset(boot=0)
    await env.idle(10)
    env.check(len(env.starts) == count, "start_o without boot_en_i")
    env.check(await env.read(MODE) == FUNC, "MODE without boot_en_i")
    env.finish()


@cocotb.test()
async def random_two_port_traffic(dut):
    """Random accesses from both ports against a register model in served order."""
    env = await setup(dut)
    rng = random.Random(11)
    addresses = list(RW_FIELDS) + READ_ONLY + [MODE, CMD, 0x70, 0x02]
    log = []

    async def port(name, count):
        for _ in range(count):
            addr = rng.choice(addresses)
            write = rng.random() < 0.5
            data = rng.getrandbits(32)
            if addr == CMD:
                data = ABORT
            if addr == MODE:
                data = rng.choice([FUNC, LBIST, COMP, BYPASS])
            if name == "apb":
                x = await env.apb(addr, int(write), data)
            else:
                x = await env.tap(addr, int(write), data)
            log.append((x.edge, name, write, addr, data, x))
            for _ in range(rng.randrange(3)):
                await RisingEdge(dut.clk_i)

    apb_task = cocotb.start_soon(port("apb", 150))
    await port("tap", 150)
    await apb_task

    model = reset_values(1024)
    edges = [entry[0] for entry in log]
    env.check(len(set(edges)) == len(edges), "two accesses served at one edge")
    for edge, name, write, addr, data, x in sorted(log, key=lambda entry: entry[0]):
        mapped = addr in model
        if write:
            if addr in RW_FIELDS:
                expect_err = 0
                model[addr] = data & RW_FIELDS[addr]
            elif addr == MODE:
                expect_err = int(name == "apb" and data in (COMP, BYPASS))
                if not expect_err:
                    model[MODE] = data
            elif addr == CMD:
                expect_err = 0
            else:
                expect_err = 1
            env.check(x.err == expect_err and x.rdata == 0,
                      f"{name} write 0x{data:X} to 0x{addr:02X} at {edge}: err {x.err}")
        else:
            expect = model.get(addr, 0)
            env.check(x.err == int(not mapped) and x.rdata == expect,
                      f"{name} read of 0x{addr:02X} at {edge}: 0x{x.rdata:X} err {x.err},"
                      f" model 0x{expect:X}")
    env.check(not env.starts and not env.aborts, "commands issued while idle")
    env.finish()

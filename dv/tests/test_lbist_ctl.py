# =============================================================================
# test_lbist_ctl.py
# Logic test registers, errors, interrupts and port collisions
# =============================================================================

import copy

import cocotb

from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lbist_env import ALL_WORD, TCK_PERIOD_PS, ApbDone, RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import REG

# -----------------------------------------------------------------------------
# Register map and reset values
# -----------------------------------------------------------------------------
BOOT_SEED = 0x0000_0000_0000_0001
BOOT_CLOCKING = lm.clocking_word(1, 2, 4)

MASK_NAMES = [f"MASK{k}" for k in range(8)]
for _k, _name in enumerate(MASK_NAMES):
    REG.setdefault(_name, lm.mask_register(_k))

# Name, reset value and writable bits of every register
REGISTERS = [
    ("ID",              0x42474C01,          0),
    ("MODE",            0,                   0x3),
    ("CMD",             0,                   0),
    ("STATUS",          0,                   0),
    ("ERROR",           0,                   0),
    ("SEED_LO",         BOOT_SEED & ALL_WORD, ALL_WORD),
    ("SEED_HI",         BOOT_SEED >> 32,      ALL_WORD),
    ("PATTERNS",        1024,                0xFFFFFF),
    ("SHIFT_LEN",       1024,                0x7FF),
    ("CLOCKING",        BOOT_CLOCKING,       0xF070F),
    ("QUIESCE_TIMEOUT", 4096,                0xFFFF),
    ("EXPECT_LO",       0,                   ALL_WORD),
    ("EXPECT_HI",       0,                   ALL_WORD),
    ("MISR_LO",         0,                   0),
    ("MISR_HI",         0,                   0),
    ("PATTERNS_DONE",   0,                   0),
    ("CYCLES_LO",       0,                   0),
    ("CYCLES_HI",       0,                   0),
    ("IRQ_STATUS",      0,                   0),
    ("IRQ_ENABLE",      0,                   0x7),
] + [(name, 0, ALL_WORD) for name in MASK_NAMES]

RESET_VALUE = {name: value for name, value, _ in REGISTERS}
WRITABLE = {name: bits for name, _, bits in REGISTERS}

CONFIG_NAMES = ["SEED_LO", "SEED_HI", "PATTERNS", "SHIFT_LEN", "CLOCKING", "QUIESCE_TIMEOUT",
                "EXPECT_LO", "EXPECT_HI"] + MASK_NAMES
READ_ONLY = ["ID", "STATUS", "ERROR", "MISR_LO", "MISR_HI", "PATTERNS_DONE", "CYCLES_LO",
             "CYCLES_HI"]
IRQ_ALL = lm.IRQ_DONE | lm.IRQ_FAIL | lm.IRQ_ERROR


def phase_of(status):
    return (status >> lm.STATUS_PHASE_SHIFT) & 0xF


def level(handle):
    """One-bit port value, or -1 when unknown."""
    value = handle.value
    return int(value) if value.is_resolvable else -1


# -----------------------------------------------------------------------------
# APB transfers performed at a chosen edge
# -----------------------------------------------------------------------------
class TimedApb:
    """APB master for transfers performed at an exact edge.

    It drives the same pins as the environment's host, only while that host
    is idle. A transfer performed at edge W has its setup phase in the cycle
    that ends at W-1, and the next transfer can be performed at W+3.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def earliest(self):
        last = self.env.transfers[-1].edge if self.env.transfers else 0
        return max(last + 3, self.env.edge + 3)

    async def transfer(self, write, offset, data=0, strb=0xF, edge=None):
        env = self.env
        dut = self.dut
        if edge is None:
            edge = self.earliest()
        assert edge >= self.earliest(), f"APB transfer at edge {edge} is too early"
        while True:
            await FallingEdge(dut.clk_i)
            if env.edge >= edge - 2:
                break
        assert env.edge == edge - 2, f"APB setup for edge {edge} missed at edge {env.edge}"

        # Setup phase
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = offset
        dut.apb_pwdata.value = data & ALL_WORD if write else 0
        dut.apb_pstrb.value = strb if write else 0
        await FallingEdge(dut.clk_i)

        # Access phase, one wait state
        dut.apb_penable.value = 1
        while True:
            await FallingEdge(dut.clk_i)
            if level(dut.apb_pready) == 1:
                break
            assert env.edge < edge + 64, f"APB transfer for edge {edge} never completed"
        err = level(dut.apb_pslverr)
        value = dut.apb_prdata.value
        rdata = value.to_unsigned() if value.is_resolvable else None
        done = ApbDone(env.edge, int(write), offset, data if write else 0, err, rdata)
        env.transfers.append(done)
        await RisingEdge(dut.clk_i)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        return done

    async def write(self, name, data, edge=None, strb=0xF):
        offset = REG[name] if isinstance(name, str) else name
        return await self.transfer(1, offset, data, strb, edge)

    async def read(self, name, edge=None):
        offset = REG[name] if isinstance(name, str) else name
        return await self.transfer(0, offset, edge=edge)


# -----------------------------------------------------------------------------
# Shared helpers
# -----------------------------------------------------------------------------
async def read_all(env, names=None):
    names = [name for name, _, _ in REGISTERS] if names is None else names
    return {name: await env.read(name) for name in names}


def check_reset_values(values, status=0, what=""):
    expected = dict(RESET_VALUE)
    expected["STATUS"] = status
    wrong = [f"{name} 0x{values[name]:x} (reset 0x{expected[name]:x})"
             for name in values if values[name] != expected[name]]
    assert not wrong, f"{what}registers off their reset values: " + ", ".join(wrong)


def with_expect(env, config):
    """The configuration with the model's signature as EXPECT; the model does not move."""
    prediction = copy.deepcopy(env.model).run(config.seed, config.patterns, config.shift_len,
                                              config.divider, config.capture, config.settle,
                                              config.mask)
    assert not prediction.unknown, "model signature holds unknown bits"
    return RunConfig(**{**config.__dict__, "expect": prediction.signature})


async def configure(env, config, irq_enable=0):
    """Configuration, mask and interrupt enable of a run, with the model's signature as EXPECT."""
    written = config if config.expect is not None else with_expect(env, config)
    await env.configure(written)
    await env.write("IRQ_STATUS", ALL_WORD)
    await env.write("IRQ_ENABLE", irq_enable)
    return written


async def timeout_run(env, bus, timeout=4):
    """A run on a freshly reset slice that never acknowledges, so it ends with TIMEOUT."""
    await env.slice_reset()
    env.set_quiesce_delay(0)
    await env.write("MODE", lm.MODE_LBIST)
    await env.write("QUIESCE_TIMEOUT", timeout)
    done = await bus.write("CMD", lm.CMD_START)
    assert done.err == 0, "START refused"
    await env.cycles(timeout + 8)
    status = await env.read("STATUS")
    assert status & lm.STATUS_DONE and not status & lm.STATUS_BUSY, f"STATUS 0x{status:x}"
    env.set_quiesce_delay(8)
    return done.edge


async def expect_refused(env, name, data, what, strb=0xF):
    offset = REG[name] if isinstance(name, str) else name
    err = await env.apb_write(offset, data, strb)
    assert err == 1, f"{what}: write 0x{data:x} to {name} completed with PSLVERR {err}"


async def unchanged(env, before, what):
    after = await read_all(env, list(before))
    changed = [f"{n} 0x{before[n]:x} -> 0x{after[n]:x}" for n in before if before[n] != after[n]]
    assert not changed, f"{what} changed " + ", ".join(changed)


def by_edge(records):
    return {record.edge: record for record in records}


def irq_rise(records, after):
    """First edge after ``after`` whose held irq_o is high."""
    for record in records:
        if record.edge > after and record.irq == 1:
            return record.edge
    return None


# -----------------------------------------------------------------------------
# TAP accesses at a repeatable phase
# -----------------------------------------------------------------------------
class TapTiming:
    """Starts TAP scans at one phase of the TCK grid, so their crossings repeat."""

    def __init__(self, env):
        self.env = env
        self.grid = None

    async def learn_grid(self):
        dut = self.env.dut
        watcher = RisingEdge(dut.tck_i)
        await self.env.tap.scan("BYPASS", 0)
        self.grid = None
        tap = self.env.tap
        tap.jtag.clock_gated = True
        await watcher
        self.grid = get_sim_time("ps") % TCK_PERIOD_PS
        await FallingEdge(dut.tck_i)
        tap.park()

    async def align(self):
        """Wait to a fixed point just after a core falling edge on the TCK grid."""
        now = get_sim_time("ps")
        wait = (self.grid - now) % TCK_PERIOD_PS
        await Timer(wait + 2 * TCK_PERIOD_PS, unit="ps")
        return self.env.edge


# -----------------------------------------------------------------------------
# Reset values and fields
# -----------------------------------------------------------------------------
@lbist_test()
async def reset_values(env):
    """Every register and output at its reset value from the random start state."""
    dut = env.dut
    values = await read_all(env)
    check_reset_values(values)
    for name in ("irq_o", "lbist_done_o", "lbist_pass_o", "scan_en_o", "quiesce_req_o",
                 "test_mode_o"):
        assert level(getattr(dut, name)) == 0, f"{name} {level(getattr(dut, name))} after reset"
    assert dut.tester_so_o.value.to_unsigned() == 0, "tester_so_o not zero in functional mode"
    assert dut.chain_si_o.value.to_unsigned() == 0, "chain_si_o not zero in functional mode"

    # The slice keeps its functional clock
    before = int(dut.core_pulses_o.value)
    await env.cycles(20)
    await FallingEdge(dut.clk_i)
    assert int(dut.core_pulses_o.value) - before == 20, "functional clock stopped after reset"

    # TAP: IDCODE, status and a register read
    tap = await env.tap_init()
    idcode = await tap.idcode()
    assert idcode == env.id_code, f"IDCODE 0x{idcode:x}"
    status = await tap.status()
    assert status == 0, f"TAP STATUS capture 0x{status:x} after reset"
    data, err = await tap.read(REG["ID"])
    assert (data, err) == (RESET_VALUE["ID"], 0), f"TAP read of ID 0x{data:x} err {err}"


@lbist_test()
async def field_bits(env):
    """Writable bits of every RW register; other bits read as zero."""
    for name in ["MODE", "IRQ_ENABLE"] + CONFIG_NAMES:
        for pattern in (ALL_WORD, 0x5A5AA5A5, 0):
            data = pattern
            if name == "MODE":
                # Bits 1:0 of 1 only, because the tester modes are refused on APB
                data = (pattern & ~0x3) | 0x1 if pattern else 0
            await env.write(name, data)
            value = await env.read(name)
            assert value == data & WRITABLE[name], (
                f"{name}: wrote 0x{data:x}, read 0x{value:x}, writable 0x{WRITABLE[name]:x}")
    data, err = await env.apb_read(REG["CMD"])
    assert (data, err) == (0, 0), f"CMD read 0x{data:x} PSLVERR {err}"


# -----------------------------------------------------------------------------
# Refused START
# -----------------------------------------------------------------------------
@lbist_test()
async def start_outside_lbist_mode(env):
    """START in functional mode: PSLVERR, ERROR.CODE MODE, nothing starts."""
    dut = env.dut
    bus = TimedApb(env)
    await env.write("IRQ_ENABLE", IRQ_ALL)
    before = await read_all(env)
    done = await bus.write("CMD", lm.CMD_START)
    assert done.err == 1, "START in functional mode completed without PSLVERR"
    for _ in range(30):
        await FallingEdge(dut.clk_i)
        assert level(dut.quiesce_req_o) == 0, "refused START raised quiesce_req_o"
        assert level(dut.irq_o) == 0, "refused START raised irq_o"
    after = await read_all(env)
    assert after["ERROR"] == lm.ERROR_MODE, f"ERROR {after['ERROR']}"
    assert after["STATUS"] == lm.STATUS_ERROR, f"STATUS 0x{after['STATUS']:x}"
    for name in before:
        if name not in ("ERROR", "STATUS"):
            assert after[name] == before[name], f"{name} changed by a refused START"

    # After a good run the outcome stays, and only ERROR changes
    await env.slice_reset()
    config = RunConfig(seed=0x3141, patterns=2, shift_len=env.max_len)
    await env.run_and_check(config, "good run")
    await env.write("MODE", lm.MODE_FUNCTIONAL)
    before = await read_all(env)
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1, "START in mode 0 accepted"
    after = await read_all(env)
    assert after["ERROR"] == lm.ERROR_MODE
    assert after["STATUS"] == before["STATUS"] | lm.STATUS_ERROR, (
        f"STATUS 0x{before['STATUS']:x} -> 0x{after['STATUS']:x}")
    for name in before:
        if name not in ("ERROR", "STATUS"):
            assert after[name] == before[name], f"{name} changed by a refused START"

    # Through the TAP: error status and the same code
    tap = await env.tap_init()
    await env.write("ERROR", 0, expect_err=1)
    err = await tap.write(REG["CMD"], lm.CMD_START)
    assert err == 1, "TAP START in mode 0 completed without the error status"
    assert await env.read("ERROR") == lm.ERROR_MODE


@lbist_test(test_clock=False)
async def start_in_tester_mode(env):
    """START with a tester mode written through the TAP: PSLVERR and ERROR.CODE MODE."""
    dut = env.dut
    tap = await env.tap_init()
    await env.cycles(12)
    for mode in (lm.MODE_COMPRESSED, lm.MODE_BYPASS):
        err = await tap.write(REG["MODE"], mode)
        assert err == 0, f"TAP write of MODE {mode} refused"
        assert await env.read("MODE") == mode
        assert level(dut.test_mode_o) == 1, "tester mode did not take the slice"
        assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1, f"START in MODE {mode} accepted"
        assert await env.read("ERROR") == lm.ERROR_MODE
        status = await env.read("STATUS")
        assert status == lm.STATUS_ERROR | lm.STATUS_TEST_MODE, f"STATUS 0x{status:x}"
        assert level(dut.quiesce_req_o) == 0
    err = await tap.write(REG["MODE"], lm.MODE_FUNCTIONAL)
    assert err == 0
    await env.slice_reset()
    assert level(dut.test_mode_o) == 0


# One case for each field and bound: register, bad value, stored value
RANGE_CASES = [
    ("PATTERNS", 0, 0),
    ("PATTERNS", 0x0100_0000, 0),
    ("SHIFT_LEN", 0, 0),
    ("SHIFT_LEN", 1025, 1025),
    ("SHIFT_LEN", 2047, 2047),
    ("SHIFT_LEN", 0x800, 0),
    ("QUIESCE_TIMEOUT", 0, 0),
] + [("CLOCKING", lm.clocking_word(d, 2, 4), lm.clocking_word(d, 2, 4))
     for d in (0, 3, 5, 6, 7, 9, 15)] \
  + [("CLOCKING", lm.clocking_word(1, k, 4), lm.clocking_word(1, k, 4)) for k in (0, 5, 7)] \
  + [("CLOCKING", lm.clocking_word(1, 2, g), lm.clocking_word(1, 2, g)) for g in (0, 1)]


@lbist_test()
async def start_field_ranges(env):
    """Each field out of range refuses START with RANGE; the bounds themselves run."""
    dut = env.dut
    base = RunConfig(seed=0xABCD, patterns=3, shift_len=env.max_len, timeout=100)
    await env.slice_reset()
    await configure(env, base, irq_enable=IRQ_ALL)
    good = {name: await env.read(name) for name in CONFIG_NAMES}
    for name, value, stored in RANGE_CASES:
        await env.write(name, value)
        assert await env.read(name) == stored, f"{name} did not store 0x{value:x}"
        before = await read_all(env)
        assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1, (
            f"START with {name} 0x{value:x} accepted")
        await env.cycles(4)
        assert level(dut.quiesce_req_o) == 0 and level(dut.irq_o) == 0, (
            f"{name} 0x{value:x}: START refused but the run began")
        after = await read_all(env)
        assert after["ERROR"] == lm.ERROR_RANGE, f"{name} 0x{value:x}: ERROR {after['ERROR']}"
        assert after["STATUS"] == lm.STATUS_ERROR, f"{name} 0x{value:x}: STATUS 0x{after['STATUS']:x}"
        for other in before:
            if other not in ("ERROR", "STATUS"):
                assert after[other] == before[other], f"{name} 0x{value:x}: {other} changed"
        await env.write(name, good[name])

    # The latest code is kept
    await env.write("MODE", lm.MODE_FUNCTIONAL)
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1
    assert await env.read("ERROR") == lm.ERROR_MODE, "a MODE error did not replace RANGE"
    await env.write("MODE", lm.MODE_LBIST)
    await env.write("SHIFT_LEN", 0)
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1
    assert await env.read("ERROR") == lm.ERROR_RANGE

    # Bounds accepted: an accepted START clears the error
    bounds = [RunConfig(seed=0x22, patterns=1, shift_len=1024, divider=1, capture=1, settle=2),
              RunConfig(seed=0x11, patterns=1, shift_len=1, divider=8, capture=4, settle=15),
              RunConfig(seed=0x33, patterns=2, shift_len=env.max_len, divider=4, capture=1,
                        settle=2, timeout=1)]
    await env.slice_reset()
    for config in bounds:
        outcome = await env.run_and_check(config, "bounds")
        assert outcome.status & lm.STATUS_TEST_MODE

    # Q of 1 on an untaken slice: START accepted, and a timeout
    await env.slice_reset()
    bus = TimedApb(env)
    start = await timeout_run(env, bus, timeout=1)
    assert await env.read("ERROR") == lm.ERROR_TIMEOUT, f"Q 1 START at {start}"


# -----------------------------------------------------------------------------
# Writes while BUSY
# -----------------------------------------------------------------------------
async def busy_values():
    return {
        "MODE": [lm.MODE_FUNCTIONAL, lm.MODE_LBIST],
        "SEED_LO": [0x12345678], "SEED_HI": [0x9ABCDEF0], "PATTERNS": [7],
        "SHIFT_LEN": [5], "CLOCKING": [lm.clocking_word(2, 1, 3)],
        "QUIESCE_TIMEOUT": [77], "EXPECT_LO": [0xFFFF0000], "EXPECT_HI": [0x0000FFFF],
        **{name: [0xA5A5A5A5] for name in MASK_NAMES},
    }


@lbist_test()
async def busy_writes_refused(env):
    """START, mode, configuration and mask writes while BUSY are refused and change nothing."""
    await env.slice_reset()
    config = RunConfig(seed=0xB0B0, patterns=40, shift_len=env.max_len)
    written = await configure(env, config)
    prediction = env.predict(written)
    start = await env.start_run()
    status = await env.read("STATUS")
    assert status & lm.STATUS_BUSY, f"STATUS 0x{status:x} after START"
    names = ["MODE"] + CONFIG_NAMES
    before = {name: await env.read(name) for name in names}
    before["ERROR"] = await env.read("ERROR")
    for name, values in (await busy_values()).items():
        for value in values:
            await expect_refused(env, name, value, "while BUSY")
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1, "START while BUSY accepted"

    # Interrupt enable, interrupt clear and reads are still served
    assert await env.apb_write(REG["IRQ_ENABLE"], lm.IRQ_FAIL) == 0
    assert await env.apb_write(REG["IRQ_STATUS"], ALL_WORD) == 0
    status = await env.read("STATUS")
    assert status & lm.STATUS_BUSY, f"run ended early, STATUS 0x{status:x}"
    await unchanged(env, before, "a refused write while BUSY")

    status = await env.wait_done(config.cycles() + 300)
    outcome = await env.collect(written, prediction, written.expect, status, start)
    env.check(outcome, "run with refused writes")


@lbist_test()
async def busy_tap_writes_refused(env):
    """The same refusals through the TAP, with the error status."""
    tap = await env.tap_init()
    await env.slice_reset()
    config = RunConfig(seed=0x7A7A, patterns=700, shift_len=env.max_len)
    written = await configure(env, config)
    prediction = env.predict(written)
    start = await env.start_run()
    before = {name: await env.read(name) for name in ["MODE"] + CONFIG_NAMES}
    for name, value in (("MODE", 0), ("SEED_LO", 0x5555), ("CLOCKING", lm.clocking_word(4, 1, 2)),
                        ("MASK3", 0xFFFF), ("EXPECT_HI", 1)):
        err = await tap.write(REG[name], value)
        assert err == 1, f"TAP write of {name} while BUSY without the error status"
    err = await tap.write(REG["CMD"], lm.CMD_START)
    assert err == 1, "TAP START while BUSY without the error status"
    status = await env.read("STATUS")
    assert status & lm.STATUS_BUSY, f"run ended during the TAP writes, STATUS 0x{status:x}"
    await unchanged(env, before, "a refused TAP write while BUSY")
    status = await env.wait_done(config.cycles() + 300)
    outcome = await env.collect(written, prediction, written.expect, status, start)
    env.check(outcome, "run with refused TAP writes")


# -----------------------------------------------------------------------------
# Quiesce timeout
# -----------------------------------------------------------------------------
@lbist_test()
async def quiesce_timeout(env):
    """No acknowledge in Q samples: the run ends at the edge after the last, untaken."""
    dut = env.dut
    bus = TimedApb(env)
    timeout = 25
    await env.slice_reset()
    env.set_quiesce_delay(0)
    config = RunConfig(seed=0x600, patterns=2, shift_len=env.max_len, timeout=timeout)
    await configure(env, config, irq_enable=lm.IRQ_ERROR)
    await env.edge_log_start()
    start = (await bus.write("CMD", lm.CMD_START)).edge
    await env.cycles(timeout + 12)
    records = await env.edge_log_stop()
    edges = by_edge(records)
    end = start + 2 + timeout
    assert edges[start + 1].quiesce_req == 0, "quiesce_req_o high before the START was taken"
    for edge in range(start + 2, end + 1):
        assert edges[edge].quiesce_req == 1, f"quiesce_req_o low at edge {edge}, START at {start}"
    assert edges[end + 1].quiesce_req == 0, f"quiesce_req_o still high after the end edge {end}"
    for edge in range(start, end + 8):
        record = edges[edge]
        assert record.pulse == 1, f"functional clock stopped at edge {edge}"
        assert record.scan_en == 0 and record.test_mode == 0, f"slice touched at edge {edge}"
    assert edges[end + 1].irq == 0 and edges[end + 2].irq == 1, (
        f"irq_o for a timeout at edge {end}: rose for edge {irq_rise(records, start)}")
    values = await read_all(env, ["STATUS", "ERROR", "IRQ_STATUS", "CYCLES_LO", "CYCLES_HI",
                                  "PATTERNS_DONE", "MODE"])
    assert values["STATUS"] == lm.STATUS_DONE | lm.STATUS_ERROR, f"STATUS 0x{values['STATUS']:x}"
    assert values["ERROR"] == lm.ERROR_TIMEOUT
    assert values["IRQ_STATUS"] == lm.IRQ_DONE | lm.IRQ_ERROR
    assert values["CYCLES_LO"] == 0 and values["CYCLES_HI"] == 0, "CYCLES counted without e0"
    assert values["PATTERNS_DONE"] == 0 and values["MODE"] == lm.MODE_LBIST
    assert level(dut.test_mode_o) == 0 and level(dut.irq_o) == 1

    # The last sample: an acknowledge at it starts the run, one edge later times out
    for delay, runs in ((timeout - 1, True), (timeout, False)):
        await env.slice_reset()
        env.set_quiesce_delay(delay)
        written = await configure(env, config)
        prediction = copy.deepcopy(env.model)
        start = (await bus.write("CMD", lm.CMD_START)).edge
        status = await env.wait_done(config.cycles() + timeout + 100)
        if runs:
            expected = prediction.run(config.seed, config.patterns, config.shift_len,
                                      config.divider, config.capture, config.settle, config.mask)
            env.model = prediction
            outcome = await env.collect(written, expected, written.expect, status, start)
            env.check(outcome, f"acknowledge after {delay} pulses, Q {timeout}")
        else:
            error = await env.read("ERROR")
            assert error == lm.ERROR_TIMEOUT, (
                f"acknowledge after {delay} pulses with Q {timeout}: ERROR {error}")
            assert level(dut.test_mode_o) == 0, "timed-out run took the slice"

    # A run after the timeout handshakes again and matches the model
    env.set_quiesce_delay(8)
    await env.slice_reset()
    await env.run_and_check(RunConfig(seed=0x601, patterns=2, shift_len=env.max_len),
                            "run after a timeout")


@lbist_test()
async def signature_mismatch(env):
    """EXPECT off by one bit in either word: FAIL, the interrupt, and the model's MISR."""
    await env.write("IRQ_ENABLE", lm.IRQ_FAIL)
    for flip in (1 << 63, 1 << 0, 1 << 32):
        await env.slice_reset()
        config = RunConfig(seed=0xFA11 + flip.bit_length(), patterns=3, shift_len=env.max_len)
        good = with_expect(env, config)
        config.expect = good.expect ^ flip
        outcome = await env.run(config)
        env.check(outcome, f"EXPECT with bit {flip.bit_length() - 1} flipped")
        assert outcome.status & lm.STATUS_FAIL and not outcome.status & lm.STATUS_PASS
        assert outcome.irq_status == lm.IRQ_DONE | lm.IRQ_FAIL
    await env.write("IRQ_ENABLE", lm.IRQ_FAIL)
    assert level(env.dut.irq_o) == 1, "irq_o low with FAIL set and enabled"


# -----------------------------------------------------------------------------
# Refused writes and accesses
# -----------------------------------------------------------------------------
@lbist_test()
async def apb_tester_mode_refused(env):
    """An APB write of MODE 2 or 3 is refused in functional and in LBIST mode."""
    dut = env.dut
    for mode in (lm.MODE_FUNCTIONAL, lm.MODE_LBIST):
        await env.write("MODE", mode)
        before = await read_all(env)
        for value in (lm.MODE_COMPRESSED, lm.MODE_BYPASS):
            await expect_refused(env, "MODE", value, f"from MODE {mode}")
            await env.cycles(6)
            assert level(dut.test_mode_o) == 0, "refused tester mode took the slice"
        await unchanged(env, before, f"a refused tester mode from MODE {mode}")


@lbist_test()
async def read_only_writes(env):
    """Writes to every read-only register are refused and change nothing."""
    await env.slice_reset()
    await env.run_and_check(RunConfig(seed=0x2ED, patterns=2, shift_len=env.max_len), "run")
    await env.write("MODE", lm.MODE_FUNCTIONAL)
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1
    before = await read_all(env)
    for name in READ_ONLY:
        assert before[name] or name in ("CYCLES_HI", "ERROR"), f"{name} zero before the write"
        for value in (ALL_WORD, 0):
            await expect_refused(env, name, value, "read-only")
    await unchanged(env, before, "a write to a read-only register")


@lbist_test()
async def unmapped_offsets(env):
    """Unmapped and unaligned offsets are refused on APB and the TAP, reading zero."""
    await env.write("SEED_LO", 0x13572468)
    before = await read_all(env)
    offsets = list(range(0x70, 0x100, 4)) + [0x01, 0x02, 0x03, 0x05, 0x15, 0x16, 0x4D, 0x6F]
    for offset in offsets:
        data, err = await env.apb_read(offset)
        assert err == 1 and data == 0, f"read of 0x{offset:02x}: data 0x{data:x} PSLVERR {err}"
        err = await env.apb_write(offset, ALL_WORD)
        assert err == 1, f"write to 0x{offset:02x} completed with PSLVERR {err}"
    await unchanged(env, before, "an access to an unmapped offset")

    tap = await env.tap_init()
    for offset in (0x70, 0xFC, 0x100, 0x114, 0x3FFC, 0x15):
        data, err = await tap.read(offset)
        assert err == 1 and data == 0, f"TAP read of 0x{offset:x}: 0x{data:x} err {err}"
    err = await tap.write(0x114, 0xFFFF)
    assert err == 1, "TAP write to 0x114 (SEED_LO plus 0x100) completed"
    data, err = await tap.read(REG["SEED_LO"])
    assert (data, err) == (0x13572468, 0), f"SEED_LO 0x{data:x} after a write to 0x114"


@lbist_test()
async def partial_strobes(env):
    """Writes with pstrb_i other than 0xF are refused, START included."""
    dut = env.dut
    await env.write("SEED_LO", 0x0F0F0F0F)
    await env.write("MODE", lm.MODE_LBIST)
    before = await read_all(env)
    for strb in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE, 0xC):
        for name, value in (("SEED_LO", 0xFFFFFFFF), ("MODE", 0), ("IRQ_ENABLE", 7),
                            ("CMD", lm.CMD_START), ("IRQ_STATUS", 0)):
            await expect_refused(env, name, value, f"pstrb 0x{strb:x}", strb=strb)
    await env.cycles(4)
    assert level(dut.quiesce_req_o) == 0, "a START with partial strobes began a run"
    await unchanged(env, before, "a write with partial strobes")


@lbist_test()
async def bad_command_codes(env):
    """Every CMD word but 1 and 2 is refused; the whole word is compared."""
    dut = env.dut
    await env.write("MODE", lm.MODE_LBIST)
    before = await read_all(env)
    for value in (0, 3, 4, 0xFF, 0x101, 0x102, 0x10001, 0x80000001, 0x80000002, ALL_WORD):
        await expect_refused(env, "CMD", value, "bad command")
        await env.cycles(3)
        assert level(dut.quiesce_req_o) == 0, f"CMD 0x{value:x} started a run"
    await unchanged(env, before, "a bad command")


@lbist_test()
async def abort_while_idle(env):
    """ABORT with no run completes normally and changes nothing, before and after a run."""
    before = await read_all(env)
    await env.write("CMD", lm.CMD_ABORT)
    await env.cycles(6)
    await unchanged(env, before, "ABORT while idle")
    await env.slice_reset()
    await env.run_and_check(RunConfig(seed=0xAB, patterns=2, shift_len=env.max_len), "run")
    before = await read_all(env)
    assert before["STATUS"] & lm.STATUS_PASS
    await env.write("CMD", lm.CMD_ABORT)
    await env.cycles(6)
    await unchanged(env, before, "ABORT after a run")
    assert level(env.dut.irq_o) == 0


# -----------------------------------------------------------------------------
# STATUS along a run
# -----------------------------------------------------------------------------
@lbist_test()
async def status_phase_walk(env):
    """BUSY, DONE and PHASE read at every edge of a run, in three passes of one read in three."""
    bus = TimedApb(env)
    delay = 6
    config = RunConfig(seed=0x9A5E, patterns=2, shift_len=env.max_len, divider=2, capture=3,
                       settle=3)
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle)
    phases = {step.edge: step.phase for step in schedule}
    end = schedule[-1].edge
    seen = set()
    for offset in range(3):
        await env.slice_reset()
        env.set_quiesce_delay(delay)
        await configure(env, config)
        start = (await bus.write("CMD", lm.CMD_START)).edge
        e0 = start + 2 + delay
        edge = start + 3 + offset
        wrong = []
        while edge <= e0 + end + 6:
            done = await bus.read("STATUS", edge=edge)
            status = done.rdata
            relative = edge - e0
            busy = edge <= e0 + end
            if relative > end:
                phase = lm.PHASE_IDLE
            elif relative >= 1:
                phase = phases[relative]
            elif relative < 0:
                phase = lm.PHASE_QUIESCE
            else:
                phase = None
            if bool(status & lm.STATUS_BUSY) != busy or bool(status & lm.STATUS_DONE) == busy:
                wrong.append(f"e0{relative:+d}: BUSY/DONE in 0x{status:x}")
            if phase is not None and phase_of(status) != phase:
                wrong.append(f"e0{relative:+d}: PHASE {phase_of(status)}, expected {phase}")
            seen.add(relative)
            edge += 3
        assert not wrong, f"{len(wrong)} reads differ: " + "; ".join(wrong[:8])
        await env.cycles(4)
        status = await env.read("STATUS")
        assert status & lm.STATUS_PASS, f"STATUS 0x{status:x}"
    assert all(k in seen for k in range(1 - delay, end + 4)), "an edge of the run was not read"


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------
@lbist_test()
async def irq_clear_and_enable(env):
    """Write-one-to-clear per bit, and irq_o one cycle after an enable or a clear."""
    bus = TimedApb(env)
    await env.slice_reset()
    await timeout_run(env, bus)
    status = await env.read("IRQ_STATUS")
    assert status == lm.IRQ_DONE | lm.IRQ_ERROR, f"IRQ_STATUS 0x{status:x} after a timeout"
    assert level(env.dut.irq_o) == 0, "irq_o high with no enable"

    # Zeros clear nothing, a one clears its bit only
    await env.write("IRQ_STATUS", 0)
    assert await env.read("IRQ_STATUS") == status
    await env.write("IRQ_STATUS", lm.IRQ_FAIL)
    assert await env.read("IRQ_STATUS") == status

    # Enable and clear timing from the edge log
    await env.edge_log_start()
    enable = (await bus.write("IRQ_ENABLE", lm.IRQ_ERROR)).edge
    clear_done = (await bus.write("IRQ_STATUS", lm.IRQ_DONE, edge=enable + 6)).edge
    clear_error = (await bus.write("IRQ_STATUS", lm.IRQ_ERROR, edge=clear_done + 6)).edge
    await env.cycles(4)
    records = await env.edge_log_stop()
    edges = by_edge(records)
    assert edges[enable + 1].irq == 0 and edges[enable + 2].irq == 1, (
        f"enable at edge {enable}: irq_o rose for edge {irq_rise(records, enable - 3)}")
    assert all(edges[k].irq == 1 for k in range(enable + 2, clear_error + 2)), (
        "irq_o fell when the unenabled DONE bit was cleared")
    assert edges[clear_error + 1].irq == 1 and edges[clear_error + 2].irq == 0, (
        f"clear at edge {clear_error}: irq_o did not fall one cycle later")
    assert await env.read("IRQ_STATUS") == 0


@lbist_test()
async def irq_event_and_clear(env):
    """A clear in the same cycle as the run's end leaves DONE set; one cycle later clears it."""
    bus = TimedApb(env)
    await env.slice_reset()
    config = RunConfig(seed=0xE4E4, patterns=2, shift_len=env.max_len)
    await env.run_and_check(config, "first run takes the slice")
    for offset, stays in ((-1, True), (0, True), (1, False)):
        written = await configure(env, config, irq_enable=lm.IRQ_DONE)
        env.predict(written)
        await env.edge_log_start()
        start = (await bus.write("CMD", lm.CMD_START)).edge
        end = start + 1 + config.cycles()
        clear = (await bus.write("IRQ_STATUS", lm.IRQ_DONE, edge=end + offset)).edge
        await env.cycles(4)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        status = await env.read("IRQ_STATUS")
        assert bool(status & lm.IRQ_DONE) == stays, (
            f"clear at edge {clear}, run end at {end}: IRQ_STATUS 0x{status:x}")
        assert edges[end + 1].irq == 0 and edges[end + 2].irq == 1, (
            f"irq_o for the end at edge {end}: rose for edge {irq_rise(records, start)}")
        if not stays:
            assert edges[clear + 2].irq == 0, "irq_o held after its cause was cleared"
        run_status = await env.read("STATUS")
        assert run_status & lm.STATUS_PASS, f"STATUS 0x{run_status:x}"


@lbist_test()
async def irq_enable_masking(env):
    """Each cause raises irq_o only through its own enable bit."""
    dut = env.dut
    bus = TimedApb(env)
    cases = []

    # DONE only: a passing run
    await env.slice_reset()
    config = RunConfig(seed=0x1DE, patterns=2, shift_len=env.max_len)
    outcome = await env.run_and_check(config)
    cases.append(("pass", outcome.irq_status))

    # DONE and FAIL: a mismatch
    config = RunConfig(seed=0x1DF, patterns=2, shift_len=env.max_len)
    config.expect = with_expect(env, config).expect ^ 0x80
    outcome = await env.run(config)
    env.check(outcome)
    cases.append(("fail", outcome.irq_status))

    # DONE and ERROR: a timeout
    await env.write("IRQ_STATUS", ALL_WORD)
    await timeout_run(env, bus)
    cases.append(("timeout", await env.read("IRQ_STATUS")))

    for name, causes in cases:
        await env.write("IRQ_STATUS", ALL_WORD)
        for enable in range(8):
            await env.write("IRQ_ENABLE", enable)
            await env.cycles(2)
            assert level(dut.irq_o) == 0, f"irq_o high with IRQ_STATUS clear, enable {enable}"
        # Set the causes again by replaying the same kind of run end
        if name == "timeout":
            await timeout_run(env, bus)
        else:
            await env.slice_reset()
            config = RunConfig(seed=0x1E0, patterns=1, shift_len=env.max_len)
            if name == "fail":
                config.expect = with_expect(env, config).expect ^ 1
            outcome = await env.run(config)
            env.check(outcome)
        status = await env.read("IRQ_STATUS")
        assert status == causes, f"{name}: IRQ_STATUS 0x{status:x}, before 0x{causes:x}"
        for enable in range(8):
            await env.write("IRQ_ENABLE", enable)
            await env.cycles(2)
            expected = int(bool(enable & causes))
            assert level(dut.irq_o) == expected, (
                f"{name}: IRQ_STATUS 0x{causes:x} enable 0x{enable:x}, irq_o {level(dut.irq_o)}")
    await env.write("IRQ_ENABLE", 0)


# -----------------------------------------------------------------------------
# APB and TAP meeting at the register file
# -----------------------------------------------------------------------------
async def irq_done_pending(env):
    """IRQ_STATUS with DONE alone: an ABORT in the quiesce wait of an untaken slice."""
    await env.slice_reset()
    env.set_quiesce_delay(0)
    await env.write("MODE", lm.MODE_LBIST)
    await env.write("QUIESCE_TIMEOUT", 60000)
    await env.write("IRQ_STATUS", ALL_WORD)
    await env.write("CMD", lm.CMD_START)
    await env.write("CMD", lm.CMD_ABORT)
    await env.cycles(4)
    env.set_quiesce_delay(8)
    status = await env.read("IRQ_STATUS")
    assert status == lm.IRQ_DONE, f"IRQ_STATUS 0x{status:x} after an abort"


async def tap_enable_edge(env, timing, apb=None):
    """TAP write of IRQ_ENABLE = DONE with DONE pending; returns its performed edge.

    ``apb`` is (name, value, offset from ``natural``, natural) for an APB write
    performed beside it, or a read when value is None.
    """
    tap = env.tap
    bus = TimedApb(env)
    await env.write("IRQ_ENABLE", 0)
    await env.edge_log_start()
    base = await timing.align()
    apb_done = None
    if apb is not None:
        name, value, offset, natural = apb
        target = base + natural + offset
        if value is None:
            task = cocotb.start_soon(bus.read(name, edge=target))
        else:
            task = cocotb.start_soon(bus.write(name, value, edge=target))
    await tap.reg_scan(REG["IRQ_ENABLE"], lm.IRQ_DONE, write=1, issue=1)
    _, err = await tap.result()
    if apb is not None:
        apb_done = await task
    await env.cycles(2)
    records = await env.edge_log_stop()
    rise = irq_rise(records, base)
    assert rise is not None, "TAP enable never raised irq_o"
    return base, rise - 2, err, apb_done, records


@lbist_test()
async def apb_tap_same_register(env):
    """APB and TAP writes to IRQ_ENABLE around the same cycle: APB first, TAP lands last."""
    tap = await env.tap_init()
    timing = TapTiming(env)
    await timing.learn_grid()
    await irq_done_pending(env)
    base, performed, err, _, _ = await tap_enable_edge(env, timing)
    assert err == 0
    natural = performed - base
    base, again, _, _, _ = await tap_enable_edge(env, timing)
    assert again - base == natural, "TAP write crossing does not repeat at one TCK phase"

    for offset in (-3, -2, -1, 0, 1, 2, 3):
        base, tap_edge, err, apb_done, records = await tap_enable_edge(
            env, timing, ("IRQ_ENABLE", lm.IRQ_ERROR, offset, natural))
        edges = by_edge(records)
        apb_edge = apb_done.edge
        assert apb_edge == base + natural + offset and apb_done.err == 0, (
            f"offset {offset}: APB write performed at {apb_edge} err {apb_done.err}")
        assert err == 0, f"offset {offset}: TAP write completed with the error status"
        expected_tap = apb_edge + 1 if offset == 0 else base + natural
        assert tap_edge == expected_tap, (
            f"offset {offset}: TAP write performed at {tap_edge}, expected {expected_tap} "
            f"(APB at {apb_edge})")
        final = await env.read("IRQ_ENABLE")
        tap_last = offset <= 0
        assert final == (lm.IRQ_DONE if tap_last else lm.IRQ_ERROR), (
            f"offset {offset}: IRQ_ENABLE 0x{final:x}, TAP last {tap_last}")
        if not tap_last:
            assert edges[apb_edge + 2].irq == 0, f"offset {offset}: APB write did not land last"

    # TAP read beside an APB write of the same register, and the reverse
    value = 0x0BADCAFE
    for offset in (-1, 0, 1):
        await env.write("SEED_LO", 0x11111111)
        await timing.align()
        base = env.edge
        task = cocotb.start_soon(TimedApb(env).write("SEED_LO", value, edge=base + natural + offset))
        await tap.reg_scan(REG["SEED_LO"], issue=1)
        data, err = await tap.result()
        await task
        expected = value if offset <= 0 else 0x11111111
        assert (data, err) == (expected, 0), (
            f"offset {offset}: TAP read of SEED_LO 0x{data:x}, expected 0x{expected:x}")
    for offset in (-1, 0, 1):
        await env.write("SEED_HI", 0x22222222)
        await timing.align()
        base = env.edge
        task = cocotb.start_soon(TimedApb(env).read("SEED_HI", edge=base + natural + offset))
        await tap.reg_scan(REG["SEED_HI"], value, write=1, issue=1)
        _, err = await tap.result()
        done = await task
        expected = value if offset >= 1 else 0x22222222
        assert done.rdata == expected and done.err == 0, (
            f"offset {offset}: APB read of SEED_HI 0x{done.rdata:x}, expected 0x{expected:x}")
        assert await env.read("SEED_HI") == value


@lbist_test()
async def apb_tap_different_registers(env):
    """APB and TAP writes to two registers in the same cycle: both land, TAP one cycle later."""
    tap = await env.tap_init()
    timing = TapTiming(env)
    await timing.learn_grid()
    await irq_done_pending(env)
    base, performed, _, _, _ = await tap_enable_edge(env, timing)
    natural = performed - base
    for offset in (-1, 0, 1):
        value = 0x5EED0000 + offset + 1
        await env.write("SEED_HI", 0)
        base, tap_edge, err, apb_done, _ = await tap_enable_edge(
            env, timing, ("SEED_HI", value, offset, natural))
        assert apb_done.edge == base + natural + offset and apb_done.err == 0
        expected_tap = apb_done.edge + 1 if offset == 0 else base + natural
        assert tap_edge == expected_tap and err == 0, (
            f"offset {offset}: TAP write performed at {tap_edge}, expected {expected_tap}")
        assert await env.read("SEED_HI") == value
        assert await env.read("IRQ_ENABLE") == lm.IRQ_DONE


@lbist_test()
async def apb_tap_interleaved_reads(env):
    """TAP reads while APB reads run back to back, at every offset around the TAP's access."""
    tap = await env.tap_init()
    timing = TapTiming(env)
    await timing.learn_grid()
    values = {"SEED_LO": 0x01234567, "SEED_HI": 0x89ABCDEF, "EXPECT_LO": 0x0F1E2D3C,
              "MASK5": 0xDEADBEEF}
    for name, value in values.items():
        await env.write(name, value)

    async def apb_stream(first, count):
        bus = TimedApb(env)
        names = list(values)
        wrong = []
        edge = first
        for index in range(count):
            name = names[index % len(names)]
            done = await bus.read(name, edge=edge)
            if done.rdata != values[name] or done.err != 0:
                wrong.append(f"{name} 0x{done.rdata:x} at edge {done.edge}")
            edge += 3
        return wrong

    for shift in range(3):
        for tap_name in ("SEED_LO", "MASK5", "ID"):
            base = await timing.align()
            task = cocotb.start_soon(apb_stream(base + 4 + shift, 400))
            await tap.reg_scan(REG[tap_name], issue=1)
            data, err = await tap.result()
            expected = values.get(tap_name, RESET_VALUE.get(tap_name))
            assert (data, err) == (expected, 0), f"TAP read of {tap_name} 0x{data:x} err {err}"
            wrong = await task
            assert not wrong, "APB reads beside the TAP: " + "; ".join(wrong[:4])


# -----------------------------------------------------------------------------
# Boot run
# -----------------------------------------------------------------------------
@lbist_test()
async def boot_run_refusals(env):
    """The boot run is busy from its first cycle: writes and START refused, ABORT taken."""
    dut = env.dut
    bus = TimedApb(env)
    await env.slice_reset()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.boot_en_i.value = 1
    await env.cycles(4)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    release = env.edge
    env.model.core_reset()

    # Setup phase in the first cycle after the reset ends
    first = await bus.write("MODE", lm.MODE_FUNCTIONAL, edge=release + 4)
    assert (first.edge, first.err) == (release + 4, 1), f"first MODE write of the boot run {first}"
    mode = await bus.read("MODE", edge=release + 7)
    assert mode.rdata == lm.MODE_LBIST, f"MODE {mode.rdata} in the boot run"
    status = await bus.read("STATUS", edge=release + 10)
    assert status.rdata & lm.STATUS_BUSY, f"STATUS 0x{status.rdata:x} in the boot run"

    for name, values in (await busy_values()).items():
        for value in values:
            await expect_refused(env, name, value, "in the boot run")
    assert await env.apb_write(REG["CMD"], lm.CMD_START) == 1, "START in the boot run accepted"
    values = await read_all(env, CONFIG_NAMES + ["MODE", "ERROR"])
    expected = {name: RESET_VALUE[name] for name in CONFIG_NAMES}
    expected.update(MODE=lm.MODE_LBIST, ERROR=lm.ERROR_NONE)
    assert values == expected, f"boot run registers changed: {values}"
    assert level(dut.lbist_done_o) == 0 and level(dut.lbist_pass_o) == 0
    await env.write("IRQ_ENABLE", lm.IRQ_DONE)

    # ABORT ends the boot run without a pass
    await env.write("CMD", lm.CMD_ABORT)
    await env.cycles(4)
    status = await env.read("STATUS")
    assert status & (lm.STATUS_DONE | lm.STATUS_ABORTED | lm.STATUS_BOOT_DONE) == (
        lm.STATUS_DONE | lm.STATUS_ABORTED | lm.STATUS_BOOT_DONE), f"STATUS 0x{status:x}"
    assert not status & (lm.STATUS_PASS | lm.STATUS_FAIL | lm.STATUS_BUSY)
    assert level(dut.lbist_done_o) == 1 and level(dut.lbist_pass_o) == 0
    assert level(dut.irq_o) == 1
    dut.boot_en_i.value = 0

    # A later passing run changes neither boot output
    await env.slice_reset()
    env.model.lfsr = None
    outcome = await env.run_and_check(RunConfig(seed=0xB007, patterns=2, shift_len=env.max_len),
                                      "run after the boot run")
    assert outcome.status & lm.STATUS_BOOT_DONE
    assert level(dut.lbist_done_o) == 1 and level(dut.lbist_pass_o) == 0, (
        "a later run changed lbist_done_o or lbist_pass_o")

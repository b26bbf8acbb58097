# =============================================================================
# test_lb_scan_unit.py
# Decompressor and compactor against the data path formulas
# =============================================================================
"""Expected values follow the logic test interface specification, section 4,
with the phase-shifter taps read from its section 9 table."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
NUM_CHAINS = 256
NUM_CHANNELS = 8
CHAINS_PER_CHANNEL = 32
WIDTH = 64
FULL = (1 << WIDTH) - 1
CHAIN_MASK = (1 << NUM_CHAINS) - 1

# Polynomials as coefficient bit vectors, x^64 included
LFSR_POLY = (1 << 64) | (1 << 61) | (1 << 34) | (1 << 9) | 1
MISR_POLY = (1 << 64) | (1 << 4) | (1 << 3) | (1 << 1) | 1

INJECT_POS = [4, 12, 20, 28, 36, 44, 52, 60]

FUNC, LBIST, COMP, BYPASS = 0, 1, 2, 3

PERIOD_NS = 10


# -----------------------------------------------------------------------------
# Phase-shifter table of the specification
# -----------------------------------------------------------------------------
def read_taps():
    root = Path(os.environ.get("BGW_ROOT", Path(__file__).resolve().parents[3]))
    text = (root / "doc" / "lbist" / "phase_shifter.rst").read_text()
    taps = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 6 and all(field.isdigit() for field in fields):
            taps[int(fields[0])] = [int(field) for field in fields[1:]]
    assert sorted(taps) == list(range(NUM_CHAINS)), "phase-shifter table incomplete"
    for chain, row in taps.items():
        assert len(set(row)) == 5 and max(row) < WIDTH, f"chain {chain}: bad taps {row}"
    return [taps[chain] for chain in range(NUM_CHAINS)]


TAPS = read_taps()
TAP_MASKS = [sum(1 << bit for bit in row) for row in TAPS]


# -----------------------------------------------------------------------------
# Data path formulas
# -----------------------------------------------------------------------------
def parity(value):
    return value.bit_count() & 1


def phase_shifter(lfsr):
    value = 0
    for chain, tap_mask in enumerate(TAP_MASKS):
        value |= parity(lfsr & tap_mask) << chain
    return value


def injection(tester_si):
    value = 0
    for channel, bit in enumerate(INJECT_POS):
        value |= ((tester_si >> channel) & 1) << bit
    return value


def lfsr_step(lfsr, tester_si=0):
    value = (lfsr << 1) & FULL
    if lfsr >> 63:
        value ^= LFSR_POLY & FULL
    return value ^ injection(tester_si)


def misr_input(chain_so, mask):
    masked = chain_so & ~mask & CHAIN_MASK
    value = 0
    for bit in range(WIDTH):
        value |= parity((masked >> (4 * bit)) & 0xF) << bit
    return value


def misr_step(misr, data):
    value = (misr << 1) & FULL
    if misr >> 63:
        value ^= MISR_POLY & FULL
    return value ^ data


def chain_inputs(mode, lfsr, chain_so, tester_si):
    if mode in (LBIST, COMP):
        return phase_shifter(lfsr)
    if mode == BYPASS:
        value = 0
        for channel in range(NUM_CHANNELS):
            base = channel * CHAINS_PER_CHANNEL
            value |= ((tester_si >> channel) & 1) << base
            for link in range(1, CHAINS_PER_CHANNEL):
                value |= ((chain_so >> (base + link - 1)) & 1) << (base + link)
        return value
    return 0


def channel_outputs(mode, chain_so, mask):
    value = 0
    for channel in range(NUM_CHANNELS):
        base = channel * CHAINS_PER_CHANNEL
        if mode == COMP:
            group = (chain_so & ~mask) >> base
            value |= parity(group & 0xFFFF_FFFF) << channel
        elif mode == BYPASS:
            value |= ((chain_so >> (base + CHAINS_PER_CHANNEL - 1)) & 1) << channel
    return value


# Carry-less arithmetic, the polynomial view of both registers
def poly_mod(value, poly):
    degree = poly.bit_length() - 1
    while value.bit_length() - 1 >= degree:
        value ^= poly << (value.bit_length() - 1 - degree)
    return value


def poly_mul(left, right):
    product = 0
    while right:
        if right & 1:
            product ^= left
        left <<= 1
        right >>= 1
    return product


def x_power(count, poly):
    result, base = 1, 2
    while count:
        if count & 1:
            result = poly_mod(poly_mul(result, base), poly)
        base = poly_mod(poly_mul(base, base), poly)
        count >>= 1
    return result


# -----------------------------------------------------------------------------
# Scan registers at one edge, section 4
# -----------------------------------------------------------------------------
class ScanModel:
    """Both registers reset to zero (section 3.2)."""

    def __init__(self):
        self.lfsr = 0
        self.misr = 0

    def reset(self):
        self.lfsr = 0
        self.misr = 0

    def edge(self, stim):
        mode = stim["mode"]
        if mode == LBIST:
            if stim["lfsr_load"]:
                self.lfsr = stim["seed"]
            elif stim["lfsr_shift"]:
                self.lfsr = lfsr_step(self.lfsr)
            if stim["misr_clear"]:
                self.misr = 0
            elif stim["misr_shift"]:
                self.misr = misr_step(self.misr, misr_input(stim["chain_so"], stim["mask"]))
        elif mode == COMP and stim["tester_se"]:
            if stim["tester_update"]:
                self.lfsr = 0
            else:
                self.lfsr = lfsr_step(self.lfsr, stim["tester_si"])


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
IDLE = {
    "mode": FUNC, "seed": 0, "mask": 0, "lfsr_load": 0, "lfsr_shift": 0, "misr_clear": 0,
    "misr_shift": 0, "tester_se": 0, "tester_update": 0, "tester_si": 0, "chain_so": 0,
}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = ScanModel()
        self.edges = 0
        self.errors = []

    async def start(self):
        self.drive(IDLE)
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.dut.scan_clk_i, PERIOD_NS, unit="ns").start())
        for _ in range(3):
            await RisingEdge(self.dut.scan_clk_i)
        await FallingEdge(self.dut.scan_clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()

    def drive(self, stim):
        dut = self.dut
        dut.mode_i.value = stim["mode"]
        dut.seed_i.value = stim["seed"]
        dut.mask_i.value = stim["mask"]
        dut.lfsr_load_i.value = stim["lfsr_load"]
        dut.lfsr_shift_i.value = stim["lfsr_shift"]
        dut.misr_clear_i.value = stim["misr_clear"]
        dut.misr_shift_i.value = stim["misr_shift"]
        dut.tester_se_i.value = stim["tester_se"]
        dut.tester_update_i.value = stim["tester_update"]
        dut.tester_si_i.value = stim["tester_si"]
        dut.chain_so_i.value = stim["chain_so"]

    def expect(self, name, seen, want):
        if seen != want and len(self.errors) < 20:
            self.errors.append(f"edge {self.edges}: {name} 0x{seen:x}, expected 0x{want:x}")

    def check_outputs(self, stim):
        """Compare the registers and the combinational outputs before the edge."""
        dut = self.dut
        model = self.model
        self.expect("misr_o", int(dut.misr_o.value), model.misr)
        self.expect("tester_so_o", int(dut.tester_so_o.value),
                    channel_outputs(stim["mode"], stim["chain_so"], stim["mask"]))
        self.expect("lfsr", int(dut.u_decomp.lfsr_q.value), model.lfsr)
        want = chain_inputs(stim["mode"], model.lfsr, stim["chain_so"], stim["tester_si"])
        self.expect("chain_si_o", int(dut.chain_si_o.value), want)

    async def cycle(self, stim):
        """Drive in the low phase, check, and take one scan clock edge."""
        self.drive(stim)
        await Timer(1, unit="ns")
        self.check_outputs(stim)
        await RisingEdge(self.dut.scan_clk_i)
        self.model.edge(stim)
        self.edges += 1
        await FallingEdge(self.dut.scan_clk_i)

    def lfsr_value(self):
        return int(self.dut.u_decomp.lfsr_q.value)

    def finish(self):
        assert not self.errors, "\n".join(self.errors)


def step(**fields):
    stim = dict(IDLE)
    stim.update(fields)
    return stim


# -----------------------------------------------------------------------------
# Random stimulus
# -----------------------------------------------------------------------------
def random_mask(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return 0
    if kind == 1:
        return rng.getrandbits(NUM_CHAINS)
    if kind == 2:
        return rng.getrandbits(NUM_CHAINS) & rng.getrandbits(NUM_CHAINS) & rng.getrandbits(
            NUM_CHAINS)
    return CHAIN_MASK ^ (1 << rng.randrange(NUM_CHAINS))


def random_stim(rng, mode, mask):
    """One edge's inputs. The sequencer's controls come only in LBIST mode and
    never load and shift, or clear and compact, at one edge."""
    stim = step(mode=mode, mask=mask, seed=rng.getrandbits(WIDTH),
                chain_so=rng.getrandbits(NUM_CHAINS), tester_si=rng.getrandbits(NUM_CHANNELS),
                tester_se=int(rng.random() < 0.7), tester_update=int(rng.random() < 0.1))
    if mode == LBIST:
        lfsr_op = rng.choices(["none", "load", "shift"], [3, 1, 6])[0]
        misr_op = rng.choices(["none", "clear", "shift"], [3, 1, 6])[0]
        stim["lfsr_load"] = int(lfsr_op == "load")
        stim["lfsr_shift"] = int(lfsr_op == "shift")
        stim["misr_clear"] = int(misr_op == "clear")
        stim["misr_shift"] = int(misr_op == "shift")
    return stim


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_state(dut):
    """Reset clears the LFSR and the MISR, and functional mode drives zero on
    both outputs."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    for _ in range(20):
        await bench.cycle(random_stim(rng, FUNC, random_mask(rng)))
    bench.finish()


@cocotb.test()
async def phase_shifter_taps(dut):
    """A seed of one set bit reaches exactly the chains whose row holds that bit."""
    bench = Bench(dut)
    await bench.start()
    for bit in range(WIDTH):
        await bench.cycle(step(mode=LBIST, seed=1 << bit, lfsr_load=1))
        want = sum(1 << chain for chain in range(NUM_CHAINS) if bit in TAPS[chain])
        seen = int(dut.chain_si_o.value)
        assert seen == want, f"bit {bit}: chain inputs 0x{seen:x}, expected 0x{want:x}"
    bench.finish()


@cocotb.test()
async def injector_positions(dut):
    """After a tester clear, one channel bit lands at its injector position."""
    bench = Bench(dut)
    await bench.start()
    for channel in range(NUM_CHANNELS):
        await bench.cycle(step(mode=COMP, tester_se=1, tester_update=1, tester_si=0xFF))
        assert bench.lfsr_value() == 0, "update edge left the LFSR nonzero"
        await bench.cycle(step(mode=COMP, tester_se=1, tester_si=1 << channel))
        seen = bench.lfsr_value()
        assert seen == 1 << INJECT_POS[channel], f"channel {channel}: LFSR 0x{seen:x}"
    bench.finish()


@cocotb.test()
async def lfsr_polynomial(dut):
    """n steps from a seed multiply it by x^n modulo the LFSR polynomial."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    for _ in range(6):
        seed = rng.getrandbits(WIDTH) | 1
        count = rng.randrange(1, 200)
        await bench.cycle(step(mode=LBIST, seed=seed, lfsr_load=1))
        for _ in range(count):
            await bench.cycle(step(mode=LBIST, lfsr_shift=1, tester_se=1,
                                   tester_si=rng.getrandbits(NUM_CHANNELS)))
        want = poly_mod(poly_mul(seed, x_power(count, LFSR_POLY)), LFSR_POLY)
        seen = bench.lfsr_value()
        assert seen == want, f"{count} steps from 0x{seed:x}: 0x{seen:x}, expected 0x{want:x}"
    bench.finish()


@cocotb.test()
async def misr_polynomial(dut):
    """The MISR holds the sum of its inputs, each times x to its age, modulo
    the MISR polynomial."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(29)
    for _ in range(4):
        mask = random_mask(rng)
        await bench.cycle(step(mode=LBIST, misr_clear=1))
        inputs = []
        for _ in range(rng.randrange(64, 160)):
            chain_so = rng.getrandbits(NUM_CHAINS)
            inputs.append(misr_input(chain_so, mask))
            await bench.cycle(step(mode=LBIST, misr_shift=1, mask=mask, chain_so=chain_so))
        want = 0
        for age, data in enumerate(reversed(inputs)):
            want ^= poly_mul(data, x_power(age, MISR_POLY))
        want = poly_mod(want, MISR_POLY)
        seen = int(dut.misr_o.value)
        assert seen == want, f"MISR 0x{seen:x}, expected 0x{want:x}"
    bench.finish()


@cocotb.test()
async def single_chain_paths(dut):
    """Each chain alone reaches its MISR bit and its channel, and its mask bit
    removes it from both."""
    bench = Bench(dut)
    await bench.start()
    for chain in range(NUM_CHAINS):
        for masked in (0, 1):
            mask = masked << chain
            await bench.cycle(step(mode=LBIST, misr_clear=1))
            await bench.cycle(step(mode=LBIST, misr_shift=1, chain_so=1 << chain, mask=mask))
            want = 0 if masked else 1 << (chain // 4)
            seen = int(dut.misr_o.value)
            assert seen == want, f"chain {chain} mask {masked}: MISR 0x{seen:x}"

            dut.mode_i.value = COMP
            await Timer(1, unit="ns")
            want = 0 if masked else 1 << (chain // CHAINS_PER_CHANNEL)
            seen = int(dut.tester_so_o.value)
            assert seen == want, f"chain {chain} mask {masked}: compressed channels 0x{seen:x}"

            dut.mode_i.value = BYPASS
            await Timer(1, unit="ns")
            last = chain % CHAINS_PER_CHANNEL == CHAINS_PER_CHANNEL - 1
            want = 1 << (chain // CHAINS_PER_CHANNEL) if last else 0
            seen = int(dut.tester_so_o.value)
            assert seen == want, f"chain {chain} mask {masked}: bypass channels 0x{seen:x}"
    bench.finish()


@cocotb.test()
async def random_modes(dut):
    """Random inputs over every mode, checked at every edge."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    await bench.cycle(step(mode=LBIST, seed=rng.getrandbits(WIDTH), lfsr_load=1, misr_clear=1))
    for _ in range(40):
        mode = rng.choice([FUNC, LBIST, LBIST, COMP, COMP, BYPASS])
        mask = random_mask(rng)
        for _ in range(rng.randrange(20, 120)):
            await bench.cycle(random_stim(rng, mode, mask))
    dut._log.info("%d edges checked", bench.edges)
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-run clears the LFSR and the MISR at once, and the first
    edge after it loads, clears and steps as usual."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(31)
    for round_index in range(4):
        mode = [LBIST, COMP, LBIST, BYPASS][round_index]
        await bench.cycle(step(mode=LBIST, seed=rng.getrandbits(WIDTH), lfsr_load=1))
        for _ in range(rng.randrange(5, 40)):
            await bench.cycle(random_stim(rng, mode, random_mask(rng)))
        assert bench.model.misr != 0 or mode != LBIST, "no MISR state before the reset"

        # reset in the high phase, released in a low phase
        await RisingEdge(dut.scan_clk_i)
        await Timer(PERIOD_NS // 4, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert int(dut.misr_o.value) == 0, "MISR not cleared by reset"
        assert bench.lfsr_value() == 0, "LFSR not cleared by reset"
        bench.model.reset()
        await FallingEdge(dut.scan_clk_i)
        await RisingEdge(dut.scan_clk_i)
        await FallingEdge(dut.scan_clk_i)
        dut.rst_ni.value = 1

        seed = rng.getrandbits(WIDTH)
        await bench.cycle(step(mode=LBIST, seed=seed, lfsr_load=1, misr_shift=1,
                               chain_so=rng.getrandbits(NUM_CHAINS)))
        for _ in range(10):
            await bench.cycle(random_stim(rng, LBIST, random_mask(rng)))
    bench.finish()

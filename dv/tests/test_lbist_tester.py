# =============================================================================
# test_lbist_tester.py
# Tester modes: mode changes, patterns, capture, bypass, resets
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from lbist_env import CLK_PERIOD_PS, lbist_test
from lbist_tester import TesterDriver
from model import lbist_encoder as enc
from model import lbist_model as lm
from model.lbist_model import (
    ALL_CHAINS, CHAINS_PER_CHANNEL, FAULT_BROKEN, FAULT_SLOW_FALL, FAULT_SLOW_RISE,
    FAULT_STUCK0, FAULT_STUCK1, NUM_CHANNELS, REG, Fault, TesterModel,
)

MODE_NAMES = {0: "functional", 1: "LBIST", 2: "compressed", 3: "bypass"}
TESTER_MODES = (lm.MODE_COMPRESSED, lm.MODE_BYPASS)
BURST_GAP = 1000


# -----------------------------------------------------------------------------
# Tester bench: driver, model and the pins they share
# -----------------------------------------------------------------------------
class TesterBench:
    """The tester driver beside the reference model of the tester modes.

    Every fall of ``tester_se_i`` in a tester mode starts a capture burst,
    so the bench models one wherever the driver lowers scan enable there.
    """

    def __init__(self, env, settle=4, capture=2, mask=0):
        self.env = env
        self.dut = env.dut
        self.driver = TesterDriver(env.dut, CLK_PERIOD_PS)
        self.driver.park()
        self.model = TesterModel(env.model.slice, lfsr=None, mask=mask)
        self.mode = lm.MODE_FUNCTIONAL
        self.settle = settle
        self.capture_count = capture
        self.mask = mask
        self.time = 0
        self.enable_high = False
        self.lengths = env.model.slice.lengths
        self.longest = max(self.lengths)

    # -------------------------------------------------------------------------
    # Configuration and mode changes
    # -------------------------------------------------------------------------
    async def configure(self, settle=None, capture=None, mask=None):
        """Clocking and mask through APB, while the tester clock is stopped."""
        if settle is not None:
            self.settle = settle
        if capture is not None:
            self.capture_count = capture
        if mask is not None:
            self.mask = mask
            self.model.mask = mask
        await self.env.write("CLOCKING", lm.clocking_word(1, self.capture_count, self.settle))
        for word in range(8):
            await self.env.write(lm.mask_register(word), (self.mask >> (32 * word)) & 0xFFFFFFFF)

    async def enter(self, mode):
        """Mode change through the TAP, with the tester pins parked."""
        await self.release()
        await self.env.cycles(12)
        err = await self.env.tap.write(REG["MODE"], mode)
        assert err == 0, f"TAP write of MODE {MODE_NAMES[mode]} refused"
        self.mode = mode
        await self.env.cycles(4)

    async def release(self):
        """Scan enable low, which in a tester mode is a capture window."""
        if self.enable_high and self.mode in TESTER_MODES:
            await self.capture()
        else:
            self.driver.park()
            self.enable_high = False

    # -------------------------------------------------------------------------
    # Shift and capture
    # -------------------------------------------------------------------------
    async def capture(self, extra_ps=0):
        await self.driver.capture(self.settle, self.capture_count, extra_ps)
        self.enable_high = False
        self.time += BURST_GAP
        self.model.capture_burst(self.capture_count, self.time)

    def model_pattern(self, channel_data, model=None):
        """Expected strobes of a compressed pattern, None where unknown.

        An LFSR of unknown value (after a core reset) shifts unknown bits in
        at the clearing edge.
        """
        model = model or self.model
        strobes = []
        for edge, channels in enumerate(channel_data, start=1):
            if model.lfsr is None:
                strobe = model.compressed_outputs()
                model.slice.shift(0, None, ALL_CHAINS)
                model.lfsr = 0 if edge == 1 else None
            else:
                strobe = model.compressed_edge(channels, update=(edge == 1))
            strobes.append(strobe)
        return strobes

    async def pattern(self, channel_data):
        """Apply a compressed pattern and return the (seen, expected) strobes."""
        expected = self.model_pattern(channel_data)
        seen = await self.driver.pattern(channel_data)
        self.enable_high = True
        return seen, expected

    async def bypass(self, words):
        expected = [self.model.bypass_edge(w) for w in words]
        seen = await self.driver.shift(words)
        self.enable_high = True
        return seen, expected

    # -------------------------------------------------------------------------
    # Slice contents
    # -------------------------------------------------------------------------
    async def chains(self):
        """Every chain of the slice model, cell ``j`` in bit ``j``."""
        contents = []
        for chain in range(lm.NUM_CHAINS):
            self.dut.probe_chain_i.value = chain
            await Timer(1, unit="ps")
            value = self.dut.probe_cells_o.value
            mask = (1 << self.lengths[chain]) - 1
            contents.append(value.to_unsigned() & mask if value.is_resolvable else None)
        return contents


def compare_strobes(seen, expected, what):
    """Strobes against the model, skipping those the model cannot know."""
    compared = 0
    for index, (got, want) in enumerate(zip(seen, expected, strict=True)):
        if want is None:
            continue
        assert got == want, (f"{what}: tester_so_o before shift edge {index + 1} is "
                             f"{got if isinstance(got, str) else f'0x{got:02x}'}, "
                             f"model 0x{want:02x}")
        compared += 1
    return compared


def contents_of(channel_data, lengths):
    """Chain contents that a compressed pattern loads, from the encoder's replay."""
    cells = enc.expand(channel_data, lengths)
    return [sum(bit << j for j, bit in enumerate(chain)) for chain in cells]


def check_loaded(contents, channel_data, care, lengths, what):
    wanted = contents_of(channel_data, lengths)
    for (chain, cell), value in care.items():
        got = contents[chain]
        assert got is not None and (got >> cell) & 1 == value, (
            f"{what}: care bit {value} at chain {chain} cell {cell} not loaded")
    for chain, (got, want) in enumerate(zip(contents, wanted)):
        assert got == want, (f"{what}: chain {chain} holds {got}, the pattern loads "
                             f"0x{want:x}")


def encoded_pattern(rng, lengths, share=0.6):
    """A random care-bit set and its channel data, with random fill.

    The slice's chains differ in length, so their cells crowd the last
    shift edges, and 80% of the injected variables encodes only about a
    third of the time there. 60% encodes nearly always; a set that does not
    is drawn again.
    """
    longest = max(lengths)
    for _ in range(4):
        care = enc.random_care(rng, lengths, enc.care_limit(longest, share))
        result = enc.encode(care, longest, fill=rng)
        if result.ok:
            return care, result.channel_data
    raise AssertionError(f"no encodable care-bit set in four draws at {share:.0%}")


async def scan_pulses(env, cycles):
    """Core and tester pulses of the scan clock over ``cycles`` core cycles."""
    dut = env.dut
    await FallingEdge(dut.clk_i)
    core = int(dut.core_pulses_o.value)
    tester = int(dut.tester_pulses_o.value)
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    return int(dut.core_pulses_o.value) - core, int(dut.tester_pulses_o.value) - tester


async def clocked_while_parked(bench, edges):
    """Scan pulses seen while ``test_clk_i`` runs with scan enable high."""
    dut = bench.dut
    core = int(dut.core_pulses_o.value)
    tester = int(dut.tester_pulses_o.value)
    for _ in range(edges):
        await bench.driver.cycle(0xA5, enable=1)
        assert int(dut.scan_en_o.value) == 0, "scan_en_o follows the tester outside its modes"
        assert int(dut.tester_so_o.value) == 0, "tester_so_o not zero outside the tester modes"
    bench.driver.park()
    return int(dut.core_pulses_o.value) - core, int(dut.tester_pulses_o.value) - tester


async def read_mode(env):
    return await env.read("MODE") & 0x3


# -----------------------------------------------------------------------------
# Mode changes
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def apb_write_of_tester_mode_refused(env):
    """An APB write of either tester mode completes with PSLVERR and changes nothing."""
    dut = env.dut
    for mode in TESTER_MODES:
        await env.write("MODE", mode, expect_err=1)
        assert await read_mode(env) == lm.MODE_FUNCTIONAL, "refused MODE write landed"
        assert int(dut.test_mode_o.value) == 0, "refused MODE write took the slice"
    core, tester = await scan_pulses(env, 40)
    assert core == 40 and tester == 0, f"functional clock lost: {core} core, {tester} tester pulses"

    # From LBIST mode as well
    await env.write("MODE", lm.MODE_LBIST)
    for mode in TESTER_MODES:
        await env.write("MODE", mode, expect_err=1)
        assert await read_mode(env) == lm.MODE_LBIST, "refused MODE write landed"


@lbist_test(test_clock=False)
async def tester_mode_entry_and_exit(env):
    """Into compressed, across to bypass and out through the TAP, with the slice held after."""
    dut = env.dut
    tap = await env.tap_init()
    bench = TesterBench(env)

    assert int(dut.test_mode_o.value) == 0
    await bench.enter(lm.MODE_COMPRESSED)
    assert int(dut.test_mode_o.value) == 1, "tester mode entered without taking the slice"
    assert await read_mode(env) == lm.MODE_COMPRESSED
    status = await tap.status()
    assert (status >> 8) & 0x3 == lm.MODE_COMPRESSED, f"TAP STATUS 0x{status:03x}"
    assert (status >> 6) & 1, f"TAP STATUS 0x{status:03x} lacks TEST_MODE"
    assert await env.read("STATUS") & lm.STATUS_TEST_MODE

    # Parked tester clock: no pulse of either source
    core, tester = await scan_pulses(env, 40)
    assert (core, tester) == (0, 0), f"scan clock ran while parked: {core} core, {tester} tester"

    # APB still refuses the other tester mode
    await env.write("MODE", lm.MODE_BYPASS, expect_err=1)
    assert await read_mode(env) == lm.MODE_COMPRESSED

    # Scan enable follows the pin combinationally
    dut.tester_se_i.value = 1
    await Timer(1, unit="ps")
    assert int(dut.scan_en_o.value) == 1, "scan_en_o does not follow tester_se_i"

    # Shift edges come from the tester clock
    rng = random.Random(11)
    data = [rng.getrandbits(8) for _ in range(enc.pattern_edges(bench.longest))]
    core = int(dut.core_pulses_o.value)
    tester = int(dut.tester_pulses_o.value)
    seen, expected = await bench.pattern(data)
    assert int(dut.tester_pulses_o.value) - tester == len(data), "shift edges lost"
    assert int(dut.core_pulses_o.value) == core, "core pulse while shifting"
    compare_strobes(seen, expected, "compressed after entry")

    # Capture burst: K pulses from edge a + G + 3, a the first core edge after the fall
    await env.edge_log_start()
    first = env.edge + 1
    await bench.capture()
    records = await env.edge_log_stop()
    pulses = [r.edge for r in records if r.pulse]
    wanted = [first + bench.settle + 3 + k for k in range(bench.capture_count)]
    assert pulses == wanted, f"capture pulses at edges {pulses}, expected {wanted}"
    assert all(r.scan_en == 0 for r in records), "scan_en_o high in the capture window"

    # Across to bypass keeps the tester clock
    await bench.enter(lm.MODE_BYPASS)
    assert await read_mode(env) == lm.MODE_BYPASS
    assert int(dut.test_mode_o.value) == 1
    words = [rng.getrandbits(8) for _ in range(24)]
    tester = int(dut.tester_pulses_o.value)
    seen, expected = await bench.bypass(words)
    assert int(dut.tester_pulses_o.value) - tester == len(words), "bypass shift edges lost"
    compare_strobes(seen, expected, "bypass after a change of tester mode")

    # Out to functional: the slice stays held with its clock stopped
    await bench.enter(lm.MODE_FUNCTIONAL)
    assert await read_mode(env) == lm.MODE_FUNCTIONAL
    assert int(dut.test_mode_o.value) == 1, "slice released without its reset"
    core, tester = await clocked_while_parked(bench, 12)
    assert (core, tester) == (0, 0), f"held slice clocked: {core} core, {tester} tester pulses"
    assert int(dut.scan_en_o.value) == 0, "scan_en_o high in functional mode"
    assert int(dut.tester_so_o.value) == 0, "tester_so_o not zero in functional mode"
    status = await tap.status()
    assert (status >> 8) & 0x3 == lm.MODE_FUNCTIONAL and (status >> 6) & 1, (
        f"TAP STATUS 0x{status:03x}")

    # Back into compressed, then out through APB, which may write functional or LBIST
    await bench.enter(lm.MODE_COMPRESSED)
    assert await read_mode(env) == lm.MODE_COMPRESSED
    await env.cycles(12)
    await env.write("MODE", lm.MODE_LBIST)
    bench.mode = lm.MODE_LBIST
    assert await read_mode(env) == lm.MODE_LBIST
    core, tester = await clocked_while_parked(bench, 12)
    assert (core, tester) == (0, 0), f"held slice clocked: {core} core, {tester} tester pulses"

    # The slice reset alone returns the functional clock
    await env.slice_reset()
    assert int(dut.test_mode_o.value) == 0, "test_mode_o high after the slice reset"
    core, tester = await scan_pulses(env, 40)
    assert core == 40 and tester == 0, f"functional clock: {core} core, {tester} tester pulses"


# -----------------------------------------------------------------------------
# Compressed patterns
# -----------------------------------------------------------------------------
async def compressed_run(env, bench, rng, patterns, what):
    """Encoded patterns with a capture after each, loads and unloads checked."""
    compared = 0
    for index in range(patterns):
        care, data = encoded_pattern(rng, bench.lengths)
        seen, expected = await bench.pattern(data)
        compared += compare_strobes(seen, expected, f"{what} pattern {index}")
        contents = await bench.chains()
        check_loaded(contents, data, care, bench.lengths, f"{what} pattern {index}")
        await bench.capture()

    # Last unload
    data = [rng.getrandbits(8) for _ in range(enc.pattern_edges(bench.longest))]
    seen, expected = await bench.pattern(data)
    compared += compare_strobes(seen, expected, f"{what} last unload")
    return compared


@lbist_test(test_clock=False)
async def compressed_encoded_patterns(env):
    """Encoded patterns load their care bits, and the unloads match the model."""
    await env.tap_init()
    bench = TesterBench(env)
    await bench.configure(settle=4, capture=2)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x7E57)
    compared = await compressed_run(env, bench, rng, 5, "compressed")
    assert compared >= 4 * enc.pattern_edges(bench.longest), f"only {compared} strobes compared"


@lbist_test(test_clock=False)
async def compressed_masked_x_chains(env):
    """Masked X chains under a drawn value and under x never reach tester_so_o."""
    await env.tap_init()
    bench = TesterBench(env)
    x_chains = (1 << 3) | (1 << 70) | (1 << 131) | (1 << 255)
    await bench.configure(settle=3, capture=1, mask=x_chains | (1 << 200))
    rng = random.Random(0x0BAD)
    for seed, literal in ((0x1357, False), (0, True)):
        await env.set_x_chains(x_chains, seed=seed or 1, literal=literal)
        await bench.enter(lm.MODE_COMPRESSED)
        label = "x" if literal else f"X seed 0x{seed:x}"
        compared = await compressed_run(env, bench, rng, 3, f"masked X chains ({label})")
        assert compared >= 3 * enc.pattern_edges(bench.longest), f"only {compared} strobes"
        await bench.enter(lm.MODE_FUNCTIONAL)


async def fault_run(env, faults, capture, seed):
    """Random patterns on a faulty slice, returning (faulty strobes, good strobes)."""
    bench = TesterBench(env)
    await bench.configure(settle=4, capture=capture)
    good = bench.model.slice.copy()
    await env.set_faults(faults)
    await bench.enter(lm.MODE_COMPRESSED)
    good_model = TesterModel(good, lfsr=None)

    rng = random.Random(seed)
    edges = enc.pattern_edges(bench.longest)
    faulty_strobes, good_strobes = [], []
    for index in range(6):
        data = [rng.getrandbits(8) for _ in range(edges)]
        seen, expected = await bench.pattern(data)
        compare_strobes(seen, expected, f"{faults[0]}, K = {capture}, pattern {index}")
        good_strobes += bench.model_pattern(data, good_model)
        faulty_strobes += expected
        if index < 5:
            await bench.capture()
            good_model.capture_burst(capture, bench.time)
    await bench.enter(lm.MODE_FUNCTIONAL)
    await env.set_faults([])
    await env.slice_reset()
    return faulty_strobes, good_strobes


def differs(faulty, good):
    return any(f is not None and g is not None and f != g for f, g in zip(faulty, good))


@lbist_test(test_clock=False)
async def stuck_at_faults_at_channels(env):
    """Stuck-at faults change the unloads as the faulty model predicts."""
    await env.tap_init()
    for number, (kind, cell) in enumerate(((FAULT_STUCK0, 412), (FAULT_STUCK1, 5071))):
        faulty, good = await fault_run(env, [Fault(kind, cell=cell)], 2, 0x5A + number)
        assert differs(faulty, good), f"{Fault(kind, cell=cell)} not seen at the channels"


@lbist_test(test_clock=False)
async def transition_faults_need_two_pulses(env):
    """Transition faults reach the channels with K = 2 and stay hidden with K = 1."""
    await env.tap_init()
    faults = [Fault(FAULT_SLOW_RISE, cell=c) for c in (17, 960, 3333)] + \
             [Fault(FAULT_SLOW_FALL, cell=c) for c in (250, 2048, 6000)]
    faulty, good = await fault_run(env, faults, 1, 0x77)
    assert not differs(faulty, good), "model sees a transition fault with K = 1"
    faulty, good = await fault_run(env, faults, 2, 0x77)
    assert differs(faulty, good), "transition faults not seen with K = 2"


# -----------------------------------------------------------------------------
# Bypass
# -----------------------------------------------------------------------------
def channel_lengths(lengths):
    return [sum(lengths[CHAINS_PER_CHANNEL * g:CHAINS_PER_CHANNEL * (g + 1)])
            for g in range(NUM_CHANNELS)]


def locate(lengths, channel, distance):
    """Chain and cell at ``distance`` cells from the channel's output."""
    last = CHAINS_PER_CHANNEL * (channel + 1) - 1
    for chain in range(last, last - CHAINS_PER_CHANNEL, -1):
        if distance < lengths[chain]:
            return chain, lengths[chain] - 1 - distance
        distance -= lengths[chain]
    raise AssertionError("distance beyond the channel")


@lbist_test(test_clock=False)
async def bypass_stream_and_broken_chain(env):
    """A stream passes every concatenated chain, and a broken chain is located."""
    await env.tap_init()
    bench = TesterBench(env)
    await bench.configure(settle=4, capture=2)
    await bench.enter(lm.MODE_BYPASS)
    totals = channel_lengths(bench.lengths)
    flush = max(totals) + 8
    rng = random.Random(0xB1)

    # Known stream through every channel
    stream = [rng.getrandbits(8) for _ in range(flush)]
    seen, expected = await bench.bypass(stream)
    compare_strobes(seen, expected, "bypass stream")
    for channel, total in enumerate(totals):
        for k in range(total, flush):
            got = (seen[k] >> channel) & 1
            assert got == (stream[k - total] >> channel) & 1, (
                f"channel {channel}: strobe {k} is not the stream bit shifted "
                f"in {total} edges before")

    # Ones everywhere, then a chain breaks
    ones = await bench.bypass([0xFF] * flush)
    compare_strobes(*ones, "bypass flush of ones")
    broken_chain, broken_cell = 141, 9
    await env.set_faults([Fault(FAULT_BROKEN, chain=broken_chain, position=broken_cell)])
    stream = [rng.getrandbits(8) for _ in range(flush)]
    seen, expected = await bench.bypass(stream)
    compare_strobes(seen, expected, "bypass with a broken chain")

    # Diagnosis from the strobes: the broken channel shows D ones, then zeros
    suspects = []
    for channel, total in enumerate(totals):
        tail = [(seen[k] >> channel) & 1 for k in range(total, flush)]
        if tail != [(stream[k - total] >> channel) & 1 for k in range(total, flush)]:
            suspects.append(channel)
    assert suspects == [broken_chain // CHAINS_PER_CHANNEL], f"suspect channels {suspects}"
    channel = suspects[0]
    bits = [(s >> channel) & 1 for s in seen]
    distance = bits.index(0) if 0 in bits else len(bits)
    assert not any(bits[distance:]), f"channel {channel}: ones after the break"
    found = locate(bench.lengths, channel, distance - 1)
    assert found == (broken_chain, broken_cell), f"break found at {found}"

    # Capture and unload still match the model
    await bench.capture()
    unload = await bench.bypass([rng.getrandbits(8) for _ in range(flush)])
    compare_strobes(*unload, "bypass unload after capture")
    await env.set_faults([])


# -----------------------------------------------------------------------------
# Resets in a tester mode
# -----------------------------------------------------------------------------
async def shift_forever(bench, rng):
    while not bench.driver.stop:
        await bench.driver.cycle(rng.getrandbits(8), enable=1)


async def core_reset_in_shift(env, bench, high_phase):
    """Core reset asserted while the tester shifts, in the clock's high or low phase."""
    dut = env.dut
    rng = random.Random(5 + high_phase)
    bench.driver.stop = False
    shifter = cocotb.start_soon(shift_forever(bench, rng))
    for _ in range(17):
        await RisingEdge(dut.test_clk_i)
    await Timer(2500 if high_phase else 7300, unit="ps")
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.test_mode_o.value) == 1, "core reset released the slice"
    assert int(dut.scan_en_o.value) == 0, "scan_en_o high in the core reset"
    assert int(dut.tester_so_o.value) == 0, "tester_so_o not zero in the core reset"
    assert int(dut.apb_pready.value) == 0, "pready_o high in the core reset"
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    env.model.core_reset()
    bench.model.lfsr = None

    # Access in the first cycle after the reset, tester clock still running
    assert await read_mode(env) == lm.MODE_FUNCTIONAL, "MODE not reset"
    status = await env.read("STATUS")
    assert status & lm.STATUS_TEST_MODE, f"STATUS 0x{status:x}: slice released"
    core = int(dut.core_pulses_o.value)
    tester = int(dut.tester_pulses_o.value)
    await ClockCycles(dut.clk_i, 60)
    assert int(dut.core_pulses_o.value) == core and int(dut.tester_pulses_o.value) == tester, \
        "scan clock pulsed after the core reset with the slice held"
    assert int(dut.scan_clk_o.value) == 0 and int(dut.scan_en_o.value) == 0
    bench.driver.stop = True
    await shifter
    bench.driver.park()
    bench.enable_high = False
    bench.mode = lm.MODE_FUNCTIONAL


@lbist_test(test_clock=False)
async def core_reset_in_mid_shift(env):
    """A core reset in mid-shift cuts no pulse and keeps the slice held until its reset."""
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    for high_phase in (True, False):
        await bench.enter(lm.MODE_COMPRESSED)
        await core_reset_in_shift(env, bench, high_phase)
        assert int(dut.test_mode_o.value) == 1

        # The TAP's mode write after the reset still works, then the slice reset frees it
        await bench.enter(lm.MODE_COMPRESSED)
        assert await read_mode(env) == lm.MODE_COMPRESSED
        await bench.enter(lm.MODE_FUNCTIONAL)
        await env.slice_reset()
        assert int(dut.test_mode_o.value) == 0, "slice reset did not release the slice"
        core, tester = await scan_pulses(env, 30)
        assert core == 30 and tester == 0, f"functional clock: {core} core, {tester} tester"

    # The tester modes work again: fresh model state after the slice reset
    bench = TesterBench(env)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0xC0)
    await compressed_run(env, bench, rng, 2, "after the core reset")


@lbist_test(test_clock=False)
async def tap_reset_in_tester_mode(env):
    """A TAP reset alone in mid-shift leaves the tester mode running."""
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    await bench.configure(settle=5, capture=3)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x7A9)

    care, data = encoded_pattern(rng, bench.lengths)
    reset = cocotb.start_soon(env.tap.trst(cycles=4))
    seen, expected = await bench.pattern(data)
    await reset
    compare_strobes(seen, expected, "pattern across the TAP reset")
    check_loaded(await bench.chains(), data, care, bench.lengths, "pattern across the TAP reset")
    assert int(dut.test_mode_o.value) == 1

    # First TAP access after the reset
    value, err = await env.tap.read(REG["MODE"])
    assert err == 0 and value & 0x3 == lm.MODE_COMPRESSED, f"MODE {value} err {err}"
    await bench.capture()
    await compressed_run(env, bench, rng, 2, "after the TAP reset")


@lbist_test(test_clock=False)
async def slice_reset_in_tester_mode(env):
    """A slice reset ends a tester mode, and a tester mode written during it stays functional."""
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    await bench.enter(lm.MODE_BYPASS)
    rng = random.Random(0x51)
    await bench.bypass([rng.getrandbits(8) for _ in range(20)])
    bench.driver.park()
    bench.enable_high = False

    # Slice reset alone, tester clock parked
    await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 0
    await ClockCycles(dut.clk_i, 8)
    assert int(dut.test_mode_o.value) == 0, "test_mode_o high in the slice reset"
    assert await read_mode(env) == lm.MODE_FUNCTIONAL, "tester mode kept in the slice reset"

    # A tester mode written while the slice is in reset completes and stays functional
    for mode in TESTER_MODES:
        err = await env.tap.write(REG["MODE"], mode)
        assert err == 0, f"TAP write of MODE {MODE_NAMES[mode]} in the slice reset refused"
        assert await read_mode(env) == lm.MODE_FUNCTIONAL, "tester mode landed in the slice reset"
        assert int(dut.test_mode_o.value) == 0

    await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 1
    env.model.slice_reset()
    core, tester = await scan_pulses(env, 30)
    assert core == 30 and tester == 0, f"functional clock: {core} core, {tester} tester pulses"

    # The tester mode can be entered again
    bench = TesterBench(env)
    await bench.enter(lm.MODE_COMPRESSED)
    assert int(dut.test_mode_o.value) == 1
    await compressed_run(env, bench, rng, 1, "after the slice reset")

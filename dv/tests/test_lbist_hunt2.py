# =============================================================================
# test_lbist_hunt2.py
# Logic test corners of the tester modes and datapaths
# =============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from lbist_env import CLK_PERIOD_PS, RunConfig, lbist_test
from model import lbist_encoder as enc
from model import lbist_model as lm
from model.lbist_model import ALL_CHAINS, CHAINS_PER_CHANNEL, NUM_CHANNELS, REG
from test_lbist_ctl import TapTiming, TimedApb, irq_done_pending, tap_enable_edge
from test_lbist_ctl_reset import CORE_RESET_EDGES
from test_lbist_tester import TesterBench, compare_strobes, encoded_pattern, scan_pulses

MAX_CAPTURE = 4
MIN_SETTLE = 2
BURST_GAP = 1000


# -----------------------------------------------------------------------------
# Burst arithmetic of the tester protocol
# -----------------------------------------------------------------------------
def burst_capture(capture):
    """Pulses of a tester burst: a K of 0 gives one, a K above 4 gives four."""
    return 1 if capture == 0 else min(capture, MAX_CAPTURE)


def burst_settle(settle):
    return max(settle, MIN_SETTLE)


def burst_edges(first, settle, capture):
    """Edges of the burst's pulses, ``first`` the first core edge after the fall."""
    start = first + burst_settle(settle) + 3
    return [start + k for k in range(burst_capture(capture))]


def window_ps(settle, capture):
    """The protocol's shortest capture window, in picoseconds."""
    cycles = burst_settle(settle) + burst_capture(capture) + 10
    return math.ceil(cycles * CLK_PERIOD_PS)


def pulse_edges(records):
    return [record.edge for record in records if record.pulse]


# -----------------------------------------------------------------------------
# Bench steps
# -----------------------------------------------------------------------------
async def lower_enable(env, bench, update=0):
    """Scan enable falls just after a core falling edge; returns the first edge after it."""
    await FallingEdge(env.dut.clk_i)
    bench.driver.enable.value = 0
    bench.driver.update.value = update
    return env.edge + 1


async def lower_before(env, bench, edge):
    """Scan enable falls in the cycle that ends at ``edge``; returns ``edge``."""
    while env.edge < edge - 1:
        await FallingEdge(env.dut.clk_i)
    bench.driver.enable.value = 0
    return env.edge + 1


def model_burst(bench, pulses):
    bench.enable_high = False
    bench.time += BURST_GAP
    bench.model.capture_burst(pulses, bench.time)


async def logged_burst(env, bench, settle, capture, update=0):
    """A capture window of the protocol's minimum length; returns (first edge, pulse edges)."""
    await env.edge_log_start()
    first = await lower_enable(env, bench, update)
    await Timer(window_ps(settle, capture), unit="ps")
    bench.driver.update.value = 0
    records = await env.edge_log_stop()
    return first, [edge for edge in pulse_edges(records) if edge >= first]


async def check_cells(bench, what):
    """Every chain of the slice model against the reference model, unknown cells skipped."""
    contents = await bench.chains()
    wrong = []
    for chain, got in enumerate(contents):
        want = bench.model.slice.chain_value(chain)
        if want is None:
            continue
        if got != want:
            wrong.append(chain)
    assert not wrong, (f"{what}: chains {wrong[:8]} differ from the model "
                       f"(chain {wrong[0]} holds {contents[wrong[0]]}, "
                       f"model {bench.model.slice.chain_value(wrong[0])})")


async def random_pattern(bench, rng, what, update=True, edges=None):
    """Random channel data through the decompressor, strobes against the model."""
    edges = edges or enc.pattern_edges(bench.longest)
    data = [rng.getrandbits(8) for _ in range(edges)]
    if update:
        seen, expected = await bench.pattern(data)
    else:
        expected = [bench.model.compressed_edge(word) for word in data]
        seen = await bench.driver.shift(data)
        bench.enable_high = True
    return compare_strobes(seen, expected, what)


async def read_misr(env):
    return await env.read64("MISR_LO", "MISR_HI")


def check_chain_inputs(dut, lfsr, what):
    """chain_si_o against the phase shifter of the model's LFSR state."""
    if lfsr is None:
        return
    value = dut.chain_si_o.value
    assert value.is_resolvable, f"{what}: chain_si_o unknown"
    want = lm.phase_shifter().inputs(lfsr)
    assert value.to_unsigned() == want, (
        f"{what}: chain_si_o 0x{value.to_unsigned():064x}, phase shifter of the model's LFSR "
        f"0x{want:064x}")


async def tap_session(env):
    """TAP, tester bench and the TAP's edge timing, with the natural write latency."""
    tap = await env.tap_init()
    bench = TesterBench(env)
    timing = TapTiming(env)
    await timing.learn_grid()
    await irq_done_pending(env)
    base, performed, err, _, _ = await tap_enable_edge(env, timing)
    assert err == 0
    return tap, bench, timing, performed - base


# -----------------------------------------------------------------------------
# Tester mode entry: last functional pulse and test_mode_o
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def tester_entry_edges(env):
    """A TAP write of compressed mode at w: functional pulses up to w+1, test_mode_o after w+1."""
    tap, bench, timing, natural = await tap_session(env)

    await env.edge_log_start()
    base = await timing.align()
    await tap.reg_scan(REG["MODE"], lm.MODE_COMPRESSED, write=1, issue=1)
    _, err = await tap.result()
    assert err == 0, "TAP write of compressed mode refused"
    await env.cycles(8)
    records = await env.edge_log_stop()
    bench.mode = lm.MODE_COMPRESSED
    written = base + natural

    edges = {record.edge: record for record in records}
    span = range(written - 6, written + 8)
    late = [edge for edge in span if edge > written + 1 and edges[edge].pulse]
    missing = [edge for edge in span if edge <= written + 1 and not edges[edge].pulse]
    assert not late and not missing, (
        f"MODE written at {written}: pulses missing at {missing}, pulses after w+1 at {late}")
    held = [(edge, edges[edge].test_mode) for edge in span]
    wrong = [(edge, mode) for edge, mode in held if mode != int(edge >= written + 2)]
    assert not wrong, f"test_mode_o held at edges {wrong}, expected high from edge {written + 2}"

    # The tester clock then drives the chains
    rng = random.Random(0xE1)
    assert await random_pattern(bench, rng, "pattern after entry") > 0


# -----------------------------------------------------------------------------
# Capture bursts: clamped K and G, both tester modes
# -----------------------------------------------------------------------------
BURST_CASES = [
    (lm.MODE_COMPRESSED, 0, 0),
    (lm.MODE_COMPRESSED, 5, 1),
    (lm.MODE_COMPRESSED, 7, 15),
    (lm.MODE_COMPRESSED, 1, 2),
    (lm.MODE_BYPASS, 0, 15),
    (lm.MODE_BYPASS, 6, 0),
    (lm.MODE_BYPASS, 4, 3),
]


@lbist_test(test_clock=False)
async def capture_clamps(env):
    """K of 0 gives one pulse, K above 4 gives four, G below 2 acts as 2, in both modes."""
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0xC1A)
    mode = None
    for case_mode, capture, settle in BURST_CASES:
        await bench.configure(settle=settle, capture=capture)
        if case_mode != mode:
            await bench.enter(case_mode)
            mode = case_mode
        label = f"mode {case_mode}, K {capture}, G {settle}"
        if case_mode == lm.MODE_COMPRESSED:
            await random_pattern(bench, rng, f"{label} load")
        else:
            words = [rng.getrandbits(8) for _ in range(40)]
            compare_strobes(*(await bench.bypass(words)), f"{label} load")
        await check_cells(bench, f"{label} before capture")

        first, pulses = await logged_burst(env, bench, settle, capture)
        wanted = burst_edges(first, settle, capture)
        assert pulses == wanted, f"{label}: pulses at {pulses}, expected {wanted}"
        model_burst(bench, len(wanted))
        await check_cells(bench, f"{label} after capture")
        bench.driver.park()

    # Unload of the last burst
    words = [rng.getrandbits(8) for _ in range(40)]
    compare_strobes(*(await bench.bypass(words)), "unload after the clamped bursts")


# -----------------------------------------------------------------------------
# Bursts back to back at the shortest window
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def bursts_back_to_back(env):
    """Minimum windows with one shift edge between them: every burst keeps its edges."""
    await env.tap_init()
    bench = TesterBench(env)
    settle, capture = 2, 3
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0xB2B)
    await random_pattern(bench, rng, "first load")
    for burst in range(4):
        first, pulses = await logged_burst(env, bench, settle, capture)
        wanted = burst_edges(first, settle, capture)
        assert pulses == wanted, f"burst {burst}: pulses at {pulses}, expected {wanted}"
        model_burst(bench, len(wanted))
        await check_cells(bench, f"burst {burst}")
        await random_pattern(bench, rng, f"single edge after burst {burst}", update=False,
                             edges=1)
    await bench.capture()
    await random_pattern(bench, rng, "last unload")


# -----------------------------------------------------------------------------
# Leaving a tester mode in mid-burst
# -----------------------------------------------------------------------------
EXIT_CASES = [
    # (settle, capture, edge of the exit write after the first edge, name)
    (2, 4, 6, "between the pulses"),
    (8, 2, 5, "in the settle cycles"),
    (2, 4, 4, "one edge before the first pulse"),
    (3, 4, 9, "at the last pulse"),
]


@lbist_test(test_clock=False)
async def exit_in_burst(env):
    """An APB exit at w ends the burst with no pulse after w+1 and holds the slice."""
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0xE817)
    bus = TimedApb(env)
    for settle, capture, offset, name in EXIT_CASES:
        await bench.configure(settle=settle, capture=capture)
        await bench.enter(lm.MODE_COMPRESSED)
        await random_pattern(bench, rng, f"load before an exit {name}")
        await check_cells(bench, f"exit {name}, before")

        await env.edge_log_start()
        first = await lower_enable(env, bench)
        done = await bus.write("MODE", lm.MODE_LBIST, edge=first + offset)
        assert done.err == 0, "APB write of LBIST mode refused in a tester mode"
        await env.cycles(settle + capture + 20)
        records = await env.edge_log_stop()
        bench.mode = lm.MODE_LBIST
        bench.enable_high = False

        written = done.edge
        records = [record for record in records if record.edge >= first]
        pulses = pulse_edges(records)
        wanted = [edge for edge in burst_edges(first, settle, capture) if edge <= written + 1]
        assert pulses == wanted, (
            f"exit {name} at {written} (fall before {first}): pulses at {pulses}, "
            f"expected {wanted}")
        assert all(r.test_mode == 1 for r in records), f"exit {name}: slice released"
        assert all(r.scan_en == 0 for r in records), f"exit {name}: scan_en_o high"
        model_burst(bench, len(wanted))
        await check_cells(bench, f"exit {name}, after")

        # Held: no pulse from either source
        core, tester = await scan_pulses(env, 30)
        assert (core, tester) == (0, 0), f"exit {name}: held slice clocked {core}, {tester}"


# -----------------------------------------------------------------------------
# Change between the tester modes in mid-burst
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def mode_change_in_burst(env):
    """A TAP change from compressed to bypass during a burst keeps its pulses and the tester clock."""
    tap, bench, timing, natural = await tap_session(env)

    settle, capture = 15, 4
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x3C)
    await random_pattern(bench, rng, "load before the change")

    # Scan enable falls 12 cycles before the TAP's write is performed
    await env.edge_log_start()
    base = await timing.align()
    written = base + natural
    fall = cocotb.start_soon(lower_before(env, bench, written - 12))
    await tap.reg_scan(REG["MODE"], lm.MODE_BYPASS, write=1, issue=1)
    _, err = await tap.result()
    first = await fall
    assert err == 0, "TAP change to bypass refused"
    await env.cycles(4)
    records = await env.edge_log_stop()
    bench.mode = lm.MODE_BYPASS

    pulses = [edge for edge in pulse_edges(records) if edge >= first]
    wanted = burst_edges(first, settle, capture)
    assert pulses == wanted, (
        f"change performed near edge {written}, fall before {first}: pulses at {pulses}, "
        f"expected {wanted}")
    model_burst(bench, len(wanted))
    await check_cells(bench, "after a burst across the change")

    words = [rng.getrandbits(8) for _ in range(48)]
    tester = int(env.dut.tester_pulses_o.value)
    compare_strobes(*(await bench.bypass(words)), "bypass after the change")
    assert int(env.dut.tester_pulses_o.value) - tester == len(words), "tester clock lost"


# -----------------------------------------------------------------------------
# LFSR across bypass, update edges and a capture window with update high
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def lfsr_holds_and_clears(env):
    """The LFSR holds in bypass and with scan enable low, and clears at any update edge."""
    await env.tap_init()
    bench = TesterBench(env)
    await bench.configure(settle=3, capture=2)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x1F5)
    edges = enc.pattern_edges(bench.longest)

    # Part of a pattern, then bypass shifts with update high on every edge
    await random_pattern(bench, rng, "partial pattern", edges=edges // 2)
    await bench.enter(lm.MODE_BYPASS)
    words = [rng.getrandbits(8) for _ in range(30)]
    expected = [bench.model.bypass_edge(word) for word in words]
    seen = []
    for word in words:
        seen.append(await bench.driver.cycle(word, enable=1, update=1))
    bench.enable_high = True
    compare_strobes(seen, expected, "bypass with update high")

    # Back in compressed mode the pattern goes on from the held state
    await bench.enter(lm.MODE_COMPRESSED)
    await random_pattern(bench, rng, "pattern resumed after bypass", update=False,
                         edges=edges)
    await check_cells(bench, "resumed pattern")

    # Update on an edge in mid-pattern clears the LFSR there
    data = [rng.getrandbits(8) for _ in range(edges)]
    clear_at = edges // 3
    expected = []
    seen = []
    for index, word in enumerate(data):
        update = int(index == clear_at)
        expected.append(bench.model.compressed_edge(word, update=bool(update)))
        seen.append(await bench.driver.cycle(word, enable=1, update=update))
    bench.enable_high = True
    compare_strobes(seen, expected, "update in mid-pattern")
    await check_cells(bench, "update in mid-pattern")

    # Update high through a capture window: the burst only, the LFSR holds
    first, pulses = await logged_burst(env, bench, 3, 2, update=1)
    assert pulses == burst_edges(first, 3, 2), f"pulses {pulses}"
    model_burst(bench, 2)
    await check_cells(bench, "capture with update high")
    await random_pattern(bench, rng, "pattern after the update window", update=False)
    await check_cells(bench, "pattern after the update window")


# -----------------------------------------------------------------------------
# Masks and X chains at the channels
# -----------------------------------------------------------------------------
def strobe_bits(strobe):
    """Channel bits of a strobe, None for an unknown bit."""
    if isinstance(strobe, int):
        return [(strobe >> g) & 1 for g in range(NUM_CHANNELS)]
    text = strobe[-NUM_CHANNELS:]
    return [int(text[NUM_CHANNELS - 1 - g]) if text[NUM_CHANNELS - 1 - g] in "01" else None
            for g in range(NUM_CHANNELS)]


def channel_expect(model, bypass):
    """Expected channel bits, None where an unknown chain output reaches the channel."""
    outputs, unknown = model.slice.outputs()
    bits = []
    for channel in range(NUM_CHANNELS):
        first = CHAINS_PER_CHANNEL * channel
        group = ((1 << CHAINS_PER_CHANNEL) - 1) << first
        if bypass:
            tail = first + CHAINS_PER_CHANNEL - 1
            bits.append(None if (unknown >> tail) & 1 else (outputs >> tail) & 1)
        else:
            kept = ~model.mask & group
            if unknown & kept:
                bits.append(None)
            else:
                bits.append(lm.parity(outputs & kept))
    return bits


async def channel_shift(bench, words, bypass, counts=None):
    """Shift edges with per-channel checks; returns the number of bits compared.

    ``counts`` collects the bits compared on each channel.
    """
    compared = 0
    for index, word in enumerate(words):
        want = channel_expect(bench.model, bypass)
        if bypass:
            bench.model.bypass_edge(word)
        elif bench.model.lfsr is None:
            bench.model.slice.shift(0, None, ALL_CHAINS)
            bench.model.lfsr = 0 if index == 0 else None
        else:
            bench.model.compressed_edge(word, update=(index == 0))
        update = int(index == 0 and not bypass)
        got = strobe_bits(await bench.driver.cycle(word, enable=1, update=update))
        for channel in range(NUM_CHANNELS):
            if want[channel] is None:
                continue
            assert got[channel] == want[channel], (
                f"{'bypass' if bypass else 'compressed'} edge {index + 1}: channel {channel} "
                f"strobed {got[channel]}, model {want[channel]}")
            compared += 1
            if counts is not None:
                counts[channel] += 1
    bench.enable_high = True
    return compared


@lbist_test(test_clock=False)
async def x_chains_per_channel(env):
    """An unmasked X chain spoils only its own channel, masked ones none; bypass ignores the mask.

    The design runs in two states here, so the X chains capture values drawn
    from the X seed, which the model treats as unknown.
    """
    await env.tap_init()
    bench = TesterBench(env)
    x_chains = (1 << 40) | (1 << 45) | (1 << 200)
    mask = (1 << 40) | (1 << 45)
    await bench.configure(settle=2, capture=1, mask=mask)
    await env.set_x_chains(x_chains, seed=0x2468)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x8C)
    edges = enc.pattern_edges(bench.longest)
    counts = [0] * NUM_CHANNELS
    for _ in range(3):
        words = [rng.getrandbits(8) for _ in range(edges)]
        await channel_shift(bench, words, False, counts)
        await bench.capture()
    # Channel 1 is compared like a channel without X chains, channel 6 far less
    clean = min(counts[g] for g in (0, 2, 3, 4, 5, 7))
    assert clean >= 2 * edges and counts[1] >= clean, f"bits compared on each channel {counts}"
    assert counts[6] < clean, f"channel 6 never carried its unmasked X chain: {counts}"

    # Every chain masked: compressed channels read zero whatever the chains hold
    await bench.configure(mask=ALL_CHAINS)
    words = [rng.getrandbits(8) for _ in range(edges)]
    expected = [bench.model.compressed_edge(word, update=(index == 0))
                for index, word in enumerate(words)]
    seen = await bench.driver.pattern(words)
    bench.enable_high = True
    compare_strobes(seen, expected, "every chain masked")
    assert all(value == 0 for value in seen), f"masked channels strobed {seen[:6]}"

    # Bypass shows the masked chains' outputs, X chains included
    await bench.enter(lm.MODE_BYPASS)
    await env.set_x_chains(0)
    flush = max(sum(bench.lengths[CHAINS_PER_CHANNEL * g:CHAINS_PER_CHANNEL * (g + 1)])
                for g in range(NUM_CHANNELS)) + 8
    words = [rng.getrandbits(8) for _ in range(flush)]
    compared = await channel_shift(bench, words, True)
    assert compared >= NUM_CHANNELS * flush // 2, f"only {compared} bypass bits compared"


# -----------------------------------------------------------------------------
# MISR and LFSR of LBIST around the tester modes
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def lbist_around_tester_modes(env):
    """MISR holds through the tester modes; the next run loads SEED and keeps the tester's LFSR."""
    tap = await env.tap_init()
    max_len = env.max_len
    config = RunConfig(seed=0x0123_4567_89AB_CDEF, patterns=3, shift_len=max_len,
                       capture=2, settle=3)
    outcome = await env.run_and_check(config, "run before the tester modes")
    signature = outcome.signature

    # Tester modes with patterns, captures and bypass shifts
    bench = TesterBench(env)
    bench.model.lfsr = env.model.lfsr
    await bench.configure(settle=3, capture=2)
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0x5EED)
    for index in range(2):
        care, data = encoded_pattern(rng, bench.lengths)
        compare_strobes(*(await bench.pattern(data)), f"tester pattern {index}")
        await bench.capture()
    err = await tap.write(REG["CMD"], lm.CMD_START)
    assert err == 1, "START accepted in compressed mode"
    assert await env.read("ERROR") == lm.ERROR_MODE
    await bench.enter(lm.MODE_BYPASS)
    compare_strobes(*(await bench.bypass([rng.getrandbits(8) for _ in range(20)])), "bypass")
    await bench.enter(lm.MODE_COMPRESSED)
    await random_pattern(bench, rng, "partial pattern", edges=13)
    assert await read_misr(env) == signature, "MISR changed in the tester modes"

    # Leave through APB with scan enable low, then a run whose shift leaves long chains
    # holding the init bit of the tester's LFSR
    await bench.release()
    await env.cycles(12)
    await env.write("MODE", lm.MODE_LBIST)
    await env.cycles(8)
    env.model.lfsr = bench.model.lfsr
    short = RunConfig(seed=0xFEDC_BA98_7654_3211, patterns=2, shift_len=max_len - 9,
                      capture=3, settle=2)
    await env.run_and_check(short, "run after the tester modes")


# -----------------------------------------------------------------------------
# Core and slice resets in mid-burst
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def core_reset_in_burst(env):
    """A core reset in a burst cuts no pulse, stops the rest and clears the LFSR to zero.

    The reset falls once in the low phase after the burst's first pulse and
    once in that pulse's high phase. It takes effect at the second core edge
    after the fall, whose pulse is still given, and stops the fourth pulse.
    """
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    settle, capture = 2, 4
    rng = random.Random(0xC0BE)
    for high_phase in (False, True):
        phase = "high" if high_phase else "low"
        await bench.configure(settle=settle, capture=capture)
        await bench.enter(lm.MODE_COMPRESSED)
        await random_pattern(bench, rng, f"load before the reset ({phase} phase)")

        await env.edge_log_start()
        first = await lower_enable(env, bench)
        wanted = burst_edges(first, settle, capture)
        if high_phase:
            while env.edge < wanted[0] - 1:
                await FallingEdge(dut.clk_i)
            await RisingEdge(dut.clk_i)
        else:
            while env.edge < wanted[0]:
                await FallingEdge(dut.clk_i)
        await Timer(CLK_PERIOD_PS // 4, unit="ps")
        dut.rst_ni.value = 0
        reset_edge = env.edge
        await ClockCycles(dut.clk_i, 4)
        await Timer(100, unit="ps")
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        env.model.core_reset()
        await env.cycles(20)
        records = await env.edge_log_stop()
        pulses = [edge for edge in pulse_edges(records) if edge >= first]
        assert reset_edge == wanted[0]
        given = [edge for edge in wanted if edge <= reset_edge + CORE_RESET_EDGES]
        assert len(given) == 3 and pulses == given, (
            f"reset in the {phase} phase after edge {reset_edge}: pulses at {pulses} of {wanted}")
        assert all(r.test_mode == 1 for r in records), "core reset released the slice"
        model_burst(bench, len(pulses))
        await check_cells(bench, f"after the core reset ({phase} phase)")
        assert await env.read("MODE") == lm.MODE_FUNCTIONAL
        assert await read_misr(env) == 0, "MISR not zero after the core reset"
        env.check_clock_monitor()

        # The LFSR left the reset at zero, so the first update edge shifts in zeros
        bench.model.lfsr = 0
        bench.mode = lm.MODE_FUNCTIONAL
        await bench.configure(settle=settle, capture=capture)
        await bench.enter(lm.MODE_COMPRESSED)
        await random_pattern(bench, rng, f"pattern after the core reset ({phase} phase)")
        await check_cells(bench, f"pattern after the core reset ({phase} phase)")
        await walk_burst(env, bench, rng, settle, capture, f"burst after the reset ({phase})")
        bench.driver.park()
        await env.write("MODE", lm.MODE_LBIST)
        bench.mode = lm.MODE_LBIST


@lbist_test(test_clock=False)
async def slice_reset_in_burst(env):
    """A slice reset in a burst returns the functional clock and leaves MODE functional."""
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    settle, capture = 4, 4
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_BYPASS)
    rng = random.Random(0x51CE)
    compare_strobes(*(await bench.bypass([rng.getrandbits(8) for _ in range(30)])), "load")

    first = await lower_enable(env, bench)
    wanted = burst_edges(first, settle, capture)
    while env.edge < wanted[0]:
        await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 0
    await env.cycles(6)
    assert int(dut.test_mode_o.value) == 0, "test_mode_o high in the slice reset"
    core, tester = await scan_pulses(env, 10)
    assert (core, tester) == (10, 0), f"slice reset: {core} core, {tester} tester pulses"
    await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 1
    await env.cycles(6)
    env.model.slice_reset()
    assert await env.read("MODE") == lm.MODE_FUNCTIONAL, "tester mode kept through a slice reset"
    status = await env.read("STATUS")
    assert not status & lm.STATUS_TEST_MODE, f"STATUS 0x{status:x}"
    core, tester = await scan_pulses(env, 30)
    assert (core, tester) == (30, 0), f"after the slice reset: {core} core, {tester} tester"

    # Entered again, the tester modes work on the cleared slice
    bench = TesterBench(env)
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_COMPRESSED)
    await random_pattern(bench, rng, "pattern after the slice reset")
    await check_cells(bench, "pattern after the slice reset")


# -----------------------------------------------------------------------------
# TAP addresses beyond the register page
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def tap_page_aliases(env):
    """TAP offsets 0x100 and above, and unaligned ones, are unmapped and change nothing."""
    tap = await env.tap_init()
    await env.write("MODE", lm.MODE_LBIST)
    await env.write("MASK3", 0x1234_5678)
    for offset in (0x104, 0x2004, 0x3F04, 0x105, 0x106):
        err = await tap.write(offset, lm.MODE_COMPRESSED)
        assert err == 1, f"TAP write at 0x{offset:x} completed without error"
    for offset in (0x15C, 0x105C, 0x5D):
        err = await tap.write(offset, 0)
        assert err == 1, f"TAP write at 0x{offset:x} completed without error"
        value, err = await tap.read(offset)
        assert err == 1 and value == 0, f"TAP read at 0x{offset:x}: 0x{value:x}, error {err}"
    assert await env.read("MODE") == lm.MODE_LBIST, "an alias reached MODE"
    assert await env.read("MASK3") == 0x1234_5678, "an alias reached MASK3"
    assert int(env.dut.test_mode_o.value) == 0, "an alias took the slice"
    value, err = await tap.read(0x5C)
    assert err == 0 and value == 0x1234_5678, f"MASK3 through the TAP: 0x{value:x}, {err}"
    value, err = await tap.read(REG["CMD"])
    assert err == 0 and value == 0, f"CMD through the TAP: 0x{value:x}, {err}"


# -----------------------------------------------------------------------------
# Random walk through the tester modes
# -----------------------------------------------------------------------------
async def walk_burst(env, bench, rng, settle, capture, label):
    """Scan enable falls at a random point of a core cycle; pulses and cells checked."""
    await env.edge_log_start()
    await RisingEdge(env.dut.clk_i)
    fraction = rng.random()
    await Timer(20 + int(fraction * (CLK_PERIOD_PS - 40)), unit="ps")
    first = env.edge + 1
    bench.driver.enable.value = 0
    await Timer(window_ps(settle, capture), unit="ps")
    records = await env.edge_log_stop()
    pulses = [edge for edge in pulse_edges(records) if edge >= first]
    wanted = burst_edges(first, settle, capture)
    assert pulses == wanted, (f"{label}: K {capture}, G {settle}, fall at {fraction:.2f} of "
                              f"the cycle: pulses {pulses}, expected {wanted}")
    model_burst(bench, len(wanted))
    await check_cells(bench, label)


@lbist_test(test_clock=False)
async def tester_random_walk(env):
    """Random patterns, updates, bursts, masks and mode changes, every strobe and cell checked."""
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0x3A1C)
    mode = None
    settle, capture = 2, 1
    await bench.configure(settle=settle, capture=capture)
    edges = enc.pattern_edges(bench.longest)
    for step in range(60):
        action = rng.choice(("shift", "shift", "burst", "burst", "mask", "mode", "clocking"))
        if mode is None:
            action = "mode"
        label = f"step {step} ({action})"

        if action == "mode":
            if bench.enable_high:
                await walk_burst(env, bench, rng, settle, capture, f"{label} release")
            bench.driver.park()
            new_mode = rng.choice((lm.MODE_COMPRESSED, lm.MODE_BYPASS))
            await bench.enter(new_mode)
            mode = new_mode
        elif action == "clocking" and not bench.enable_high:
            settle, capture = rng.randrange(16), rng.randrange(8)
            await bench.configure(settle=settle, capture=capture)
        elif action == "mask" and not bench.enable_high:
            chosen = rng.sample(range(lm.NUM_CHAINS), 12)
            await bench.configure(mask=sum(1 << chain for chain in chosen))
        elif action == "burst" and bench.enable_high:
            await walk_burst(env, bench, rng, settle, capture, label)
        else:
            count = rng.randrange(1, 2 * edges)
            words = [rng.getrandbits(8) for _ in range(count)]
            updates = {index for index in range(count) if rng.random() < 0.05}
            if mode == lm.MODE_COMPRESSED and rng.random() < 0.5:
                updates.add(0)
            expected = []
            for index, word in enumerate(words):
                if mode == lm.MODE_BYPASS:
                    expected.append(bench.model.bypass_edge(word))
                elif bench.model.lfsr is None:
                    expected.append(bench.model.compressed_outputs())
                    bench.model.slice.shift(0, None, ALL_CHAINS)
                    bench.model.lfsr = 0 if index in updates else None
                else:
                    expected.append(bench.model.compressed_edge(word, update=index in updates))
            seen = []
            for index, word in enumerate(words):
                seen.append(await bench.driver.cycle(word, enable=1, update=int(index in updates)))
            bench.enable_high = True
            compare_strobes(seen, expected, label)
            await check_cells(bench, label)
            if mode == lm.MODE_COMPRESSED:
                check_chain_inputs(env.dut, bench.model.lfsr, label)


# -----------------------------------------------------------------------------
# Register file against a model of its access rules
# -----------------------------------------------------------------------------
WORD = 0xFFFF_FFFF
RW_BITS = {
    "MODE": 0x3, "SEED_LO": WORD, "SEED_HI": WORD, "PATTERNS": 0xFF_FFFF, "SHIFT_LEN": 0x7FF,
    "CLOCKING": 0xF_070F, "QUIESCE_TIMEOUT": 0xFFFF, "EXPECT_LO": WORD, "EXPECT_HI": WORD,
    "IRQ_ENABLE": 0x7,
}
RW_BITS.update({f"MASK{k}": WORD for k in range(8)})
READ_ONLY = ("ID", "STATUS", "ERROR", "MISR_LO", "MISR_HI", "PATTERNS_DONE", "CYCLES_LO",
             "CYCLES_HI")
NAMES = {**REG, **{f"MASK{k}": lm.mask_register(k) for k in range(8)}}
OFFSETS = {offset: name for name, offset in NAMES.items()}


class RegisterRules:
    """The register file while no run is active, from the specification's access rules."""

    def __init__(self):
        self.values = {name: 0 for name in RW_BITS}
        self.values.update(SEED_LO=1, PATTERNS=1024, SHIFT_LEN=1024,
                           CLOCKING=lm.clocking_word(1, 2, 4), QUIESCE_TIMEOUT=4096)
        self.error = lm.ERROR_NONE
        self.taken = False

    def start_check(self):
        """Error code of a START, NONE when it would be accepted."""
        if self.values["MODE"] != lm.MODE_LBIST:
            return lm.ERROR_MODE
        clocking = self.values["CLOCKING"]
        divider, capture, settle = clocking & 0xF, (clocking >> 8) & 0x7, (clocking >> 16) & 0xF
        valid = (self.values["PATTERNS"] >= 1 and 1 <= self.values["SHIFT_LEN"] <= 1024
                 and divider in (1, 2, 4, 8) and 1 <= capture <= 4 and settle >= 2
                 and self.values["QUIESCE_TIMEOUT"] >= 1)
        return lm.ERROR_NONE if valid else lm.ERROR_RANGE

    def read(self, offset):
        """(data, err) of a read."""
        name = OFFSETS.get(offset)
        if name is None:
            return 0, 1
        if name in RW_BITS:
            return self.values[name], 0
        if name == "ID":
            return lm.ID_VALUE, 0
        if name == "STATUS":
            status = (lm.STATUS_ERROR if self.error else 0)
            return status | (lm.STATUS_TEST_MODE if self.taken else 0), 0
        if name == "ERROR":
            return self.error, 0
        return 0, 0

    def write(self, offset, data, tap, strb=0xF):
        """err of a write, with its effect applied."""
        name = OFFSETS.get(offset)
        if name is None or strb != 0xF or name in READ_ONLY:
            return 1
        if name == "CMD":
            if data == lm.CMD_ABORT:
                return 0
            if data == lm.CMD_START:
                code = self.start_check()
                assert code != lm.ERROR_NONE, "the walk issues only refused STARTs"
                self.error = code
            return 1
        if name == "IRQ_STATUS":
            return 0
        if name == "MODE":
            mode = data & 0x3
            if mode in (lm.MODE_COMPRESSED, lm.MODE_BYPASS):
                if not tap:
                    return 1
                self.taken = True
        self.values[name] = data & RW_BITS[name]
        return 0


def draw_access(rng, rules, tap):
    """(write, offset, data, strb) of one random access."""
    choice = rng.random()
    if choice < 0.12:
        offset = rng.choice([0x70, 0x7C, 0xFC, 0x01, 0x06, 0x4B, 0x53, 0x6E])
        if tap and rng.random() < 0.5:
            offset = rng.choice([0x100, 0x104, 0x2050, 0x3FFC])
    else:
        offset = rng.choice(sorted(OFFSETS))
    name = OFFSETS.get(offset)
    write = rng.random() < 0.6
    strb = 0xF
    if write and not tap and rng.random() < 0.1:
        strb = rng.choice([0x0, 0x1, 0x7, 0xE, 0x8])
    if name == "CMD":
        data = rng.choice([lm.CMD_START, lm.CMD_ABORT, 0, 3, 0x101, 0x8000_0001])
        if data == lm.CMD_START and rules.start_check() == lm.ERROR_NONE and strb == 0xF:
            data = lm.CMD_ABORT
    elif name == "MODE":
        data = rng.choice([0, 1, 2, 3]) | (rng.getrandbits(30) << 2 if rng.random() < 0.3 else 0)
        if (data & 0x3) >= 2 and not tap and rng.random() < 0.3:
            data &= ~0x2
    elif name == "CLOCKING":
        data = lm.clocking_word(rng.choice([0, 1, 2, 3, 4, 8, 15]), rng.randrange(8),
                                rng.randrange(16))
        if rng.random() < 0.2:
            data |= rng.getrandbits(32)
    elif name == "SHIFT_LEN":
        data = rng.choice([0, 1, 1024, 1025, 2047, 0x800, 0x801, 512])
    elif name == "PATTERNS":
        data = rng.choice([0, 1, 0xFF_FFFF, 0x100_0000, 0x100_0001, 77])
    elif name == "QUIESCE_TIMEOUT":
        data = rng.choice([0, 1, 0x1_0000, 0xFFFF, 300])
    else:
        data = rng.getrandbits(32)
    return write, offset, data, strb


@lbist_test(test_clock=False)
async def register_rules_walk(env):
    """Random APB and TAP accesses, refusals included, against the access rules."""
    tap = await env.tap_init()
    bench = TesterBench(env)
    bench.driver.park()
    rules = RegisterRules()
    rng = random.Random(0x0FF5E7)
    counts = {"apb": 0, "tap": 0, "refused": 0}
    for step in range(260):
        use_tap = rng.random() < 0.3
        write, offset, data, strb = draw_access(rng, rules, use_tap)
        where = (f"step {step}: {'TAP' if use_tap else 'APB'} "
                 f"{'write' if write else 'read'} 0x{offset:x}")
        if write:
            wanted = rules.write(offset, data, use_tap, strb)
            if use_tap:
                await env.cycles(12)
                err = await tap.write(offset, data)
            else:
                err = await env.apb_write(offset, data, strb)
            assert err == wanted, f"{where} of 0x{data:x} (strobes 0x{strb:x}): error {err}, " \
                                  f"expected {wanted}"
        else:
            wanted = rules.read(offset)
            if use_tap:
                got = await tap.read(offset)
            else:
                got = await env.apb_read(offset)
            assert tuple(got) == wanted, f"{where}: (data, error) {got}, expected {wanted}"
        counts["tap" if use_tap else "apb"] += 1
        counts["refused"] += int(write and wanted == 1)

        # Every few steps the whole map is read back from the other port
        if step % 40 == 39:
            for name, offset in NAMES.items():
                got = await env.apb_read(offset)
                assert tuple(got) == rules.read(offset), f"step {step}: {name} reads {got}"
    assert min(counts.values()) >= 40, f"accesses {counts}"
    assert int(env.dut.test_mode_o.value) == int(rules.taken)


# -----------------------------------------------------------------------------
# Random walk over runs, tester modes and resets
# -----------------------------------------------------------------------------
async def walk_exit(env, bench, rng, settle, capture, label):
    """Scan enable low, then out of the tester mode from APB or the TAP."""
    if bench.enable_high:
        await walk_burst(env, bench, rng, settle, capture, f"{label} burst before the exit")
    bench.driver.park()
    await env.cycles(12)
    target = rng.choice((lm.MODE_LBIST, lm.MODE_FUNCTIONAL))
    if rng.random() < 0.5:
        await env.write("MODE", target)
    else:
        assert await env.tap.write(REG["MODE"], target) == 0, f"{label}: TAP exit refused"
    bench.mode = target
    await env.cycles(6)


@lbist_test(test_clock=False)
async def mixed_walk(env):
    """Runs, tester sessions, exits from either port and resets in a random order."""
    dut = env.dut
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0x51A7)
    settle, capture = 4, 2
    tester = False
    runs = 0
    for step in range(28):
        action = rng.choice(("run", "run", "tester", "tester", "slice", "core"))
        label = f"step {step} ({action})"

        if action == "run":
            if tester:
                await walk_exit(env, bench, rng, settle, capture, label)
                tester = False
            env.model.lfsr = bench.model.lfsr
            shift = env.max_len if env.model.lfsr is None else rng.randrange(4, env.max_len + 1)
            chosen = rng.sample(range(lm.NUM_CHAINS), rng.randrange(4))
            config = RunConfig(seed=rng.getrandbits(64) or 1, patterns=rng.randrange(1, 4),
                               shift_len=shift, divider=rng.choice((1, 2)),
                               capture=rng.randrange(1, 5), settle=rng.randrange(2, 6),
                               mask=sum(1 << chain for chain in chosen))
            await env.run_and_check(config, label)
            bench.model.lfsr = env.model.lfsr
            bench.mask = config.mask
            bench.model.mask = config.mask
            settle, capture = config.settle, config.capture
            runs += 1

        elif action == "tester":
            if not tester:
                settle, capture = rng.randrange(16), rng.randrange(8)
                await bench.configure(settle=settle, capture=capture)
            new_mode = rng.choice((lm.MODE_COMPRESSED, lm.MODE_BYPASS))
            if bench.enable_high:
                await walk_burst(env, bench, rng, settle, capture, f"{label} release")
            bench.driver.park()
            await bench.enter(new_mode)
            tester = True
            for _ in range(rng.randrange(1, 4)):
                if new_mode == lm.MODE_COMPRESSED:
                    if bench.model.lfsr is None:
                        await random_pattern(bench, rng, label)
                    else:
                        await random_pattern(bench, rng, label, update=rng.random() < 0.7)
                else:
                    words = [rng.getrandbits(8) for _ in range(rng.randrange(4, 60))]
                    compare_strobes(*(await bench.bypass(words)), label)
                await check_cells(bench, label)
                await walk_burst(env, bench, rng, settle, capture, label)

        elif action == "slice":
            if bench.enable_high:
                await walk_burst(env, bench, rng, settle, capture, f"{label} burst")
            bench.driver.park()
            await env.slice_reset()
            tester = False
            bench.mode = await env.read("MODE")
            assert bench.mode in (lm.MODE_FUNCTIONAL, lm.MODE_LBIST), f"{label}: MODE {bench.mode}"
            assert int(dut.test_mode_o.value) == 0, f"{label}: slice still taken"

        else:
            if bench.enable_high:
                await walk_burst(env, bench, rng, settle, capture, f"{label} burst")
            bench.driver.park()
            taken = int(dut.test_mode_o.value)
            await env.core_reset()
            tester = False
            bench.mode = lm.MODE_FUNCTIONAL
            bench.model.lfsr = 0
            bench.mask = bench.model.mask = 0
            settle, capture = 4, 2
            bench.settle, bench.capture_count = settle, capture
            assert int(dut.test_mode_o.value) == taken, f"{label}: core reset moved test_mode_o"
            assert await read_misr(env) == 0, f"{label}: MISR not cleared"
    assert runs >= 5, f"only {runs} runs in the walk"


# -----------------------------------------------------------------------------
# MODE in the first cycles of a slice reset
# -----------------------------------------------------------------------------
async def slice_reset_after(env, edge, cycles=8):
    """slice_rst_ni falls in the cycle that ends at ``edge`` and rises ``cycles`` later."""
    dut = env.dut
    while env.edge < edge - 1:
        await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 1


@lbist_test(test_clock=False)
async def mode_in_slice_reset_window(env):
    """From the second edge after slice_rst_ni falls, MODE holds no tester mode.

    A slice reset falls in the cycle that ends at edge f+1, so the window
    starts at edge f+2. An APB read of MODE performed at f+3 reads the cycle
    after f+2 and must see functional mode, whether the tester mode was in
    MODE before the fall or written by the TAP at f+2.
    """
    tap, bench, timing, natural = await tap_session(env)
    bus = TimedApb(env)
    seen = {}

    # Compressed mode before the fall
    await bench.enter(lm.MODE_COMPRESSED)
    await FallingEdge(env.dut.clk_i)
    fall = env.edge
    reset = cocotb.start_soon(slice_reset_after(env, fall + 1))
    early = await bus.read("MODE", edge=fall + 3)
    later = await bus.read("MODE", edge=fall + 6)
    await reset
    await env.cycles(8)
    env.model.slice_reset()
    seen["held before the fall"] = (early.rdata, later.rdata)

    # TAP write of bypass performed at the window's first edge
    await env.edge_log_start()
    base = await timing.align()
    written = base + natural
    reset = cocotb.start_soon(slice_reset_after(env, written - 1))
    reads = cocotb.start_soon(bus.read("MODE", edge=written + 1))
    await tap.reg_scan(REG["MODE"], lm.MODE_BYPASS, write=1, issue=1)
    _, err = await tap.result()
    early = await reads
    later = await bus.read("MODE")
    await reset
    await env.edge_log_stop()
    env.model.slice_reset()
    assert err == 0, "TAP write of bypass in the slice reset refused"
    seen["written at the first edge"] = (early.rdata, later.rdata)
    assert int(env.dut.test_mode_o.value) == 0, "a tester mode took the slice in its reset"

    wrong = {case: values for case, values in seen.items() if values != (0, 0)}
    assert not wrong, (f"MODE read at f+3 and later, expected functional: {wrong}")


# -----------------------------------------------------------------------------
# Writes at the edge that sets DONE and the edge after it
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def writes_around_done(env):
    """A write performed at the edge that sets DONE is refused as BUSY, one edge later it lands."""
    bus = TimedApb(env)
    config = RunConfig(seed=0x600D_5EED, patterns=2, shift_len=env.max_len)
    await env.run_and_check(config, "run that takes the slice")

    for offset, name, value in ((0, "SEED_LO", 0x1111_2222), (1, "SEED_LO", 0x3333_4444),
                                (0, "MODE", lm.MODE_FUNCTIONAL), (1, "MASK7", 0x8000_0001)):
        await env.configure(RunConfig(**{**config.__dict__, "expect": 0}))
        prediction = env.predict(config)
        before = await env.read(name)
        started = await bus.write("CMD", lm.CMD_START)
        assert started.err == 0, "START refused"
        done_edge = started.edge + 1 + config.cycles()
        if offset == 1:
            # A START just before the end is still refused as BUSY
            refused = await bus.write("CMD", lm.CMD_START, edge=done_edge - 2)
            assert refused.err == 1, "START accepted while BUSY"
        write = await bus.write(name, value, edge=done_edge + offset)
        status = await env.wait_done(200)
        after = await env.read(name)
        label = f"{name} written at DONE{'+1' if offset else ''}"
        assert status & lm.STATUS_DONE and not status & lm.STATUS_ERROR, f"{label}: 0x{status:x}"
        assert await env.read64("MISR_LO", "MISR_HI") == prediction.signature, label
        if offset == 0:
            assert write.err == 1 and after == before, (
                f"{label}: PSLVERR {write.err}, 0x{before:x} -> 0x{after:x}")
        else:
            assert write.err == 0 and after == value, (
                f"{label}: PSLVERR {write.err}, reads 0x{after:x}")
        await env.write("MODE", lm.MODE_LBIST)


# -----------------------------------------------------------------------------
# APB and TAP traffic at once on separate registers
# -----------------------------------------------------------------------------
APB_SET = ("SEED_LO", "SEED_HI", "PATTERNS", "EXPECT_LO", "MASK0", "MASK1", "MASK2", "MASK3",
           "IRQ_ENABLE", "ID", "ERROR")
TAP_SET = ("SHIFT_LEN", "CLOCKING", "EXPECT_HI", "QUIESCE_TIMEOUT", "MASK4", "MASK5", "MASK6",
           "MASK7", "ID", "STATUS")


async def port_traffic(env, rules, rng, names, use_tap, count, where):
    """Random accesses from one port; APB runs nearly back to back at a random phase.

    TCK is a whole multiple of three core cycles, so APB transfers every
    three edges would keep one phase to the TAP's crossing and never meet it.
    """
    tap = env.tap
    bus = TimedApb(env)
    for step in range(count):
        if rng.random() < 0.1:
            offset = rng.choice([0x74, 0x13, 0xF0] + ([0x150, 0x2024] if use_tap else []))
        else:
            offset = NAMES[rng.choice(names)]
        label = f"{where} step {step}, offset 0x{offset:x}"
        if rng.random() < 0.6:
            data = rng.getrandbits(32)
            wanted = rules.write(offset, data, use_tap)
            if use_tap:
                err = await tap.write(offset, data)
            else:
                edge = bus.earliest() + rng.randrange(3)
                err = (await bus.transfer(1, offset, data, edge=edge)).err
            assert err == wanted, f"{label}: write error {err}, expected {wanted}"
        else:
            wanted = rules.read(offset)
            if use_tap:
                got = tuple(await tap.read(offset))
            else:
                done = await bus.transfer(0, offset, edge=bus.earliest() + rng.randrange(3))
                got = (done.rdata, done.err)
            assert got == wanted, f"{label}: read {got}, expected {wanted}"


@lbist_test(test_clock=False)
async def apb_and_tap_traffic(env):
    """Both ports busy at once on separate registers: every access gets its own response."""
    await env.tap_init()
    rules = RegisterRules()
    tap_side = cocotb.start_soon(port_traffic(env, rules, random.Random(0x7A9), TAP_SET, True,
                                              30, "TAP"))
    apb_steps = 0
    rng = random.Random(0xA9B)
    while not tap_side.done():
        await port_traffic(env, rules, rng, APB_SET, False, 10, f"APB round {apb_steps}")
        apb_steps += 1
    await tap_side
    assert apb_steps >= 100, f"only {apb_steps} APB rounds beside the TAP"
    for name, offset in NAMES.items():
        got = await env.apb_read(offset)
        assert tuple(got) == rules.read(offset), f"{name} reads {got} after the traffic"


# -----------------------------------------------------------------------------
# Tester pins outside the tester modes
# -----------------------------------------------------------------------------
async def wiggle(dut, rng, stop):
    """Tester pins toggled at random times, with no regard to the protocol."""
    while not stop[0]:
        dut.tester_se_i.value = rng.getrandbits(1)
        dut.tester_update_i.value = rng.getrandbits(1)
        dut.tester_si_i.value = rng.getrandbits(8)
        await Timer(rng.randrange(300, 9000), unit="ps")


async def quiet_outputs(env, cycles):
    dut = env.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        assert int(dut.tester_so_o.value) == 0, "tester_so_o not zero outside the tester modes"
        assert int(dut.scan_en_o.value) == 0, "scan_en_o high with no run"


@lbist_test()
async def tester_pins_ignored(env):
    """With the tester clock running and its pins toggling, functional clocking and runs are unchanged."""
    dut = env.dut
    rng = random.Random(0x16E)
    stop = [False]
    noise = cocotb.start_soon(wiggle(dut, rng, stop))

    # Functional mode
    await quiet_outputs(env, 20)
    core, tester = await scan_pulses(env, 60)
    assert (core, tester) == (60, 0), f"functional clock: {core} core, {tester} tester pulses"
    assert int(dut.chain_si_o.value) == 0, "chain_si_o not zero in functional mode"

    # LBIST mode, idle and in runs: writing LBIST changes no clock
    await env.write("MODE", lm.MODE_LBIST)
    await quiet_outputs(env, 20)
    core, tester = await scan_pulses(env, 30)
    assert (core, tester) == (30, 0), f"LBIST mode written: {core} core, {tester} tester pulses"
    for seed, shift in ((0x1234_5678_9ABC_DEF1, env.max_len), (0x0F0F_0F0F_0F0F_0F0F, 9)):
        config = RunConfig(seed=seed, patterns=3, shift_len=shift, capture=3, settle=2)
        await env.run_and_check(config, f"run with the tester pins toggling, seed 0x{seed:x}")
        await quiet_outputs(env, 10)
        check_chain_inputs(dut, env.model.lfsr, f"after the run of seed 0x{seed:x}")
        core, tester = await scan_pulses(env, 30)
        assert (core, tester) == (0, 0), f"slice clocked after a run: {core}, {tester}"
    stop[0] = True
    await noise

# =============================================================================
# test_lbist_run.py
# LBIST run tests against the reference model
# =============================================================================

import copy
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from lbist_env import ALL_WORD, RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import (
    FAULT_SLOW_FALL, FAULT_SLOW_RISE, FAULT_STUCK0, FAULT_STUCK1, Fault,
)


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def other_prediction(env, config, faults=None):
    """Model result of a run from the present slice state with another fault set.

    The environment's model does not move.
    """
    model = copy.deepcopy(env.model)
    if faults is not None:
        model.slice.set_faults(faults)
    return model.run(config.seed, config.patterns, config.shift_len, config.divider,
                     config.capture, config.settle, config.mask)


async def fresh_run(env, config, what=""):
    """A run on a freshly reset slice, so the handshake takes place."""
    await env.slice_reset()
    return await env.run_and_check(config, what)


def e0_of(records, performed, handshake):
    """Edge ``e0`` of a run whose START was performed at edge ``performed``."""
    if not handshake:
        return performed + 1
    for record in records:
        if record.edge >= performed + 2 and record.quiesce_ack == 1:
            return record.edge
    raise AssertionError("no quiesce acknowledge in the edge log")


def check_schedule(records, performed, config, handshake, delay=None):
    """Pulses, scan enable, test mode and quiesce request of every edge of a run."""
    by_edge = {record.edge: record for record in records}
    e0 = e0_of(records, performed, handshake)
    if handshake and delay is not None:
        assert e0 == performed + 2 + delay, (
            f"e0 at edge {e0}, the acknowledge came {delay} pulses after the request "
            f"so e0 is {performed + 2 + delay}")
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle, functional=handshake)
    end = schedule[-1].edge
    assert e0 + end + 3 <= records[-1].edge, "edge log ends before the run"

    # Before e0: functional clock while waiting, no scan enable
    for edge in range(performed + 1, e0 + 1):
        record = by_edge[edge]
        assert record.scan_en == 0, f"scan_en_o high before e0 at edge {edge}"
        if handshake:
            if edge >= performed + 2:
                assert record.quiesce_req == 1, f"quiesce_req_o low at edge {edge} before e0"
                assert record.pulse == 1, f"slice clock stopped at edge {edge} before e0"
            assert record.test_mode == 0, f"test_mode_o high at edge {edge} before e0"
        else:
            assert record.quiesce_req == 0, f"quiesce_req_o raised at edge {edge} with the slice taken"

    # The run, edge by edge
    mismatches = []
    for step in schedule:
        record = by_edge[e0 + step.edge]
        if record.pulse != step.pulse or record.scan_en != step.scan_en:
            mismatches.append(
                f"e0+{step.edge} ({step.phase}): pulse {record.pulse} scan_en {record.scan_en}, "
                f"expected pulse {step.pulse} scan_en {step.scan_en}")
        if handshake and step.edge < end + 1:
            assert record.quiesce_req == 1, f"quiesce_req_o low at e0+{step.edge}"
    assert not mismatches, f"{len(mismatches)} edges differ: " + "; ".join(mismatches[:6])

    # Test mode rises after e0+1 and stays; the request falls after E+2
    if handshake:
        assert by_edge[e0 + 1].test_mode == 0, "test_mode_o high in the cycle ending at e0+1"
    assert by_edge[e0 + 2].test_mode == 1, "test_mode_o low in the cycle ending at e0+2"
    assert all(by_edge[e0 + k].test_mode == 1 for k in range(2, end + 3)), "test_mode_o fell"
    assert by_edge[e0 + end + 1].quiesce_req == 0, "quiesce_req_o high after E+2"
    if handshake:
        assert by_edge[e0 + end].quiesce_req == 1, "quiesce_req_o fell before E+2"

    # Clock stopped after the run
    after = [r.edge for r in records if r.edge > e0 + end and (r.pulse or r.scan_en)]
    assert not after, f"scan pulse or scan enable after the run at edges {after[:4]}"
    return e0, end


# -----------------------------------------------------------------------------
# Good slice
# -----------------------------------------------------------------------------
@lbist_test()
async def good_slice_seeds(env):
    """A good slice passes at several seeds, each run from a fresh slice."""
    rng = random.Random(env.seed)
    seeds = [0x1, 0xDEADBEEFCAFEF00D, 0x8000000000000000, 0xFFFFFFFFFFFFFFFF,
             rng.getrandbits(64) | 1]
    signatures = set()
    for seed in seeds:
        config = RunConfig(seed=seed, patterns=12, shift_len=env.max_len)
        outcome = await fresh_run(env, config, f"seed 0x{seed:x}")
        signatures.add(outcome.signature)
    assert len(signatures) == len(seeds), "two seeds gave one signature"


@lbist_test()
async def first_run_after_reset(env):
    """The first run from the random start state and the resets, with no other write."""
    config = RunConfig(seed=0x0123456789ABCDEF, patterns=5, shift_len=env.max_len)
    await env.run_and_check(config)


@lbist_test()
async def dividers(env):
    """Dividers 1, 2, 4 and 8 give the same good signature and the exact run length."""
    signatures = set()
    for divider in (1, 2, 4, 8):
        config = RunConfig(seed=0x5A5A1234, patterns=6, shift_len=env.max_len, divider=divider)
        outcome = await fresh_run(env, config, f"D {divider}")
        signatures.add(outcome.signature)
    assert len(signatures) == 1, "divider changed the signature of a good slice"


@lbist_test()
async def capture_pulses(env):
    """K from 1 to 4, each against the model."""
    signatures = set()
    for capture in (1, 2, 3, 4):
        config = RunConfig(seed=0x77AA, patterns=8, shift_len=env.max_len, capture=capture)
        outcome = await fresh_run(env, config, f"K {capture}")
        signatures.add(outcome.signature)
    assert len(signatures) == 4, "capture count did not change the signature"


@lbist_test()
async def settle_cycles(env):
    """The settle count G at its limits, 2 and 15, changes only the run length."""
    for settle, divider in ((2, 1), (15, 2)):
        config = RunConfig(seed=0xC0FFEE, patterns=4, shift_len=env.max_len, settle=settle,
                           divider=divider)
        await fresh_run(env, config, f"G {settle}")


@lbist_test()
async def shift_lengths(env):
    """S at MaxLen, one longer, and far longer (1,024), then S under MaxLen."""
    for shift_len, patterns in ((env.max_len, 4), (env.max_len + 1, 4), (1024, 2)):
        config = RunConfig(seed=0xABCDEF12345, patterns=patterns, shift_len=shift_len)
        await fresh_run(env, config, f"S {shift_len}")

    # A short shift keeps old cells, and the init pulse shifts in the phase
    # shifter's value of the LFSR that the run before left, so it follows a run.
    config = RunConfig(seed=0x31337, patterns=5, shift_len=env.max_len // 2)
    await env.run_and_check(config, f"S {config.shift_len} after a run")
    config = RunConfig(seed=0x31338, patterns=3, shift_len=3, divider=2)
    await env.run_and_check(config, "S 3 after a run")

    # After a core reset the init pulse shifts in the value of a zero LFSR
    await env.core_reset()
    config = RunConfig(seed=0x31339, patterns=4, shift_len=env.max_len // 2 + 1, capture=3)
    await env.run_and_check(config, "S under MaxLen after a core reset")


@lbist_test()
async def interval_signature(env):
    """A shorter run ends with the longer run's MISR after its pattern P'."""
    long_config = RunConfig(seed=0xFEEDFACE, patterns=12, shift_len=env.max_len, capture=3)
    long_run = await fresh_run(env, long_config, "long run")
    for patterns in (1, 5, 11):
        config = RunConfig(**{**long_config.__dict__, "patterns": patterns})
        outcome = await fresh_run(env, config, f"P {patterns}")
        assert outcome.signature == long_run.model.interval[patterns - 1], (
            f"P {patterns}: MISR 0x{outcome.signature:016x}, long run after pattern "
            f"{patterns} 0x{long_run.model.interval[patterns - 1]:016x}")


# -----------------------------------------------------------------------------
# Quiesce handshake and run length
# -----------------------------------------------------------------------------
@lbist_test()
async def quiesce_latency_cycles(env):
    """CYCLES is the formula's at quiesce latencies of 3 and 200 pulses, at D 1 and 4
    and two shift lengths."""
    for divider in (1, 4):
        for shift_len in (env.max_len, 3 * env.max_len):
            counts = set()
            for delay in (3, 200):
                env.set_quiesce_delay(delay)
                config = RunConfig(seed=0x4242 + delay, patterns=3, shift_len=shift_len,
                                   divider=divider, settle=2, timeout=1000)
                outcome = await fresh_run(env, config, f"D {divider} S {shift_len} latency {delay}")
                pulses = int(env.dut.quiesce_pulses_o.value)
                assert pulses == delay, f"slice saw {pulses} functional pulses, acknowledges at {delay}"
                counts.add(outcome.cycles)
            assert counts == {config.cycles()}, f"CYCLES {counts} for one configuration"


@lbist_test()
async def edge_schedule_handshake(env):
    """Pulses and scan enable at every edge of a run with the handshake, D 2."""
    delay = 5
    env.set_quiesce_delay(delay)
    await env.slice_reset()
    await env.write("IRQ_ENABLE", lm.IRQ_DONE)
    config = RunConfig(seed=0x1F2E3D4C, patterns=3, shift_len=env.max_len, divider=2,
                       capture=3, settle=2)
    await env.edge_log_start()
    outcome = await env.run(config)
    await env.cycles(20)
    records = await env.edge_log_stop()
    env.check(outcome)
    e0, end = check_schedule(records, outcome.start_edge, config, handshake=True, delay=delay)
    by_edge = {record.edge: record for record in records}
    assert by_edge[e0 + end + 1].irq == 0 and by_edge[e0 + end + 2].irq == 1, \
        "irq_o does not rise one cycle after DONE is set at E+2"
    await env.write("IRQ_STATUS", ALL_WORD)
    await env.write("IRQ_ENABLE", 0)


@lbist_test()
async def second_run_skips_handshake(env):
    """A run on a slice that is still taken starts at the edge its START is taken."""
    await env.slice_reset()
    first = RunConfig(seed=0x600D, patterns=2, shift_len=env.max_len)
    await env.run_and_check(first, "first run")
    config = RunConfig(seed=0xBEEF, patterns=3, shift_len=env.max_len, divider=1, capture=2,
                       settle=3)
    await env.edge_log_start()
    outcome = await env.run(config)
    await env.cycles(10)
    records = await env.edge_log_stop()
    env.check(outcome, "second run")
    check_schedule(records, outcome.start_edge, config, handshake=False)


@lbist_test()
async def busy_slice_keeps_clock(env):
    """Writing LBIST mode stops no clock, and a busy slice acknowledges after draining."""
    await env.slice_reset()
    await env.write("MODE", lm.MODE_LBIST)
    await FallingEdge(env.dut.clk_i)
    before = int(env.dut.core_pulses_o.value)
    await env.cycles(50)
    await FallingEdge(env.dut.clk_i)
    after = int(env.dut.core_pulses_o.value)
    assert after - before == 50, f"{after - before} slice pulses in 50 cycles after the mode write"
    assert int(env.dut.test_mode_o.value) == 0, "mode write took the slice"

    delay = 60
    env.set_quiesce_delay(delay)
    await env.edge_log_start()
    config = RunConfig(seed=0xD1A1, patterns=3, shift_len=env.max_len, divider=4,
                       capture=4, settle=3, timeout=100)
    outcome = await env.run(config)
    records = await env.edge_log_stop()
    env.check(outcome, "busy slice")
    assert int(env.dut.quiesce_pulses_o.value) == delay, "slice clock stopped before the acknowledge"
    check_schedule(records, outcome.start_edge, config, handshake=True, delay=delay)


@lbist_test()
async def tap_register_access(env):
    """IDCODE, a register read and write through REG_ACCESS, and the status scan."""
    tap = await env.tap_init()
    idcode = await tap.idcode()
    assert idcode == env.id_code, f"IDCODE 0x{idcode:08x}"
    data, err = await tap.read(lm.REG["ID"])
    assert (data, err) == (lm.ID_VALUE, 0), f"ID through the TAP: 0x{data:08x}, err {err}"
    err = await tap.write(lm.REG["SEED_LO"], 0x13579BDF)
    assert err == 0, "TAP write of SEED_LO refused"
    assert await env.read("SEED_LO") == 0x13579BDF, "TAP write did not land"
    data, err = await tap.read(0x100)
    assert err == 1, "TAP access at 0x100 not refused"
    await env.write("MODE", lm.MODE_LBIST)
    status = await tap.status()
    assert status >> 8 == lm.MODE_LBIST, f"status scan 0x{status:03x} lacks MODE"


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def detected_faults(env, config, kind, count, rng, captures=(2,)):
    """``count`` random faults of one kind that the model sees at every capture count given.

    Cells are drawn until the set changes the model's signature, so the
    test does not rest on a fault that the patterns never reach.
    """
    cells = env.model.slice.cells
    for _ in range(50):
        faults = [Fault(kind, cell=rng.randrange(cells)) for _ in range(count)]
        seen = True
        for capture in captures:
            trial = RunConfig(**{**config.__dict__, "capture": capture})
            good = other_prediction(env, trial, faults=[])
            faulty = other_prediction(env, trial, faults=faults)
            seen = seen and faulty.signature != good.signature
        if seen:
            return faults
    raise AssertionError(f"no {lm.FAULT_NAMES[kind]} set seen by the model")


@lbist_test()
async def stuck_at_faults(env):
    """Stuck-at faults fail, with the MISR equal to the model's faulty signature."""
    rng = random.Random(env.seed + 11)
    cells = env.model.slice.cells
    config = RunConfig(seed=0x5A17, patterns=10, shift_len=env.max_len)
    await env.slice_reset()
    cases = [detected_faults(env, config, FAULT_STUCK0, 1, rng),
             detected_faults(env, config, FAULT_STUCK1, 1, rng),
             [Fault(FAULT_STUCK1, cell=0), Fault(FAULT_STUCK0, cell=cells - 1)]]
    for faults in cases:
        await env.set_faults([])
        await env.slice_reset()
        good = other_prediction(env, config, faults=[])
        await env.set_faults(faults)
        faulty = other_prediction(env, config)
        assert faulty.signature != good.signature, f"model misses {faults}"
        outcome = await env.run(RunConfig(**{**config.__dict__, "expect": good.signature}))
        env.check(outcome, ", ".join(str(f) for f in faults))
        assert outcome.status & lm.STATUS_FAIL, "stuck-at fault passed"
    await env.set_faults([])


@lbist_test()
async def transition_faults(env):
    """Slow-to-rise and slow-to-fall faults pass with K 1 and fail with K 2 and 3."""
    rng = random.Random(env.seed + 23)
    for kind in (FAULT_SLOW_RISE, FAULT_SLOW_FALL):
        await env.set_faults([])
        await env.slice_reset()
        base = RunConfig(seed=0x7A17, patterns=10, shift_len=env.max_len)
        faults = detected_faults(env, base, kind, 4, rng, captures=(2, 3))
        for capture in (1, 2, 3):
            await env.set_faults([])
            await env.slice_reset()
            config = RunConfig(**{**base.__dict__, "capture": capture})
            good = other_prediction(env, config, faults=[])
            await env.set_faults(faults)
            faulty = other_prediction(env, config)
            if capture == 1:
                assert faulty.signature == good.signature, "model sees a transition fault at K 1"
            else:
                assert faulty.signature != good.signature, f"model misses {faults} at K {capture}"
            outcome = await env.run(RunConfig(**{**config.__dict__, "expect": good.signature}))
            env.check(outcome, f"{lm.FAULT_NAMES[kind]} K {capture}")
            if capture == 1:
                assert outcome.status & lm.STATUS_PASS, "transition fault failed with K 1"
            else:
                assert outcome.status & lm.STATUS_FAIL, f"transition fault passed with K {capture}"
    await env.set_faults([])


@lbist_test()
async def masked_x_chain(env):
    """Chains that capture X, masked, under two X seeds and under x, pass alike."""
    x_chains = (1 << 40) | (1 << 201)
    config = RunConfig(seed=0x3C3C, patterns=6, shift_len=env.max_len, mask=x_chains)
    signatures = set()
    for seed, literal in ((1, False), (0x9E3779B9, False), (5, True)):
        await env.set_x_chains(x_chains, seed=seed, literal=literal)
        outcome = await fresh_run(env, config, f"X seed {seed} literal {literal}")
        assert outcome.status & lm.STATUS_PASS
        signatures.add(outcome.signature)
    assert len(signatures) == 1, "the X values reached the signature"
    await env.set_x_chains(0)


@lbist_test()
async def long_chains(env):
    """Chains of up to MaxLen cells at S of MaxLen and of 1,024, D 8, and a stuck-at fault."""
    rng = random.Random(env.seed + 37)
    config = RunConfig(seed=rng.getrandbits(64), patterns=3, shift_len=env.max_len)
    await fresh_run(env, config, f"S {env.max_len}")
    config = RunConfig(seed=rng.getrandbits(64), patterns=2, shift_len=1024, divider=8,
                       capture=4, settle=15)
    await fresh_run(env, config, "S 1024, D 8")

    config = RunConfig(seed=rng.getrandbits(64), patterns=2, shift_len=env.max_len)
    await env.slice_reset()
    faults = detected_faults(env, config, FAULT_STUCK1, 1, rng)
    good = other_prediction(env, config, faults=[])
    await env.set_faults(faults)
    outcome = await env.run(RunConfig(**{**config.__dict__, "expect": good.signature}))
    env.check(outcome, str(faults[0]))
    assert outcome.status & lm.STATUS_FAIL, "stuck-at fault passed"
    await env.set_faults([])


# -----------------------------------------------------------------------------
# Boot run, with the parameters of the suite
# -----------------------------------------------------------------------------
def boot_config(env):
    """The boot configuration, from the plusargs that the suite sets beside its parameters."""
    args = cocotb.plusargs

    def number(name):
        return int(str(args[name]), 0)

    config = RunConfig(seed=number("boot_seed"), patterns=number("boot_patterns"),
                       shift_len=number("boot_shift_len"), divider=number("boot_divider"),
                       capture=number("boot_capture"), settle=number("boot_settle"),
                       timeout=number("boot_timeout"), mask=number("boot_mask"))
    return config, number("boot_x_chains")


@lbist_test()
async def boot_run_twice(env):
    """The boot run passes twice with different X values on a masked X chain."""
    config, x_chains = boot_config(env)
    assert x_chains & config.mask == x_chains, "boot X chains not masked"
    dut = env.dut
    for seed, literal in ((0x1111, False), (0x2222, False), (1, True)):
        await env.set_x_chains(x_chains, seed=seed, literal=literal)
        await env.slice_reset()
        prediction = copy.deepcopy(env.model)
        prediction.core_reset()
        await env.core_reset(boot_en=1)
        mode = await env.read("MODE")
        assert mode == lm.MODE_LBIST, f"MODE {mode} during the boot run"
        status = await env.read("STATUS")
        assert status & lm.STATUS_BUSY, f"boot run not busy, STATUS 0x{status:x}"
        expected = prediction.run(config.seed, config.patterns, config.shift_len,
                                  config.divider, config.capture, config.settle, config.mask)
        env.model = prediction
        expect = await env.read64("EXPECT_LO", "EXPECT_HI")
        assert expect == expected.signature, (
            f"BootExpect 0x{expect:016x} is not the model's boot signature "
            f"0x{expected.signature:016x}")

        limit = config.cycles() + config.timeout + 100
        for _ in range(limit // 16):
            if int(dut.lbist_done_o.value):
                break
            await ClockCycles(dut.clk_i, 16)
        assert int(dut.lbist_done_o.value) == 1, "boot run not done"
        assert int(dut.lbist_pass_o.value) == 1, "boot run failed"
        status = await env.wait_done(100)
        outcome = await env.collect(config, expected, expect, status, 0)
        env.check(outcome, f"boot, X seed {seed}")
        assert status & lm.STATUS_BOOT_DONE, f"STATUS 0x{status:x} lacks BOOT_DONE"
    await env.set_x_chains(0)

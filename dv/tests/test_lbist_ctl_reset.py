# =============================================================================
# test_lbist_ctl_reset.py
# Logic test aborts and resets at each run phase
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from lbist_env import RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import REG, T0
from test_lbist_ctl import (
    RESET_VALUE, TimedApb, by_edge, check_reset_values, configure, irq_rise, level, read_all,
)

QUIESCE_DELAY = 8

# The core reset takes effect at the second clk_i edge after rst_ni falls (specification,
# section 3.2): that edge is a normal edge, and the first edge that shows the reset is the
# third after the fall
CORE_RESET_EDGES = 2


def run_config(env, seed):
    return RunConfig(seed=seed, patterns=2, shift_len=env.max_len, divider=2, capture=3,
                     settle=4)


def phase_points(config):
    """One edge (from e0) in each phase of the run sequence, with its name."""
    step = config.shift_len * config.divider
    pattern = lm.pattern_cycles(config.shift_len, config.divider, config.capture, config.settle)
    first = T0 + step
    settle, capture = config.settle, config.capture
    end = T0 + step + config.patterns * pattern
    return [
        ("hand-over", 1),
        ("init", 4),
        ("first load", T0 + step // 2 + 1),
        ("settle", first + 2),
        ("capture", first + settle + 2),
        ("settle after capture", first + settle + capture + 2),
        ("unload", first + 2 * settle + capture + step // 2),
        ("second pattern capture", first + pattern + settle + 1),
        ("last unload edge", end),
    ]


def advance(model, config, last):
    """Move the model through the pulses of a run up to edge ``last`` from e0.

    Returns the number of patterns whose unload finished.
    """
    if last < T0:
        return 0
    slice_model = model.slice
    shifter = model.shifter
    step = config.shift_len * config.divider
    pattern = lm.pattern_cycles(config.shift_len, config.divider, config.capture, config.settle)

    # Init and first load
    inputs, unknown = (0, lm.ALL_CHAINS) if model.lfsr is None else (shifter.inputs(model.lfsr), 0)
    slice_model.shift(inputs, T0, unknown)
    model.lfsr = config.seed & lm.WORD64
    model.misr = 0
    for j in range(1, config.shift_len + 1):
        time = T0 + j * config.divider
        if time > last:
            return 0
        slice_model.shift(shifter.inputs(model.lfsr), time)
        model.lfsr = lm.lfsr_step(model.lfsr)

    # Patterns
    done = 0
    for p in range(1, config.patterns + 1):
        base = T0 + step + (p - 1) * pattern
        for k in range(1, config.capture + 1):
            time = base + config.settle + k
            if time > last:
                return done
            slice_model.capture(time)
        start = base + 2 * config.settle + config.capture
        for j in range(1, config.shift_len + 1):
            time = start + j * config.divider
            if time > last:
                return done
            outputs, outputs_unknown = slice_model.shift(shifter.inputs(model.lfsr), time)
            assert not outputs_unknown & ~config.mask & lm.ALL_CHAINS, "unknown bit reached the MISR"
            model.misr = lm.misr_step(model.misr, lm.misr_input(outputs, config.mask))
            model.lfsr = lm.lfsr_step(model.lfsr)
        done += 1
    return done


def check_schedule_until(records, e0, config, last):
    """Pulses and scan enable of edges e0+1 to ``last`` (from e0) follow the run sequence."""
    edges = by_edge(records)
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle)
    wrong = []
    for step in schedule:
        if step.edge > last:
            break
        record = edges[e0 + step.edge]
        if (record.pulse, record.scan_en) != (step.pulse, step.scan_en):
            wrong.append(f"e0+{step.edge}: pulse {record.pulse} scan_en {record.scan_en}")
    assert not wrong, "run sequence differs: " + "; ".join(wrong[:6])


def acknowledge_edge(records, start):
    for record in records:
        if record.edge >= start + 2 and record.quiesce_ack == 1:
            return record.edge
    return None


async def begin_run(env, bus, config, irq_enable=lm.IRQ_DONE):
    """A fresh slice, the configuration and a START; returns (start edge, planned e0)."""
    await env.slice_reset()
    env.set_quiesce_delay(QUIESCE_DELAY)
    await configure(env, config, irq_enable=irq_enable)
    await env.edge_log_start()
    start = (await bus.write("CMD", lm.CMD_START)).edge
    return start, start + 2 + QUIESCE_DELAY


async def every_phase(env, points, body):
    """Run ``body`` for each phase point and report every phase that fails."""
    failures = []
    for index, (name, point) in enumerate(points):
        try:
            await body(index, name, point)
        except AssertionError as error:
            failures.append(f"{name}: {error}".splitlines()[0])
            env.dut._log.error(f"phase {name} failed: {error}")
            await env.slice_reset()
            env.model.lfsr = None
    assert not failures, f"{len(failures)} of {len(points)} phases fail: " + " | ".join(failures)


async def run_after(env, seed, what):
    """A later run matches the model, from whatever the earlier one left."""
    config = RunConfig(seed=seed, patterns=2, shift_len=env.max_len)
    await env.run_and_check(config, what)


# -----------------------------------------------------------------------------
# Abort
# -----------------------------------------------------------------------------
async def check_abort(env, bus, config, point, name):
    """ABORT performed at e0 + point, or in the quiesce wait when point is None."""
    dut = env.dut
    start, e0 = await begin_run(env, bus, config)
    abort = start + 3 if point is None else e0 + point
    done = await bus.write("CMD", lm.CMD_ABORT, edge=abort)
    assert done.err == 0 and done.edge == abort, f"{name}: ABORT at {done.edge} err {done.err}"
    await env.cycles(16)
    records = await env.edge_log_stop()
    edges = by_edge(records)
    label = f"abort in {name} at e0{abort - e0:+d}"

    if point is None:
        assert acknowledge_edge(records, start) is None, f"{label}: slice acknowledged"
        for edge in range(start, abort + 14):
            assert edges[edge].pulse == 1 and edges[edge].test_mode == 0, (
                f"{label}: functional clock or slice touched at edge {edge}")
        patterns = 0
    else:
        assert acknowledge_edge(records, start) == e0, f"{label}: e0 not at {e0}"
        check_schedule_until(records, e0, config, abort + 1 - e0)
        quiet = [e for e in range(abort + 2, abort + 14) if edges[e].pulse or edges[e].scan_en]
        assert not quiet, f"{label}: pulse or scan enable at edges {quiet}"
        assert all(edges[e].test_mode == 1 for e in range(abort + 2, abort + 14)), (
            f"{label}: slice released")
        patterns = advance(env.model, config, abort + 1 - e0)
    assert edges[abort + 2].quiesce_req == 1 and edges[abort + 3].quiesce_req == 0, (
        f"{label}: quiesce_req_o does not fall at W+2")
    assert edges[abort + 3].irq == 0 and edges[abort + 4].irq == 1, (
        f"{label}: irq_o rose for edge {irq_rise(records, abort)}, DONE due at {abort + 2}")

    values = await read_all(env, ["STATUS", "ERROR", "IRQ_STATUS", "CYCLES_LO", "CYCLES_HI",
                                  "PATTERNS_DONE", "MISR_LO", "MISR_HI", "MODE"])
    taken = 0 if point is None else lm.STATUS_TEST_MODE
    expected = lm.STATUS_DONE | lm.STATUS_ABORTED | taken
    assert values["STATUS"] == expected, f"{label}: STATUS 0x{values['STATUS']:x}, expected 0x{expected:x}"
    assert values["ERROR"] == lm.ERROR_NONE and values["IRQ_STATUS"] == lm.IRQ_DONE, (
        f"{label}: ERROR {values['ERROR']} IRQ_STATUS 0x{values['IRQ_STATUS']:x}")
    cycles = values["CYCLES_LO"] | (values["CYCLES_HI"] << 32)
    expected_cycles = 0 if point is None else abort + 2 - e0
    assert cycles == expected_cycles, f"{label}: CYCLES {cycles}, expected {expected_cycles}"
    assert values["PATTERNS_DONE"] == patterns, (
        f"{label}: PATTERNS_DONE {values['PATTERNS_DONE']}, expected {patterns}")
    misr = values["MISR_LO"] | (values["MISR_HI"] << 32)
    assert misr == env.model.misr, f"{label}: MISR 0x{misr:016x}, model 0x{env.model.misr:016x}"
    assert values["MODE"] == lm.MODE_LBIST
    assert level(dut.scan_en_o) == 0 and level(dut.quiesce_req_o) == 0


@lbist_test()
async def abort_each_phase(env):
    """ABORT in every phase: exact end, counts and MISR, then a run that matches the model."""
    bus = TimedApb(env)
    config = run_config(env, 0xAB0A7)
    points = [("quiesce wait", None)] + phase_points(config)

    async def body(index, name, point):
        await check_abort(env, bus, config, point, name)
        await run_after(env, 0x5000 + index, f"run after an abort in {name}")

    await every_phase(env, points, body)


@lbist_test()
async def abort_at_acknowledge(env):
    """ABORT taken with the acknowledge wins: the run ends untaken; one edge later it is taken."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0xACC)
    for offset in (-2, -1, 0):
        start, e0 = await begin_run(env, bus, config)
        abort = e0 + offset
        await bus.write("CMD", lm.CMD_ABORT, edge=abort)
        await env.cycles(12)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        label = f"abort at e0{offset:+d}"
        taken = offset >= 0
        assert all(edges[e].test_mode == int(taken) for e in range(abort + 3, abort + 12)), (
            f"{label}: test_mode_o {edges[abort + 3].test_mode}, taken {taken}")
        pulses = [edges[e].pulse for e in range(abort + 2, abort + 12)]
        assert pulses == [0 if taken else 1] * len(pulses), f"{label}: scan clock {pulses}"
        assert edges[abort + 3].quiesce_req == 0, f"{label}: quiesce_req_o still high"
        status = await env.read("STATUS")
        cycles = await env.read("CYCLES_LO")
        expected = lm.STATUS_DONE | lm.STATUS_ABORTED | (lm.STATUS_TEST_MODE if taken else 0)
        assert status == expected, f"{label}: STATUS 0x{status:x}, expected 0x{expected:x}"
        assert cycles == (abort + 2 - e0 if taken else 0), f"{label}: CYCLES {cycles}"
        assert level(dut.test_mode_o) == int(taken)
    await run_after(env, 0xACD, "run after the aborts")


@lbist_test()
async def abort_in_compare(env):
    """ABORT at the last unload edge aborts; at E+1 it comes too late and the run passes."""
    bus = TimedApb(env)
    config = run_config(env, 0xC0C0)
    last = phase_points(config)[-1][1]
    await check_abort(env, bus, config, last, "last unload edge")

    start, e0 = await begin_run(env, bus, config)
    await bus.write("CMD", lm.CMD_ABORT, edge=e0 + last + 1)
    await env.cycles(10)
    records = await env.edge_log_stop()
    env.model.run(config.seed, config.patterns, config.shift_len, config.divider, config.capture,
                  config.settle, config.mask)
    check_schedule_until(records, e0, config, last + 2)
    status = await env.read("STATUS")
    expected = lm.STATUS_DONE | lm.STATUS_PASS | lm.STATUS_TEST_MODE
    assert status == expected, f"abort at E+1: STATUS 0x{status:x}, expected 0x{expected:x}"
    cycles = await env.read("CYCLES_LO")
    assert cycles == config.cycles(), f"abort at E+1: CYCLES {cycles}"
    await run_after(env, 0xC0C1, "run after an abort at E+1")


# -----------------------------------------------------------------------------
# Core reset
# -----------------------------------------------------------------------------
async def core_reset_at(env, edge, high, cycles=5):
    """Core reset asserted after edge ``edge``: in its high phase or its low phase.

    Returns the edge after which the pin rises.
    """
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if env.edge >= edge - 1:
            break
    assert env.edge == edge - 1, f"core reset for edge {edge} missed"
    await RisingEdge(dut.clk_i)
    await Timer(300 if high else 1100, unit="ps")
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    release = env.edge
    env.model.core_reset()
    return release


@lbist_test()
async def core_reset_each_phase(env):
    """Core reset in every phase: no cut pulse, slice held, reset values, an access at once."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0xC02E)
    points = [("quiesce wait", None)] + phase_points(config) + [("compare", None)]

    async def body(index, name, point):
        start, e0 = await begin_run(env, bus, config)
        if name == "quiesce wait":
            edge = start + 4
        elif name == "compare":
            edge = e0 + config.cycles() - 1
        else:
            edge = e0 + point
        taken = name != "quiesce wait"
        release = await core_reset_at(env, edge, high=bool(index % 2 == 0))
        label = f"core reset in {name} after edge {edge}"

        # First access: setup in the first cycle after the block's reset ends
        first = await bus.read("STATUS", edge=release + 4)
        assert first.edge == release + 4 and first.err == 0, (
            f"{label}: first read performed at {first.edge}, expected {release + 4}")
        status = lm.STATUS_TEST_MODE if taken else 0
        assert first.rdata == status, f"{label}: STATUS 0x{first.rdata:x}, expected 0x{status:x}"
        await env.cycles(10)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        # The pin falls after ``edge`` and the reset takes effect CORE_RESET_EDGES later
        for record in records:
            if record.edge <= edge + CORE_RESET_EDGES:
                continue
            assert record.scan_en == 0 and record.quiesce_req == 0, (
                f"{label}: scan_en_o or quiesce_req_o high at edge {record.edge}")
            assert record.test_mode == int(taken), f"{label}: test_mode_o at edge {record.edge}"
            if record.edge > edge + CORE_RESET_EDGES + 1:
                assert record.pulse == int(not taken), (
                    f"{label}: scan pulse {record.pulse} at edge {record.edge}")
        values = await read_all(env)
        check_reset_values(values, status=status, what=f"{label}: ")
        for port in ("irq_o", "lbist_done_o", "lbist_pass_o"):
            assert level(getattr(dut, port)) == 0, f"{label}: {port} high"

        # The slice reset gives the clock back; a run then matches the model
        await env.slice_reset()
        assert level(dut.test_mode_o) == 0
        await run_after(env, 0xC100 + index, f"run after {label}")

    await every_phase(env, points, body)


@lbist_test()
async def tap_access_across_core_reset(env):
    """A TAP write pending across a core reset ends with the error status and is not performed."""
    dut = env.dut
    tap = await env.tap_init()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await tap.reg_scan(REG["SEED_LO"], 0x0DDBA11, write=1, issue=1)
    _, done, _ = await tap.reg_scan()
    assert done == 0, "TAP access done while the core is in reset"
    await ClockCycles(dut.clk_i, 20)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    released = env.edge
    env.model.core_reset()

    # The instruction is kept, so this scan reaches Capture-DR at its second TCK edge
    async def capture_edge():
        await RisingEdge(dut.tck_i)
        await RisingEdge(dut.tck_i)
        return env.edge

    watcher = cocotb.start_soon(capture_edge())
    tap.jtag.explict_ir = False
    _, done, _ = await tap.reg_scan()
    tap.jtag.explict_ir = True
    captured = await watcher
    rdata, err = await tap.result()
    assert err == 1, "access pending across the core reset completed without the error status"
    dut._log.info(f"first capture {captured - released} cycles after the release")
    assert captured - released < 64, "first capture too late to see the access still open"
    assert done == 0, f"TAP access done {captured - released} cycles after the reset ended"
    assert await env.read("SEED_LO") == RESET_VALUE["SEED_LO"], "pending TAP write was performed"

    # The next access is performed normally
    err = await tap.write(REG["SEED_LO"], 0x0DDBA11)
    assert err == 0
    assert await env.read("SEED_LO") == 0x0DDBA11


# -----------------------------------------------------------------------------
# Slice reset and TAP reset
# -----------------------------------------------------------------------------
async def slice_reset_at(env, edge, cycles=4):
    """Slice reset falling in the cycle that ends at ``edge``; returns the release edge."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if env.edge >= edge - 1:
            break
    assert env.edge == edge - 1, f"slice reset for edge {edge} missed"
    dut.slice_rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.slice_rst_ni.value = 1
    env.model.slice_reset()
    return env.edge


@lbist_test()
async def slice_reset_each_phase(env):
    """Slice reset in every phase: SLICE_RESET within four edges and the functional clock at once.

    A reset that falls after the last unload edge leaves the run's own outcome.
    """
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0x511CE)
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle)
    activity = {step.edge: step.misr for step in schedule}
    points = [("quiesce wait", None)] + phase_points(config) + [("compare", None)]

    async def body(index, name, point):
        start, e0 = await begin_run(env, bus, config, irq_enable=lm.IRQ_ERROR)
        if name == "quiesce wait":
            fall = start + 4
        elif name == "compare":
            fall = e0 + config.cycles() - 1
        else:
            fall = e0 + point
        label = f"slice reset in {name} at edge {fall}"
        after_last = name == "compare"
        before_misr = None
        if fall > e0:
            model = env.model
            advance(model, config, fall - 1 - e0)
            window = range(fall - e0 - 1, fall - e0 + 5)
            if all(activity.get(k, "hold") == "hold" for k in window):
                before_misr = model.misr
        release = await slice_reset_at(env, fall)
        first = await bus.read("STATUS", edge=release + 4)
        assert first.edge == release + 4 and first.err == 0, (
            f"{label}: first read performed at {first.edge}")
        expected = lm.STATUS_DONE | (lm.STATUS_PASS if after_last else lm.STATUS_ERROR)
        assert first.rdata == expected, f"{label}: STATUS 0x{first.rdata:x}, expected 0x{expected:x}"
        await env.cycles(6)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        assert edges[fall].test_mode == 0, f"{label}: test_mode_o high in the cycle of the fall"
        pulses = [edges[e].pulse for e in range(fall, release + 8)]
        assert all(pulses), f"{label}: functional clock not back at once: {pulses}"
        for edge in range(fall + 4, release + 8):
            assert edges[edge].scan_en == 0 and edges[edge].quiesce_req == 0, (
                f"{label}: scan_en_o or quiesce_req_o high at edge {edge}")
        rise = irq_rise(records, fall)
        if after_last:
            assert rise is None, f"{label}: error interrupt at edge {rise} after a complete run"
        else:
            assert rise is not None and rise <= fall + 5, f"{label}: interrupt for edge {rise}"

        values = await read_all(env, ["ERROR", "IRQ_STATUS", "MODE", "CYCLES_LO",
                                      "PATTERNS_DONE", "MISR_LO", "MISR_HI"])
        error = lm.ERROR_NONE if after_last else lm.ERROR_SLICE_RESET
        assert values["ERROR"] == error and values["MODE"] == lm.MODE_LBIST, (
            f"{label}: ERROR {values['ERROR']}, MODE {values['MODE']}")
        irq = lm.IRQ_DONE if after_last else lm.IRQ_DONE | lm.IRQ_ERROR
        assert values["IRQ_STATUS"] == irq, f"{label}: IRQ_STATUS 0x{values['IRQ_STATUS']:x}"
        cycles = values["CYCLES_LO"]
        if after_last:
            assert cycles == config.cycles(), f"{label}: CYCLES {cycles}"
        elif fall <= e0:
            assert cycles == 0, f"{label}: CYCLES {cycles} before e0"
        else:
            assert fall - e0 <= cycles <= fall + 3 - e0, f"{label}: CYCLES {cycles}"
        if before_misr is not None:
            misr = values["MISR_LO"] | (values["MISR_HI"] << 32)
            assert misr == before_misr, f"{label}: MISR 0x{misr:016x}, model 0x{before_misr:016x}"

        # The LFSR's value after the cut is not given, so the model takes it as unknown
        env.model.lfsr = None
        await run_after(env, 0x5200 + index, f"run after {label}")

    await every_phase(env, points, body)


@lbist_test()
async def slice_reset_functional_mode(env):
    """A slice reset with no run changes no register; an access right after it completes."""
    dut = env.dut
    bus = TimedApb(env)
    for mode in (lm.MODE_FUNCTIONAL, lm.MODE_LBIST):
        await env.write("MODE", mode)
        before = await read_all(env)
        await env.edge_log_start()
        release = await slice_reset_at(env, env.edge + 3)
        first = await bus.read("MODE", edge=release + 4)
        assert (first.edge, first.err, first.rdata) == (release + 4, 0, mode), (
            f"MODE {mode}: first read after the slice reset {first}")
        records = await env.edge_log_stop()
        assert all(r.pulse for r in records), "functional clock stopped by the slice reset"
        after = await read_all(env)
        assert after == before, f"MODE {mode}: registers changed by a slice reset"
        assert level(dut.irq_o) == 0

    # A slice held after a run returns to functional clocking, the outcome stays
    await env.run_and_check(RunConfig(seed=0xF00D, patterns=2, shift_len=env.max_len), "run")
    status = await env.read("STATUS")
    await slice_reset_at(env, env.edge + 3)
    await env.cycles(4)
    after = await env.read("STATUS")
    assert after == status & ~lm.STATUS_TEST_MODE, f"STATUS 0x{status:x} -> 0x{after:x}"
    assert await env.read("ERROR") == lm.ERROR_NONE


@lbist_test()
async def tap_reset_mid_run(env):
    """TAP resets by trst_ni and by TMS during a run: the run goes on; the TAP works after."""
    tap = await env.tap_init()
    await env.slice_reset()
    config = RunConfig(seed=0x7A9, patterns=120, shift_len=env.max_len)
    written = await configure(env, config)
    prediction = env.predict(written)
    start = await env.start_run()
    await env.cycles(200)
    await tap.trst()
    status = await env.read("STATUS")
    assert status & lm.STATUS_BUSY, f"run stopped by a TAP reset, STATUS 0x{status:x}"
    await tap.jtag.reset_fsm(6)
    tap.park()
    idcode = await tap.idcode()
    assert idcode == env.id_code, f"IDCODE 0x{idcode:x} after the TAP reset"
    status = await env.wait_done(config.cycles() + 400)
    outcome = await env.collect(written, prediction, written.expect, status, start)
    env.check(outcome, "run across TAP resets")
    data, err = await tap.read(REG["STATUS"])
    assert err == 0 and data == status, f"TAP read of STATUS 0x{data:x}, APB 0x{status:x}"
    err = await tap.write(REG["IRQ_ENABLE"], lm.IRQ_DONE)
    assert err == 0 and await env.read("IRQ_ENABLE") == lm.IRQ_DONE

# =============================================================================
# test_lbist_edges.py
# Resets off the clock grid and first starts after reset
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from lbist_env import CLK_PERIOD_PS, TCK_PERIOD_PS, RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import REG, T0
from test_lbist_ctl import (
    TapTiming, TimedApb, by_edge, check_reset_values, configure, irq_rise, level, read_all,
)
from test_lbist_ctl_reset import (
    CORE_RESET_EDGES, begin_run, check_schedule_until, run_after, run_config,
)
from test_lbist_tester import TesterBench, compare_strobes

LOW_PHASE_PS = CLK_PERIOD_PS - CLK_PERIOD_PS // 2

# Reset fall relative to the rise of the chosen core edge, in ps
OFFSETS = (-(LOW_PHASE_PS - 1), -(CLK_PERIOD_PS // 4), -1, 1, CLK_PERIOD_PS // 4,
           LOW_PHASE_PS - 1)


# -----------------------------------------------------------------------------
# Timing helpers
# -----------------------------------------------------------------------------
async def at_offset(env, edge, offset):
    """Return at the rise of core edge ``edge`` plus ``offset`` ps."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if env.edge >= edge - 1:
            break
    assert env.edge == edge - 1, f"edge {edge} missed at edge {env.edge}"
    if offset < 0:
        await Timer(LOW_PHASE_PS + offset, unit="ps")
    else:
        await RisingEdge(dut.clk_i)
        await Timer(offset, unit="ps")


def first_edge_after(edge, offset):
    """First core edge that rises after a fall at ``edge`` plus ``offset``."""
    return edge if offset < 0 else edge + 1


def first_edge_after_core_reset(edge, offset):
    """First core edge that shows a core reset whose pin falls at ``edge`` plus ``offset``.

    The reset takes effect at the second edge after the fall, which is still a normal edge.
    """
    return first_edge_after(edge, offset) + CORE_RESET_EDGES


async def release_pin(env, pin, cycles):
    """Hold ``pin`` low for ``cycles`` edges, raise it 100 ps after an edge; returns that edge."""
    await ClockCycles(env.dut.clk_i, cycles)
    await Timer(100, unit="ps")
    pin.value = 1
    return env.edge


def monitor_errors(env):
    return int(env.dut.clock_errors_o.value)


def label_of(name, edge_name, offset):
    return f"{name} at {edge_name}{offset:+d} ps"


async def every_case(env, cases, body):
    """Run ``body`` for every case and report all that fail."""
    failures = []
    for case in cases:
        before = monitor_errors(env)
        try:
            await body(*case)
            errors = monitor_errors(env) - before
            assert errors == 0, f"clock monitor saw {errors} errors"
        except AssertionError as error:
            text = f"{case}: {error}".splitlines()[0]
            failures.append(text)
            env.dut._log.error(text)
            env.dut.rst_ni.value = 1
            env.dut.trst_ni.value = 1
            env.dut.slice_rst_ni.value = 1
            await env.cycles(8)
            await env.slice_reset()
            env.model.lfsr = None
    assert not failures, f"{len(failures)} of {len(cases)} cases fail: " + " | ".join(failures)


def log_done_edge(records, after):
    """Edge at which a cause set IRQ_STATUS, from the first cycle with irq_o high."""
    rise = irq_rise(records, after)
    return None if rise is None else rise - 2


# -----------------------------------------------------------------------------
# Points of an LBIST run, counted from e0 (None is in the quiesce wait)
# -----------------------------------------------------------------------------
def run_points(config):
    step = config.shift_len * config.divider
    capture = T0 + step + config.settle + 1
    return [
        ("quiesce wait", None),
        ("e0", 0),
        ("e0+1", 1),
        ("e0+2", 2),
        ("e0+3", 3),
        ("shift", T0 + 3 * config.divider),
        ("first capture", capture),
        ("last capture", capture + config.capture - 1),
    ]


def run_cases(config, core=False):
    """Cases of every point; a core reset also at e0-2 and e0-1, whose effect is two edges late."""
    points = run_points(config)
    if core:
        points = points[:1] + [("e0-2", -2), ("e0-1", -1)] + points[1:]
    return [(name, point, offset) for name, point in points for offset in OFFSETS]


def point_edge(start, e0, point):
    return start + 4 if point is None else e0 + point


# -----------------------------------------------------------------------------
# Core reset off the grid in a run
# -----------------------------------------------------------------------------
def before_take(point, offset):
    """The reset takes effect at the acknowledge edge e0: its pin falls after e0-2 and before
    e0-1 rises."""
    return (point, offset > 0) in ((-2, True), (-1, False))


async def core_reset_run_cases(env, window, cases=None):
    """Core resets in a run, the cases of ``window`` or ``cases`` (name, point, offset)."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0xC0DE5)
    count = [0]

    async def body(name, point, offset):
        start, e0 = await begin_run(env, bus, config)
        edge = point_edge(start, e0, point)
        label = label_of(f"core reset in {name}", f"edge {edge}", offset)
        await at_offset(env, edge, offset)
        dut.rst_ni.value = 0
        release = await release_pin(env, dut.rst_ni, 5)
        env.model.core_reset()
        first_after = first_edge_after_core_reset(edge, offset)
        # The slice is taken at e0+1, so a reset before that edge leaves it functional
        taken = point is not None and first_after > e0 + 1

        first = await bus.read("STATUS", edge=release + 4)
        status = lm.STATUS_TEST_MODE if taken else 0
        assert (first.edge, first.err) == (release + 4, 0), f"{label}: first read {first}"
        await env.cycles(10)
        records = await env.edge_log_stop()
        edges = by_edge(records)

        # Held or functional, never a stopped clock on an untaken slice
        after = [(r.pulse, r.test_mode) for r in records if r.edge >= max(first_after, e0 + 2)]
        assert len(set(after)) == 1 and after[0] in ((0, 1), (1, 0)), (
            f"{label}: scan pulse and test_mode_o after the reset {sorted(set(after))}")
        assert first.rdata == status, (
            f"{label}: STATUS 0x{first.rdata:x}, expected 0x{status:x} (slice "
            f"{'held' if after[0] == (0, 1) else 'functional'} after the reset)")

        # Before the reset: the run as scheduled
        if point is not None and first_after - 1 > e0:
            check_schedule_until(records, e0, config, first_after - 1 - e0)
        for edge_number in range(start, min(first_after, e0 + 1)):
            assert edges[edge_number].pulse == 1, (
                f"{label}: no functional pulse at edge {edge_number}")

        # After it: held with no pulse, or functional at every edge
        for record in records:
            if record.edge < first_after:
                continue
            assert record.scan_en == 0 and record.quiesce_req == 0, (
                f"{label}: scan_en_o or quiesce_req_o high at edge {record.edge}")
            assert record.pulse == int(not taken), (
                f"{label}: scan pulse {record.pulse} at edge {record.edge}, taken {taken}")
            if taken and record.edge >= max(first_after, e0 + 2):
                assert record.test_mode == 1, f"{label}: test_mode_o low at edge {record.edge}"
            if not taken:
                assert record.test_mode == 0, f"{label}: test_mode_o high at edge {record.edge}"
        values = await read_all(env)
        check_reset_values(values, status=status, what=f"{label}: ")
        for port in ("irq_o", "lbist_done_o", "lbist_pass_o"):
            assert level(getattr(dut, port)) == 0, f"{label}: {port} high"

        await env.slice_reset()
        count[0] += 1
        if count[0] % 6 == 0:
            await run_after(env, 0xC500 + count[0], f"run after {label}")

    if cases is None:
        cases = [case for case in run_cases(config, core=True)
                 if before_take(case[1], case[2]) == window]
    await every_case(env, cases, body)
    await run_after(env, 0xC5FF, "run after every core reset")


@lbist_test(test_clock=False)
async def core_reset_off_grid_in_run(env):
    """Core reset at sub-cycle offsets in each run phase: held or functional slice, no cut pulse,
    reset values, an access in the first cycle, then a run that matches the model."""
    await core_reset_run_cases(env, window=False)


@lbist_test(test_clock=False)
async def core_reset_after_acknowledge(env):
    """Core reset that takes effect at the acknowledge edge e0, its pin falling after e0-2 and
    before e0-1: the slice would have been taken at e0+1, so it keeps its functional clock."""
    await core_reset_run_cases(env, window=True)


# -----------------------------------------------------------------------------
# Slice reset off the grid in a run
# -----------------------------------------------------------------------------
def check_slice_reset_end(label, records, first_after, e0, values, release):
    """Outcome of a slice reset in a run: SLICE_RESET within four edges, functional clock."""
    edges = by_edge(records)
    assert records[-1].edge >= release + 8, f"{label}: edge log ends at {records[-1].edge}"
    for edge in range(first_after, release + 8):
        assert edges[edge].pulse == 1, f"{label}: no functional pulse at edge {edge}"
        assert edges[edge].test_mode == 0, f"{label}: test_mode_o high at edge {edge}"
    for edge in range(first_after + 4, release + 8):
        assert edges[edge].scan_en == 0 and edges[edge].quiesce_req == 0, (
            f"{label}: scan_en_o or quiesce_req_o high at edge {edge}")
    done = log_done_edge(records, first_after - 1)
    assert done is not None, f"{label}: no error interrupt"
    assert first_after + 1 <= done <= first_after + 3, (
        f"{label}: DONE at edge {done}, the fall seen at {first_after + 1}, "
        f"latest {first_after + 3}")
    expected = lm.STATUS_DONE | lm.STATUS_ERROR
    assert values["STATUS"] == expected, (
        f"{label}: STATUS 0x{values['STATUS']:x}, expected 0x{expected:x}")
    assert values["ERROR"] == lm.ERROR_SLICE_RESET, f"{label}: ERROR {values['ERROR']}"
    assert values["IRQ_STATUS"] == lm.IRQ_DONE | lm.IRQ_ERROR, (
        f"{label}: IRQ_STATUS 0x{values['IRQ_STATUS']:x}")
    assert values["MODE"] == lm.MODE_LBIST, f"{label}: MODE {values['MODE']}"
    cycles = values["CYCLES_LO"]
    expected_cycles = done - e0 if e0 is not None and done >= e0 else 0
    assert cycles == expected_cycles, f"{label}: CYCLES {cycles}, expected {expected_cycles}"
    return done


@lbist_test(test_clock=False)
async def slice_reset_off_grid_in_run(env):
    """Slice reset at sub-cycle offsets in each run phase: test_mode_o low at once, the
    functional clock from the next edge, SLICE_RESET within four edges."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0x5EC7)
    count = [0]

    async def body(name, point, offset):
        start, e0 = await begin_run(env, bus, config, irq_enable=lm.IRQ_ERROR)
        edge = point_edge(start, e0, point)
        label = label_of(f"slice reset in {name}", f"edge {edge}", offset)
        await at_offset(env, edge, offset)
        dut.slice_rst_ni.value = 0
        await Timer(1, unit="ps")
        assert level(dut.test_mode_o) == 0, f"{label}: test_mode_o not low at once"
        release = await release_pin(env, dut.slice_rst_ni, 4)
        env.model.slice_reset()
        env.model.lfsr = None
        first_after = first_edge_after(edge, offset)

        first = await bus.read("STATUS", edge=release + 4)
        assert (first.edge, first.err) == (release + 4, 0), f"{label}: first read {first}"
        await env.cycles(6)
        records = await env.edge_log_stop()
        values = await read_all(env, ["STATUS", "ERROR", "IRQ_STATUS", "MODE", "CYCLES_LO"])
        check_slice_reset_end(label, records, first_after, None if point is None else e0, values,
                              release)
        assert first.rdata == values["STATUS"], f"{label}: first STATUS 0x{first.rdata:x}"

        count[0] += 1
        if count[0] % 6 == 0:
            await run_after(env, 0x5E00 + count[0], f"run after {label}")

    await every_case(env, run_cases(config), body)
    await run_after(env, 0x5EFF, "run after every slice reset")


# -----------------------------------------------------------------------------
# TAP reset off the grid in a run
# -----------------------------------------------------------------------------
async def tap_reset_pulse(env, tap, periods=3):
    """``trst_ni`` low for a few TCK periods, then both sides of the TAP in Test-Logic-Reset."""
    dut = env.dut
    dut.trst_ni.value = 0
    dut.tms_i.value = 1
    await Timer(periods * TCK_PERIOD_PS, unit="ps")
    dut.trst_ni.value = 1
    await Timer(TCK_PERIOD_PS, unit="ps")
    tap.jtag.tx_fsm.reset_state()
    tap.jtag.rx_fsm.reset_state()
    await tap.jtag.reset_fsm(6)
    tap.park()


@lbist_test(test_clock=False)
async def tap_reset_off_grid_in_run(env):
    """TAP reset at sub-cycle offsets in each run phase: the run goes on and matches the model."""
    dut = env.dut
    bus = TimedApb(env)
    tap = await env.tap_init()
    config = run_config(env, 0x7A90)
    count = [0]

    async def body(name, point, offset):
        start, e0 = await begin_run(env, bus, config)
        prediction = env.predict(config)
        edge = point_edge(start, e0, point)
        label = label_of(f"TAP reset in {name}", f"edge {edge}", offset)
        await at_offset(env, edge, offset)
        await tap_reset_pulse(env, tap)
        status = await env.wait_done(config.cycles() + 200)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        assert all(edges[e].pulse == 1 for e in range(start, e0 + 2)), (
            f"{label}: functional clock lost before the hand-over")
        check_schedule_until(records, e0, config, config.cycles())
        outcome = await env.collect(config, prediction, prediction.signature, status, start)
        env.check(outcome, label)
        count[0] += 1
        if count[0] % 6 == 0:
            idcode = await tap.idcode()
            assert idcode == env.id_code, f"{label}: IDCODE 0x{idcode:x}"

    points = run_cases(config)
    await every_case(env, points, body)
    rdata, err = await tap.read(REG["STATUS"])
    assert err == 0 and rdata & lm.STATUS_PASS, f"TAP read after the resets 0x{rdata:x} err {err}"


# -----------------------------------------------------------------------------
# Tester mode entry, exit and capture burst
# -----------------------------------------------------------------------------
class TesterEdges:
    """TAP mode writes on a fixed phase of the TCK grid, so their performed edge repeats."""

    def __init__(self, env):
        self.env = env
        self.timing = TapTiming(env)
        self.natural = None
        self.bench = None

    async def setup(self):
        await self.env.tap_init()
        self.bench = TesterBench(self.env)
        await self.timing.learn_grid()
        await self.env.slice_reset()
        await self.env.edge_log_start()
        base = await self.timing.align()
        await self.env.tap.reg_scan(REG["MODE"], lm.MODE_COMPRESSED, write=1, issue=1)
        _, err = await self.env.tap.result()
        assert err == 0, "TAP write of compressed mode refused"
        await self.env.cycles(4)
        records = await self.env.edge_log_stop()
        taken = [r.edge for r in records if r.test_mode == 1]
        assert taken, "tester mode entry never took the slice"
        self.natural = taken[0] - 2 - base
        await self.leave()

    async def leave(self):
        """Back to functional and a reset slice, with a fresh tester bench."""
        env = self.env
        await env.cycles(12)
        if await env.read("MODE") != lm.MODE_FUNCTIONAL:
            assert await env.tap.write(REG["MODE"], lm.MODE_FUNCTIONAL) == 0
        await env.slice_reset()
        self.bench = TesterBench(env)
        self.bench.model.lfsr = None

    async def mode_write(self, mode, inject, target, offset):
        """TAP write of ``mode`` performed at w; ``inject`` runs at w + ``target`` + ``offset``.

        Returns w and the injector's result. The TAP status is not polled.
        """
        env = self.env
        base = await self.timing.align()
        write = base + self.natural

        async def injector():
            await at_offset(env, write + target, offset)
            return await inject()

        task = cocotb.start_soon(injector())
        await env.tap.reg_scan(REG["MODE"], mode, write=1, issue=1)
        return write, await task


def tester_cases(kind):
    points = [("entry", 1), ("entry", 3), ("entry", 4), ("exit", 1), ("exit", 3)]
    if kind == "core":
        # A core reset whose pin falls before w-1 takes effect at w, before the take at w+1
        points = [("entry", -1)] + points
    return [(name, target, offset) for name, target in points for offset in OFFSETS]


async def core_reset_now(env):
    env.dut.rst_ni.value = 0
    release = await release_pin(env, env.dut.rst_ni, 5)
    env.model.core_reset()
    return release


async def slice_reset_now(env):
    env.dut.slice_rst_ni.value = 0
    await Timer(1, unit="ps")
    low = level(env.dut.test_mode_o)
    release = await release_pin(env, env.dut.slice_rst_ni, 4)
    env.model.slice_reset()
    return release, low


async def mode_change_with_reset(env, tester, kind, name, target, offset):
    """One tester mode entry or exit with a reset of ``kind`` near w + ``target``."""
    dut = env.dut
    bus = TimedApb(env)
    tap = env.tap
    bench = tester.bench
    if name == "exit":
        await bench.enter(lm.MODE_COMPRESSED)
        await env.cycles(12)
    mode = lm.MODE_COMPRESSED if name == "entry" else lm.MODE_FUNCTIONAL
    await env.edge_log_start()
    if kind == "core":
        inject = lambda: core_reset_now(env)  # noqa: E731
    elif kind == "slice":
        inject = lambda: slice_reset_now(env)  # noqa: E731
    else:
        inject = lambda: tap_reset_pulse(env, tap)  # noqa: E731
    write, result = await tester.mode_write(mode, inject, target, offset)
    label = label_of(f"{kind} reset in {name}", f"w+{target}", offset)
    first_after = first_edge_after(write + target, offset)
    if kind == "core":
        first_after = first_edge_after_core_reset(write + target, offset)
    # The slice is taken at w+1, so a core reset in effect before that edge leaves it functional
    taken = kind != "core" or name != "entry" or first_after > write + 1
    await env.cycles(8)

    if kind == "core":
        release = result
        first = await bus.read("STATUS", edge=max(release + 4, bus.earliest()))
        assert first.err == 0, f"{label}: STATUS read after the core reset {first}"
        _, err = await tap.result()
        dut._log.info(f"{label}: TAP status of the cut write {err}")
    elif kind == "slice":
        release, low = result
        assert low == 0, f"{label}: test_mode_o not low at once"
        _, err = await tap.result()
        assert err == 0, f"{label}: TAP mode write did not complete normally"
    else:
        release = None
    await env.cycles(4)
    records = await env.edge_log_stop()
    edges = by_edge(records)
    last = records[-1].edge

    # Held or functional, never a stopped clock on an untaken slice
    if kind == "core":
        after = {(r.pulse, r.test_mode) for r in records if r.edge >= write + 2}
        assert after in ({(0, 1)}, {(1, 0)}), (
            f"{label}: scan pulse and test_mode_o after the reset {sorted(after)}")
        status = lm.STATUS_TEST_MODE if taken else 0
        assert first.rdata == status, (
            f"{label}: STATUS 0x{first.rdata:x} after the core reset, slice "
            f"{'held' if after == {(0, 1)} else 'functional'}")

    # test_mode_o rises after w+1, which also confirms the edge w
    if name == "entry" and (kind == "tap" or first_after >= write + (3 if kind == "slice" else 2)):
        assert (edges[write + 1].test_mode, edges[write + 2].test_mode) == (0, 1), (
            f"{label}: test_mode_o does not rise after w+1 = {write + 1}")

    # Scan clock and test_mode_o edge by edge
    if name == "entry":
        assert all(edges[e].pulse == 1 for e in range(write - 4, write + 1)), (
            f"{label}: functional clock lost before the entry")
    for edge in range(write + 2, last + 1):
        record = edges[edge]
        if (kind == "slice" and edge >= first_after) or not taken:
            assert record.pulse == 1 and record.test_mode == 0, (
                f"{label}: edge {edge} pulse {record.pulse} test_mode_o {record.test_mode}, "
                "functional clock expected")
        else:
            assert record.pulse == 0 and record.test_mode == 1, (
                f"{label}: edge {edge} pulse {record.pulse} test_mode_o {record.test_mode}, "
                "held slice expected")
        assert record.scan_en == 0, f"{label}: scan_en_o high at edge {edge}"
    if not taken:
        assert edges[write + 1].pulse == 1, f"{label}: functional pulse lost at w+1"

    mode_now = await env.read("MODE")
    expected_mode = mode if kind == "tap" else lm.MODE_FUNCTIONAL
    assert mode_now == expected_mode, f"{label}: MODE {mode_now}, expected {expected_mode}"
    assert await env.read("ERROR") == lm.ERROR_NONE

    # The tester path still works after a TAP reset in an entry
    if kind == "tap":
        if name == "entry":
            bench.mode = lm.MODE_COMPRESSED
            rng = random.Random(offset + 100 * target)
            data = [rng.getrandbits(8) for _ in range(bench.longest + 8)]
            seen, expected = await bench.pattern(data)
            compare_strobes(seen, expected, f"{label}: pattern")
            await bench.capture()
    bench.mode = mode_now
    await tester.leave()


def before_entry_takes(name, target, offset):
    return name == "entry" and target == -1 and offset < 0


async def tester_mode_change_resets(env, kind, window=False):
    tester = TesterEdges(env)
    await tester.setup()

    async def body(name, target, offset):
        await mode_change_with_reset(env, tester, kind, name, target, offset)

    cases = [case for case in tester_cases(kind) if before_entry_takes(*case) == window]
    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def core_reset_in_tester_mode_change(env):
    """Core reset at sub-cycle offsets after w-1, at w+1, w+3 and w+4 of a tester mode entry and at
    w+1 and w+3 of an exit: the slice stays held with no pulse, MODE functional."""
    await tester_mode_change_resets(env, "core")


@lbist_test(test_clock=False)
async def core_reset_before_entry_edge(env):
    """Core reset that takes effect at the edge w at which a tester mode is written, its pin
    falling between w-2 and w-1: the slice would have been taken at w+1, so it stays functional,
    with MODE functional."""
    await tester_mode_change_resets(env, "core", window=True)


@lbist_test(test_clock=False)
async def slice_reset_in_tester_mode_change(env):
    """Slice reset at sub-cycle offsets in a tester mode entry and exit: the functional clock at
    once and MODE functional."""
    await tester_mode_change_resets(env, "slice")


@lbist_test(test_clock=False)
async def tap_reset_in_tester_mode_change(env):
    """TAP reset at sub-cycle offsets in a tester mode entry and exit: the mode change goes on,
    and after an entry a compressed pattern matches the model."""
    await tester_mode_change_resets(env, "tap")


async def burst_with_reset(env, tester, kind, target, offset):
    """A capture burst with a reset of ``kind`` near edge a + ``target``."""
    dut = env.dut
    bus = TimedApb(env)
    bench = tester.bench
    settle, capture = bench.settle, bench.capture_count
    await bench.enter(lm.MODE_COMPRESSED)
    rng = random.Random(0xB0 + target * 7 + offset)
    data = [rng.getrandbits(8) for _ in range(bench.longest + 8)]
    seen, expected = await bench.pattern(data)
    compare_strobes(seen, expected, "pattern before the burst")

    await env.edge_log_start()
    bench.driver.enable.value = 0
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ps")
    a = env.edge
    label = label_of(f"{kind} reset in a capture burst", f"a+{target}", offset)
    await at_offset(env, a + target, offset)
    first_after = first_edge_after(a + target, offset)
    if kind == "core":
        first_after = first_edge_after_core_reset(a + target, offset)
    burst = list(range(a + settle + 3, a + settle + capture + 3))
    if kind == "core":
        release = await core_reset_now(env)
    elif kind == "slice":
        release, low = await slice_reset_now(env)
        assert low == 0, f"{label}: test_mode_o not low at once"
    else:
        await tap_reset_pulse(env, env.tap, periods=1)
        release = None
    # The window outlasts the protocol's G + K + 10 cycles
    while True:
        await FallingEdge(dut.clk_i)
        if env.edge >= a + settle + capture + 12:
            break
    bench.enable_high = False
    records = await env.edge_log_stop()
    edges = by_edge(records)
    for edge in range(a, records[-1].edge + 1):
        record = edges[edge]
        if kind == "slice" and edge >= first_after:
            wanted = (1, 0)
        elif kind != "tap" and edge >= first_after:
            wanted = (0, 1)
        else:
            wanted = (int(edge in burst), 1)
        assert (record.pulse, record.test_mode) == wanted, (
            f"{label}: edge a{edge - a:+d} pulse {record.pulse} test_mode_o {record.test_mode}, "
            f"expected {wanted}")
        assert record.scan_en == 0, f"{label}: scan_en_o high at edge a{edge - a:+d}"

    if kind == "tap":
        bench.time += 1000
        bench.model.capture_burst(capture, bench.time)
        data = [rng.getrandbits(8) for _ in range(bench.longest + 8)]
        seen, expected = await bench.pattern(data)
        compare_strobes(seen, expected, f"{label}: pattern after the burst")
        await bench.capture()
        assert await env.read("MODE") == lm.MODE_COMPRESSED
    else:
        if kind == "core":
            first = await bus.read("MODE", edge=max(release + 4, bus.earliest()))
            assert first.rdata == lm.MODE_FUNCTIONAL, f"{label}: MODE {first.rdata}"
        assert await env.read("MODE") == lm.MODE_FUNCTIONAL, f"{label}: tester mode kept"
        bench.mode = lm.MODE_FUNCTIONAL
        bench.driver.park()
    await tester.leave()


async def tester_burst_resets(env, kind, cases_of=None):
    """Resets of ``kind`` in a capture burst; ``cases_of(bench)`` gives (target, offset) cases."""
    tester = TesterEdges(env)
    await env.tap_init()
    tester.bench = TesterBench(env)
    bench = tester.bench
    targets = (2, bench.settle + 3, bench.settle + bench.capture_count + 2,
               bench.settle + bench.capture_count + 5)
    cases = [(target, offset) for target in targets for offset in OFFSETS]
    if cases_of is not None:
        cases = cases_of(bench)

    async def body(target, offset):
        await burst_with_reset(env, tester, kind, target, offset)

    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def core_reset_in_capture_burst(env):
    """Core reset at sub-cycle offsets around a+2, the first and last burst pulse and a+G+K+5:
    the burst stops with no cut pulse and the slice stays held."""
    await tester_burst_resets(env, "core")


@lbist_test(test_clock=False)
async def slice_reset_in_capture_burst(env):
    """Slice reset at sub-cycle offsets in a capture burst: the functional clock at once."""
    await tester_burst_resets(env, "slice")


@lbist_test(test_clock=False)
async def tap_reset_in_capture_burst(env):
    """TAP reset at sub-cycle offsets in a capture burst: the burst is exact and the next pattern
    matches the model."""
    await tester_burst_resets(env, "tap")


# -----------------------------------------------------------------------------
# First start after each reset
# -----------------------------------------------------------------------------
def boot_config():
    """The harness's boot parameters, which the suite passes as plusargs as well."""
    args = cocotb.plusargs

    def number(name):
        return int(str(args[name]), 0)

    return RunConfig(seed=number("boot_seed"), patterns=number("boot_patterns"),
                     shift_len=number("boot_shift_len"), divider=number("boot_divider"),
                     capture=number("boot_capture"), settle=number("boot_settle"),
                     timeout=number("boot_timeout"))


def check_start(label, records, take, held, config):
    """Handshake skipped exactly when the slice was held at the take; returns e0."""
    edges = by_edge(records)
    requested = [r.edge for r in records if r.edge > take and r.quiesce_req == 1]
    if held:
        assert not requested, f"{label}: quiesce_req_o raised for a held slice at {requested[:3]}"
        e0 = take
    else:
        assert edges[take + 1].quiesce_req == 1, f"{label}: quiesce_req_o not raised after {take}"
        acks = [r.edge for r in records if r.edge > take and r.quiesce_ack == 1]
        assert acks, f"{label}: no acknowledge"
        e0 = acks[0]
    schedule = lm.edge_schedule(config.patterns, config.shift_len, config.divider,
                                config.capture, config.settle, functional=not held)
    wrong = [f"e0+{s.edge}" for s in schedule
             if (edges[e0 + s.edge].pulse, edges[e0 + s.edge].scan_en) != (s.pulse, s.scan_en)]
    assert not wrong, f"{label}: run sequence from e0 = {e0} differs at {wrong[:6]}"
    return e0


async def hold_slice(env, held):
    """A held slice from a run, or a functional slice from a slice reset."""
    if held:
        if level(env.dut.test_mode_o) != 1:
            await env.run_and_check(RunConfig(seed=0x4E1D, patterns=1, shift_len=env.max_len),
                                    "run that takes the slice")
    else:
        await env.slice_reset()
    assert level(env.dut.test_mode_o) == int(held)


async def finish_run(env, label, config, prediction, take, held):
    status = await env.wait_done(config.cycles() + config.timeout + 200)
    records = await env.edge_log_stop()
    check_start(label, records, take, held, config)
    outcome = await env.collect(config, prediction, prediction.signature, status, take - 1)
    env.check(outcome, label)


@lbist_test(test_clock=False)
async def start_after_core_reset(env):
    """APB START in the first cycles after a core reset, slice held and functional: a START
    alone is refused with MODE, and after the MODE write the handshake is skipped exactly
    for a held slice."""
    dut = env.dut
    bus = TimedApb(env)
    config = boot_config()

    async def body(held, delay):
        await hold_slice(env, held)
        slice_state = "held" if held else "functional"
        label = f"START {delay} cycles after the MODE write, slice {slice_state}"
        await env.edge_log_start()
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        release = await release_pin(env, dut.rst_ni, 4)
        env.model.core_reset()
        if delay is None:
            label = f"START in the first cycle after a core reset, slice {slice_state}"
            done = await bus.write("CMD", lm.CMD_START, edge=release + 4)
            await env.edge_log_stop()
            assert (done.edge, done.err) == (release + 4, 1), f"{label}: {done}"
            error = await env.read("ERROR")
            status = await env.read("STATUS")
            assert error == lm.ERROR_MODE, f"{label}: ERROR {error}"
            expected = lm.STATUS_ERROR | (lm.STATUS_TEST_MODE if held else 0)
            assert status == expected, f"{label}: STATUS 0x{status:x}, expected 0x{expected:x}"
            return
        mode = await bus.write("MODE", lm.MODE_LBIST, edge=release + 4)
        assert (mode.edge, mode.err) == (release + 4, 0), f"{label}: MODE write {mode}"
        prediction = env.predict(config)
        start = await bus.write("CMD", lm.CMD_START, edge=release + 7 + delay)
        assert (start.edge, start.err) == (release + 7 + delay, 0), f"{label}: START {start}"
        await finish_run(env, label, config, prediction, start.edge + 1, held)
        expect = await env.read64("EXPECT_LO", "EXPECT_HI")
        assert expect == prediction.signature, (
            f"BootExpect 0x{expect:016x} is not the model's 0x{prediction.signature:016x}")

    cases = [(held, delay) for held in (True, False) for delay in (None, 0, 1, 2, 3)]
    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def boot_run_after_core_reset(env):
    """Boot run with the slice held and functional: taken at the edge after the release's first
    edge, the handshake skipped exactly for a held slice, PASS, CYCLES and signature."""
    dut = env.dut
    bus = TimedApb(env)
    config = boot_config()

    async def body(held, repeat):
        await hold_slice(env, held)
        label = f"boot run {repeat}, slice {'held' if held else 'functional'}"
        await env.edge_log_start()
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.boot_en_i.value = 1
        release = await release_pin(env, dut.rst_ni, 4)
        env.model.core_reset()
        prediction = env.predict(config)
        first = await bus.read("STATUS", edge=release + 4)
        assert first.rdata & lm.STATUS_BUSY, f"{label}: STATUS 0x{first.rdata:x} not busy"
        mode = await bus.read("MODE", edge=release + 7)
        assert mode.rdata == lm.MODE_LBIST, f"{label}: MODE {mode.rdata}"
        await finish_run(env, label, config, prediction, release + 4, held)
        assert level(dut.lbist_done_o) == 1 and level(dut.lbist_pass_o) == 1, (
            f"{label}: lbist_done_o {level(dut.lbist_done_o)} lbist_pass_o "
            f"{level(dut.lbist_pass_o)}")
        dut.boot_en_i.value = 0

    cases = [(held, repeat) for held in (True, False) for repeat in (1, 2)]
    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def start_after_slice_reset(env):
    """START performed in each of the first cycles after a slice reset ends: the handshake is
    never skipped. A run taken while the core still sees the reset may end with SLICE_RESET
    before e0, and the outcome is logged."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0x51A7)
    outcomes = []

    async def body(held, delay):
        await hold_slice(env, held)
        written = await configure(env, config, irq_enable=lm.IRQ_DONE)
        label = f"START at r+{delay} of a slice reset, slice {'held' if held else 'functional'}"
        await env.edge_log_start()
        await FallingEdge(dut.clk_i)
        dut.slice_rst_ni.value = 0
        fall = env.edge + 1
        release_edge = fall + 3
        task = cocotb.start_soon(bus.write("CMD", lm.CMD_START, edge=release_edge + delay))
        release = await release_pin(env, dut.slice_rst_ni, 4)
        assert release == release_edge, f"{label}: pin rose after edge {release}"
        env.model.slice_reset()
        start = await task
        assert start.err == 0, f"{label}: START refused"
        take = start.edge + 1
        status = await env.wait_done(config.cycles() + 400)
        records = await env.edge_log_stop()
        error = await env.read("ERROR")
        in_view = take <= release + 4
        if error == lm.ERROR_SLICE_RESET:
            outcomes.append(f"{label}: SLICE_RESET")
            dut._log.info(outcomes[-1])
            assert in_view, f"{label}: SLICE_RESET for a start after the core's view of the reset"
            cycles = await env.read("CYCLES_LO")
            assert status == lm.STATUS_DONE | lm.STATUS_ERROR and cycles == 0, (
                f"{label}: STATUS 0x{status:x} CYCLES {cycles}")
            env.model.lfsr = None
            return
        outcomes.append(f"{label}: run")
        dut._log.info(outcomes[-1])
        prediction = env.predict(written)
        check_start(label, records, take, False, config)
        outcome = await env.collect(config, prediction, written.expect, status, start.edge)
        env.check(outcome, label)

    cases = [(held, delay) for held in (True, False) for delay in range(1, 8)]
    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def start_after_tap_reset(env):
    """APB START in the first cycles after a TAP reset and a TAP START as its first access: the
    runs match the model and skip the handshake exactly for a held slice."""
    dut = env.dut
    bus = TimedApb(env)
    tap = await env.tap_init()
    config = run_config(env, 0x7A95)

    async def body(held, delay):
        await hold_slice(env, held)
        written = await configure(env, config)
        label = (f"{'TAP START' if delay is None else f'START {delay} cycles'} after a TAP "
                 f"reset, slice {'held' if held else 'functional'}")
        await env.edge_log_start()
        await FallingEdge(dut.clk_i)
        dut.trst_ni.value = 0
        dut.tms_i.value = 1
        cycles = 3 * TCK_PERIOD_PS // CLK_PERIOD_PS
        rise = env.edge + cycles
        task = None
        if delay is not None:
            task = cocotb.start_soon(bus.write("CMD", lm.CMD_START, edge=rise + delay))
        release = await release_pin(env, dut.trst_ni, cycles)
        assert release == rise, f"{label}: pin rose after edge {release}"
        prediction = env.predict(written)
        if delay is None:
            tap.jtag.tx_fsm.reset_state()
            tap.jtag.rx_fsm.reset_state()
            await tap.jtag.reset_fsm(6)
            tap.park()
            await env.edge_log_stop()
            await env.edge_log_start()
            mark = env.edge
            await tap.reg_scan(REG["CMD"], lm.CMD_START, write=1, issue=1)
            _, err = await tap.result()
            assert err == 0, f"{label}: TAP START refused"
            status = await env.wait_done(config.cycles() + 400)
            records = await env.edge_log_stop()
            busy = [r.edge for r in records if r.edge > mark and (r.quiesce_req or r.scan_en)]
            assert busy, f"{label}: no run"
            if held:
                take = [r.edge for r in records if r.scan_en == 1][0] - T0
            else:
                take = busy[0] - 1
            check_start(label, records, take, held, config)
        else:
            start = await task
            assert (start.edge, start.err) == (release + delay, 0), f"{label}: START {start}"
            status = await env.wait_done(config.cycles() + 400)
            records = await env.edge_log_stop()
            check_start(label, records, start.edge + 1, held, config)
        outcome = await env.collect(config, prediction, written.expect, status, 0)
        env.check(outcome, label)
        tap.park()

    cases = [(held, delay) for held in (True, False) for delay in (1, 2, 3, None)]
    await every_case(env, cases, body)


# -----------------------------------------------------------------------------
# Slice reset around the skip decision of a held slice
# -----------------------------------------------------------------------------
async def skip_decision_cases(env, skipped):
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0x5C1D)

    async def body(cycle, offset):
        await hold_slice(env, True)
        written = await configure(env, config, irq_enable=lm.IRQ_ERROR | lm.IRQ_DONE)
        await env.edge_log_start()
        start_edge = env.edge + 12
        take = start_edge + 1
        label = label_of("slice reset", f"take{cycle:+d}", offset)
        task = cocotb.start_soon(bus.write("CMD", lm.CMD_START, edge=start_edge))
        await at_offset(env, take + cycle, offset)
        dut.slice_rst_ni.value = 0
        release = await release_pin(env, dut.slice_rst_ni, 4)
        env.model.slice_reset()
        start = await task
        assert (start.edge, start.err) == (start_edge, 0), f"{label}: START {start}"
        first_after = first_edge_after(take + cycle, offset)
        status = await env.wait_done(config.cycles() + 400)
        await env.cycles(12)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        values = await read_all(env, ["STATUS", "ERROR", "IRQ_STATUS", "MODE", "CYCLES_LO"])
        requested = [r.edge for r in records if r.edge > take and r.quiesce_req == 1]
        loaded = [r.edge for r in records if r.edge > take and r.scan_en == 1]
        env.model.lfsr = None

        # Taken at the first or second edge after the fall, or later: skipped, e0 at the take
        if skipped:
            assert not requested, f"{label}: handshake for a slice taken at edge {take}"
            check_slice_reset_end(label, records, first_after, take, values, release)
            return

        # Earlier: test_mode_o seen low, so the handshake runs on the functional clock
        lost = [e - take for e in range(first_after, take + 10)
                if (edges[e].pulse, edges[e].test_mode) != (1, 0)]
        assert not lost, f"{label}: functional clock or test_mode_o wrong at take{lost}"
        assert requested and requested[0] == take + 1, (
            f"{label}: quiesce_req_o not raised after the take, STATUS 0x{values['STATUS']:x}, "
            f"CYCLES {values['CYCLES_LO']}")
        if values["ERROR"] == lm.ERROR_SLICE_RESET:
            dut._log.info(f"{label}: the run ends with SLICE_RESET before e0")
            assert values["CYCLES_LO"] == 0 and not loaded, (
                f"{label}: CYCLES {values['CYCLES_LO']} of a run ended by the slice reset")
            assert values["STATUS"] == lm.STATUS_DONE | lm.STATUS_ERROR, (
                f"{label}: STATUS 0x{values['STATUS']:x}")
            return
        dut._log.info(f"{label}: the run goes on")
        prediction = env.predict(written)
        check_start(label, records, take, False, config)
        outcome = await env.collect(config, prediction, written.expect, status, start.edge)
        env.check(outcome, label)

    cases = [(cycle, offset) for cycle in range(-5, 3) for offset in (-1, 1)
             if (first_edge_after(cycle, offset) >= -1) == skipped]
    await every_case(env, cases, body)


@lbist_test(test_clock=False)
async def slice_reset_at_skip_decision(env):
    """Slice reset falling so that a START with the slice held is taken at the first or second
    core edge after the fall, or before it: the handshake is skipped, e0 is the take edge, and
    the run ends with SLICE_RESET."""
    await skip_decision_cases(env, skipped=True)


@lbist_test(test_clock=False)
async def slice_reset_before_skip_decision(env):
    """Slice reset falling two or more edges before the take of a START with the slice held:
    the handshake is not skipped. The run either goes on or ends with SLICE_RESET before e0,
    and whichever it does is checked in full and logged."""
    await skip_decision_cases(env, skipped=False)

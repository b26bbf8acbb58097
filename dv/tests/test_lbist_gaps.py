# =============================================================================
# test_lbist_gaps.py
# Cases that the specification left undecided, each against its decision
# =============================================================================
"""One test for each case that a reading of the specification found
undecided, checked against the outcome or the order that
``doc/lbist_interface.rst`` now states and against the reference model:

- ``start_in_slice_reset_window``: section 6.4, the ``DONE`` edge of a
  ``START`` performed while the slice is in reset;
- ``abort_at_slice_reset_edge``: section 6.4, an ``ABORT`` whose ``DONE``
  edge meets the slice reset's first edge, and its neighbours;
- ``misr_after_slice_reset``: section 6.4, the MISR after a run that a slice
  reset ends;
- ``clocking_write_in_burst``: section 7, the edges at which a burst reads
  ``CLOCKING``;
- ``enable_fall_in_burst``: sections 7 and 8, the edges at which a fall of
  ``tester_se_i`` starts a burst again;
- ``mode_change_in_burst``: section 6.5, bypass to compressed in mid-burst
  (``test_lbist_hunt2`` has compressed to bypass);
- ``apb_exit_with_tester_clock``: section 6.5, an APB exit while
  ``test_clk_i`` runs;
- ``tap_reset_after_issue``: section 3.2, a TAP reset between an access's
  issuing TCK edge and the core, for a register write and for a tester mode
  write.
"""

import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lbist_env import ALL_WORD, CLK_PERIOD_PS, TCK_PERIOD_PS, LbistEnv, RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import REG
from test_lbist_ctl import TimedApb, level
from test_lbist_edges_tck import TckAccess, dropped_result
from test_lbist_hunt2 import (
    burst_edges, check_cells, lower_before, lower_enable, model_burst, pulse_edges,
    random_pattern, slice_reset_after,
)
from test_lbist_tester import TesterBench, compare_strobes, scan_pulses


def now_ps():
    return round(get_sim_time("ps"))


def done_edge(records, after):
    """Edge that set DONE: with IRQ_ENABLE.DONE, irq_o is first held high two edges later."""
    for record in records:
        if record.edge > after and record.irq == 1:
            return record.edge - 2
    return None


async def enable_done_irq(env):
    await env.write("IRQ_STATUS", ALL_WORD)
    await env.write("IRQ_ENABLE", lm.IRQ_DONE)


# -----------------------------------------------------------------------------
# START performed while the slice is in reset
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def start_in_slice_reset_window(env):
    """A START taken in the slice-reset window (performed at w, taken at w+1) ends with
    SLICE_RESET at w+3: no pulse, CYCLES and PATTERNS_DONE zero, MISR unchanged, quiesce_req_o
    high only in the cycles that end at w+2 and w+3; one taken at the edge after the window
    runs."""
    bus = TimedApb(env)
    config = RunConfig(seed=0x5EED_0001, patterns=2, shift_len=env.max_len)
    first = await env.run_and_check(config, "run before the window")
    signature = first.model.signature
    # slice_rst_ni falls in the cycle that ends at f and rises in the one that ends at f+12,
    # so the core acts on it at the edges f+2 to f+15
    for taken in (True, False):
        if not taken:
            await env.slice_reset()
        for offset in (1, 2, 8, 14, 15):
            label = f"{'taken' if taken else 'untaken'} slice, START at f+{offset}"
            await env.write("MODE", lm.MODE_LBIST)
            await enable_done_irq(env)
            await FallingEdge(env.dut.clk_i)
            fall = env.edge + 4
            await env.edge_log_start()
            reset = cocotb.start_soon(slice_reset_after(env, fall, cycles=12))
            done = await bus.write("CMD", lm.CMD_START, edge=fall + offset)
            assert done.err == 0, f"{label}: START refused"
            w = done.edge
            await reset
            if offset == 15:
                await env.edge_log_stop()
                env.model.slice_reset()
                status = await env.wait_done(config.cycles() + 400)
                assert not status & lm.STATUS_ERROR, f"{label}: STATUS 0x{status:x}"
                continue
            await env.cycles(12)
            records = await env.edge_log_stop()
            env.model.slice_reset()
            edges = {record.edge: record for record in records}
            assert done_edge(records, w) == w + 3, (
                f"{label}: DONE at {done_edge(records, w)}, expected w+3 = {w + 3}")
            status = await env.read("STATUS")
            assert status & lm.STATUS_DONE and status & lm.STATUS_ERROR and not status & (
                lm.STATUS_PASS | lm.STATUS_FAIL | lm.STATUS_ABORTED | lm.STATUS_BUSY), (
                f"{label}: STATUS 0x{status:x}")
            assert await env.read("ERROR") == lm.ERROR_SLICE_RESET, f"{label}: ERROR"
            assert await env.read("IRQ_STATUS") == lm.IRQ_DONE | lm.IRQ_ERROR, f"{label}: IRQ"
            assert await env.read64("CYCLES_LO", "CYCLES_HI") == 0, f"{label}: CYCLES"
            assert await env.read("PATTERNS_DONE") == 0, f"{label}: PATTERNS_DONE"
            assert await env.read64("MISR_LO", "MISR_HI") == signature, f"{label}: MISR moved"
            request = [edge for edge in range(w - 2, w + 12) if edges[edge].quiesce_req]
            assert request == [w + 2, w + 3], (
                f"{label}: quiesce_req_o held at edges {request}, expected {[w + 2, w + 3]}")
            assert all(r.scan_en == 0 and r.test_mode == 0 for r in records if r.edge > fall), (
                f"{label}: scan_en_o or test_mode_o high in the slice reset")


# -----------------------------------------------------------------------------
# ABORT next to the slice reset's first edge
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def abort_at_slice_reset_edge(env):
    """With R the third edge after slice_rst_ni falls: an ABORT performed at W <= R-2 ends the
    run ABORTED at W+2, so one whose DONE edge is R stays ABORTED; from W = R-1 the slice reset
    wins and DONE is set at R+1 with SLICE_RESET."""
    bus = TimedApb(env)
    config = RunConfig(seed=0x5EED_0002, patterns=20, shift_len=env.max_len)
    for delta in (-3, -2, -1, 0):
        label = f"ABORT at R{delta:+d}"
        await env.configure(RunConfig(**{**config.__dict__, "expect": 0}))
        await enable_done_irq(env)
        started = await bus.write("CMD", lm.CMD_START)
        await env.cycles(60)
        await FallingEdge(env.dut.clk_i)
        fall = env.edge + 10
        first_act = fall + 2
        await env.edge_log_start()
        reset = cocotb.start_soon(slice_reset_after(env, fall, cycles=8))
        aborted = await bus.write("CMD", lm.CMD_ABORT, edge=first_act + delta)
        assert aborted.err == 0, f"{label}: ABORT refused"
        await env.cycles(12)
        records = await env.edge_log_stop()
        await reset
        await env.cycles(8)
        env.model.slice_reset()
        status = await env.read("STATUS")
        error = await env.read("ERROR")
        irq = await env.read("IRQ_STATUS")
        done = done_edge(records, started.edge)
        if delta <= -2:
            want = (aborted.edge + 2, lm.STATUS_DONE | lm.STATUS_ABORTED, lm.ERROR_NONE,
                    lm.IRQ_DONE)
        else:
            want = (first_act + 1, lm.STATUS_DONE | lm.STATUS_ERROR, lm.ERROR_SLICE_RESET,
                    lm.IRQ_DONE | lm.IRQ_ERROR)
        got = (done, status & 0x3F, error, irq)
        assert got == want, f"{label} (R = {first_act}): DONE, STATUS, ERROR, IRQ {got}, want {want}"


# -----------------------------------------------------------------------------
# MISR after a run that a slice reset ends
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def misr_after_slice_reset(env):
    """The MISR holds from the edge at which the sequencer acts on the slice reset: before the
    init edge it keeps the last run's signature, in the first load it reads zero, and in the
    settle cycles of pattern p it reads the model's interval signature of pattern p-1."""
    bus = TimedApb(env)
    base = RunConfig(seed=0x5EED_0003, patterns=3, shift_len=env.max_len, settle=15, capture=2)
    first = await env.run_and_check(base, "run that takes the slice")
    expect = {"quiesce": first.model.signature}

    # Untaken slice, reset during the quiesce wait
    await env.slice_reset()
    env.set_quiesce_delay(0)
    await env.configure(RunConfig(**{**base.__dict__, "expect": 0}))
    started = await bus.write("CMD", lm.CMD_START)
    await slice_reset_after(env, started.edge + 20, cycles=6)
    env.set_quiesce_delay(8)
    await env.cycles(10)
    env.model.slice_reset()
    seen = {"quiesce": await env.read64("MISR_LO", "MISR_HI")}

    # Taken slice, so e0 is the edge after the START: reset in the first load, then in the
    # first settle cycles of pattern 3
    config = RunConfig(**{**base.__dict__, "seed": 0x5EED_0004})
    step = config.shift_len * config.divider
    pattern = step + 2 * config.settle + config.capture
    prediction = env.predict(config)
    expect["first load"] = 0
    expect["pattern 3"] = prediction.interval[1]
    for name, edge in (("first load", 4 + step // 2), ("pattern 3", 4 + step + 2 * pattern + 1)):
        await env.run_and_check(RunConfig(**{**base.__dict__, "seed": 0x5EED_0005}),
                                f"run that takes the slice before {name}")
        await env.configure(RunConfig(**{**config.__dict__, "expect": 0}))
        started = await bus.write("CMD", lm.CMD_START)
        e0 = started.edge + 1
        await slice_reset_after(env, e0 + edge, cycles=6)
        status = await env.wait_done(100)
        assert await env.read("ERROR") == lm.ERROR_SLICE_RESET, f"{name}: ERROR"
        held = await env.read64("MISR_LO", "MISR_HI")
        await env.cycles(50)
        seen[name] = await env.read64("MISR_LO", "MISR_HI")
        assert held == seen[name], f"{name}: MISR moved after DONE (STATUS 0x{status:x})"
        env.model.slice_reset()
    wrong = {name: (hex(seen[name]), hex(expect[name])) for name in expect
             if seen[name] != expect[name]}
    assert not wrong, f"MISR after the slice reset, seen and expected: {wrong}"


# -----------------------------------------------------------------------------
# CLOCKING written during a burst
# -----------------------------------------------------------------------------
CLOCKING_CASES = [
    # (write edge from a, G used, K used), with G 6 and K 2 before and G 2 and K 4 written
    (1, 2, 4),
    (2, 6, 4),
    (7, 6, 4),
    (8, 6, 2),
]


@lbist_test(test_clock=False)
async def clocking_write_in_burst(env):
    """A burst reads SETTLE at edge a+2 and CAPTURE at edge a+G+2: a CLOCKING write performed
    at or before a+1 sets both, one from a+2 to a+G+1 sets K only, and one later sets neither."""
    await env.tap_init()
    bench = TesterBench(env)
    bus = TimedApb(env)
    rng = random.Random(0xC10C)
    await bench.enter(lm.MODE_COMPRESSED)
    for offset, settle, capture in CLOCKING_CASES:
        label = f"CLOCKING written at a+{offset}"
        await bench.configure(settle=6, capture=2)
        await random_pattern(bench, rng, f"{label}: load")
        await check_cells(bench, f"{label}: before capture")
        await env.edge_log_start()
        a = env.edge + 4
        fall = cocotb.start_soon(lower_before(env, bench, a))
        done = await bus.write("CLOCKING", lm.clocking_word(1, 4, 2), edge=a + offset)
        await fall
        assert done.err == 0, f"{label}: refused"
        await env.cycles(30)
        records = await env.edge_log_stop()
        pulses = [edge for edge in pulse_edges(records) if edge >= a]
        wanted = burst_edges(a, settle, capture)
        assert pulses == wanted, f"{label}: pulses at {pulses}, expected {wanted}"
        model_burst(bench, len(wanted))
        await check_cells(bench, f"{label}: after capture")
        bench.driver.park()


# -----------------------------------------------------------------------------
# Scan-enable fall during a burst
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def enable_fall_in_burst(env):
    """A fall of tester_se_i whose first core edge a' is at or before a+G+K+4 starts no burst,
    one at a+G+K+5 (the multiplexer's return) or later starts one at a'+G+3; the cells follow
    the model's bursts."""
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0x5EF)
    settle, capture = 6, 2
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_COMPRESSED)
    last = settle + capture + 4
    for second in (3, 5, settle + 2, last, last + 1, last + 3):
        label = f"second fall at a+{second}"
        await random_pattern(bench, rng, f"{label}: load")
        await env.edge_log_start()
        a = await lower_enable(env, bench)
        # high for one cycle, clear of the pulses (a+G+3 to a+G+K+2), then low from a'
        while env.edge < a + second - 2:
            await FallingEdge(env.dut.clk_i)
        bench.driver.enable.value = 1
        await FallingEdge(env.dut.clk_i)
        bench.driver.enable.value = 0
        await env.cycles(30)
        records = await env.edge_log_stop()
        pulses = [edge for edge in pulse_edges(records) if edge >= a]
        wanted = burst_edges(a, settle, capture)
        model_burst(bench, len(wanted))
        if second > last:
            again = burst_edges(a + second, settle, capture)
            wanted += again
            model_burst(bench, len(again))
        assert pulses == wanted, f"{label}: pulses at {pulses}, expected {wanted}"
        await check_cells(bench, f"{label}: after the bursts")
        bench.driver.park()


# -----------------------------------------------------------------------------
# Bypass to compressed in mid-burst
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def mode_change_in_burst(env):
    """A change from bypass to compressed performed during a burst keeps the burst's pulses
    and the tester clock, and the next compressed pattern matches the model."""
    tap = await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0xB7C)
    settle, capture = 15, 3
    await bench.configure(settle=settle, capture=capture)
    await bench.enter(lm.MODE_BYPASS)
    words = [rng.getrandbits(8) for _ in range(40)]
    compare_strobes(*(await bench.bypass(words)), "bypass load")
    await env.edge_log_start()
    a = await lower_enable(env, bench)
    tester = int(env.dut.tester_pulses_o.value)
    err = await tap.write(REG["MODE"], lm.MODE_COMPRESSED)
    records = await env.edge_log_stop()
    assert err == 0, "TAP change to compressed refused"
    bench.mode = lm.MODE_COMPRESSED
    pulses = [edge for edge in pulse_edges(records) if edge >= a]
    wanted = burst_edges(a, settle, capture)
    assert pulses == wanted, f"pulses at {pulses}, expected {wanted} (fall before {a})"
    assert records[-1].edge > wanted[-1] + 5, "TAP write ended before the burst"
    model_burst(bench, len(wanted))
    await check_cells(bench, "after a burst across the change")
    assert await random_pattern(bench, rng, "compressed pattern after the change") > 0
    assert int(env.dut.tester_pulses_o.value) - tester >= lm.NUM_CHANNELS, "tester clock lost"


# -----------------------------------------------------------------------------
# APB exit while the tester clock runs
# -----------------------------------------------------------------------------
async def scan_phases(dut, store):
    """(rise, fall) time of every scan clock pulse."""
    while True:
        await RisingEdge(dut.scan_clk_o)
        rise = now_ps()
        await FallingEdge(dut.scan_clk_o)
        store.append((rise, now_ps()))


async def edge_time(env, edge):
    """Time of the rising edge of clk_i that the harness counts as ``edge``."""
    while True:
        await RisingEdge(env.dut.clk_i)
        await Timer(1, unit="ps")
        if env.edge == edge:
            return now_ps() - 1


@cocotb.test()
async def apb_exit_with_tester_clock(dut):
    """An APB exit performed at w with test_clk_i running: tester pulses that rose by edge w+1
    pass, none rises later, and one still high at edge w+3 is cut there, where the multiplexer
    moves; the slice stays held. The test measures every scan pulse while the tester clock
    runs, with the clock monitor off, and the monitor checks the rest."""
    env = LbistEnv(dut)
    await env.start(test_clock=False)
    await env.tap_init()
    bench = TesterBench(env)
    bus = TimedApb(env)
    cut = 0
    period = 6 * CLK_PERIOD_PS
    for shift in range(6):
        await env.slice_reset()
        await bench.enter(lm.MODE_COMPRESSED)
        # The pulses are measured here, so the monitor is off while the tester clock runs
        dut.monitor_en_i.value = 0
        phases = []
        watch = cocotb.start_soon(scan_phases(dut, phases))
        await env.test_clock(True)
        await env.cycles(shift + 12)
        w = bus.earliest() + 2
        timer = cocotb.start_soon(edge_time(env, w))
        done = await bus.write("MODE", lm.MODE_LBIST, edge=w)
        t_w = await timer
        assert done.err == 0, "APB exit refused"
        await env.cycles(20)
        watch.kill()
        await env.test_clock(False)
        dut.monitor_en_i.value = 1
        bench.mode = lm.MODE_LBIST
        label = f"exit at {w}, tester phase {shift}"
        for rise, fall in phases:
            assert rise < t_w + CLK_PERIOD_PS, f"{label}: tester pulse rose after w+1"
            if fall - rise < period // 2 - 10:
                assert fall == t_w + 3 * CLK_PERIOD_PS, f"{label}: pulse cut at {fall - t_w} ps"
                cut += 1
        assert level(dut.test_mode_o) == 1, f"{label}: slice released"
        assert await scan_pulses(env, 20) == (0, 0), f"{label}: held slice clocked"
        assert await env.read("MODE") == lm.MODE_LBIST, f"{label}: MODE"
    env.close()
    assert cut == 1, f"{cut} cut pulses over the six tester phases, expected one"
    env.check_clock_monitor()


# -----------------------------------------------------------------------------
# TAP reset between the issuing TCK edge and the core
# -----------------------------------------------------------------------------
async def access_with_trst(env, offset, wdata, delta_ps):
    """A TAP write with trst_ni asserted delta_ps from the first rising edge of clk_i after
    its issuing TCK edge."""
    access = TckAccess(offset, wdata, write=1)
    # Each test starts its own core clock, so its grid is measured
    await RisingEdge(env.dut.clk_i)
    grid = now_ps()
    await FallingEdge(env.dut.tck_i)
    # drive() starts at the next falling edge of TCK
    issue = now_ps() + TCK_PERIOD_PS + TCK_PERIOD_PS // 2 + access.points["issue"] * TCK_PERIOD_PS
    core = issue + CLK_PERIOD_PS - (issue - grid) % CLK_PERIOD_PS
    await access.drive(env, "issue", core + delta_ps - issue)
    assert access.issue_time == issue, "issuing TCK edge off its computed time"
    return access


@lbist_test(test_clock=False)
async def tap_reset_after_issue(env):
    """A TAP reset 1 ps before the first core edge after the issuing TCK edge drops the access,
    1 ps after it leaves it to be performed, for SEED_LO and for a compressed mode write; the
    result scan shows done, zero data and no error either way, and a taken slice then runs a
    compressed pattern against the model."""
    await env.tap_init()
    bench = TesterBench(env)
    rng = random.Random(0x7A9)
    for delta, performed in ((-1, False), (1, True)):
        label = f"TAP reset {delta:+d} ps from the core edge after the issue"
        await env.write("SEED_LO", 0)
        await access_with_trst(env, REG["SEED_LO"], 0x1357_9BDF, delta)
        await env.cycles(20)
        seed = await env.read("SEED_LO")
        assert (seed == 0x1357_9BDF) == performed, f"{label}: SEED_LO 0x{seed:x}"
        await dropped_result(env, label)

        await env.slice_reset()
        await access_with_trst(env, REG["MODE"], lm.MODE_COMPRESSED, delta)
        await env.cycles(20)
        mode = await env.read("MODE")
        want = lm.MODE_COMPRESSED if performed else lm.MODE_FUNCTIONAL
        assert mode == want, f"{label}: MODE {mode}, expected {want}"
        assert level(env.dut.test_mode_o) == int(performed), f"{label}: test_mode_o"
        await dropped_result(env, label)
        if performed:
            bench.mode = lm.MODE_COMPRESSED
            bench.model.lfsr = None
            assert await random_pattern(bench, rng, f"{label}: pattern") > 0
            await bench.capture()
            await bench.enter(lm.MODE_FUNCTIONAL)
        await env.slice_reset()

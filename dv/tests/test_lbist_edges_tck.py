# =============================================================================
# test_lbist_edges_tck.py
# Resets against the tester clock and TCK
# =============================================================================

import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lbist_env import (ALL_WORD, CLK_PERIOD_PS, IR_REG, IR_STATUS, TAP_STATUS_BITS, TCK_PERIOD_PS,
                       RunConfig, lbist_test)
from model import lbist_model as lm
from model.lbist_model import REG
from tap_status_poll import IrqWatch, StatusPoller, StatusTimeline, model_delays
from test_lbist_ctl import TimedApb, by_edge, check_reset_values, configure, level, read_all
from test_lbist_ctl_reset import CORE_RESET_EDGES
from test_lbist_edges import LOW_PHASE_PS, at_offset, first_edge_after, release_pin
from test_lbist_tester import TesterBench, compare_strobes

CORE_HIGH_PS = CLK_PERIOD_PS // 2
TCK_HALF_PS = TCK_PERIOD_PS // 2

# Tester cycle of the driver: pins at 0, rise at 4 ns, fall at 9 ns, next cycle at 10 ns
TESTER_RISE_PS = 4_000
TESTER_HIGH_PS = 5_000
TESTER_CYCLE_PS = 10_000
TARGET_CYCLE = 4

# Reset fall against a tester rise, in ps: around the rise, in the high phase, around the fall
# and in the low phase
TESTER_OFFSETS = (-1, 1, 2_500, TESTER_HIGH_PS - 1, TESTER_HIGH_PS + 1, 7_500)

# Core clock phase at the reset fall, in ps after a core rise
CORE_PHASES = (CORE_HIGH_PS // 2, CORE_HIGH_PS + CORE_HIGH_PS // 2)
EDGE_PHASES = (1, CLK_PERIOD_PS - 1)

# TAP reset fall against a TCK rise, in ps
TCK_OFFSETS = (-(TCK_HALF_PS - 1), -(TCK_PERIOD_PS // 4), -1, 1, TCK_PERIOD_PS // 4,
               TCK_HALF_PS - 1)

MODE_NAMES = {lm.MODE_COMPRESSED: "compressed", lm.MODE_BYPASS: "bypass"}


def now_ps():
    return round(get_sim_time("ps"))


def core_edges_at(time):
    """Core edges risen by ``time``: the clock starts low, so edge n rises at (n - 1/2) periods."""
    return 0 if time < CORE_HIGH_PS else (time - CORE_HIGH_PS) // CLK_PERIOD_PS + 1


# -----------------------------------------------------------------------------
# Clock trace: scan, core and tester clock edges with their times
# -----------------------------------------------------------------------------
class ClockTrace:
    def __init__(self, dut):
        self.dut = dut
        self.scan = []
        self.core = []
        self.tester = []
        self.tasks = []

    async def _watch(self, handle, log):
        while True:
            await handle.value_change
            log.append((now_ps(), level(handle)))

    def start(self):
        dut = self.dut
        assert level(dut.scan_clk_o) == 0, "trace started with the scan clock high"
        self.tasks = [cocotb.start_soon(self._watch(dut.scan_clk_o, self.scan)),
                      cocotb.start_soon(self._watch(dut.clk_i, self.core)),
                      cocotb.start_soon(self._watch(dut.test_clk_i, self.tester))]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.end = now_ps()

    def pulses(self):
        """Scan clock pulses as (rise, fall), fall None when still high."""
        result = []
        rise = None
        for time, value in self.scan:
            assert value in (0, 1), f"scan clock unknown at {time} ps"
            if value == 1:
                rise = time
            elif rise is not None:
                result.append((rise, time))
                rise = None
        if rise is not None:
            result.append((rise, None))
        return result

    def rises(self, log):
        return [time for time, value in log if value == 1]

    def falls(self, log):
        return [time for time, value in log if value == 0]


def check_before_reset(trace, fall, label):
    """Scan pulses before the fall are whole tester pulses; returns those that rose before it."""
    tester_rises = trace.rises(trace.tester)
    tester_falls = trace.falls(trace.tester)
    passed = [p for p in trace.pulses() if p[0] < fall]
    missed = [t for t in tester_rises if t < fall and t not in [p[0] for p in passed]]
    assert not missed, f"{label}: tester rises at {missed} ps passed no scan pulse"
    for rise, end in passed:
        assert rise in tester_rises, f"{label}: scan clock rose at {rise} ps on no tester edge"
        whole = min(t for t in tester_falls if t > rise)
        if end is not None and end < fall:
            assert end == whole, f"{label}: tester pulse at {rise} ps cut at {end} ps"
    return passed


def check_slice_cut(trace, fall, label, log):
    """Slice reset: the pulse in progress may end at the fall, then the core clock at every edge."""
    passed = check_before_reset(trace, fall, label)
    tester_falls = trace.falls(trace.tester)
    for rise, end in passed:
        whole = min(t for t in tester_falls if t > rise)
        if end is None or end >= fall:
            assert end in (fall, whole), (
                f"{label}: tester pulse at {rise} ps ends at {end} ps, neither at the reset "
                f"({fall} ps) nor whole ({whole} ps)")
            log.info(f"{label}: tester pulse {'cut at the reset' if end == fall else 'whole'}")
    core_rises = trace.rises(trace.core)
    last = trace.end - 2 * CLK_PERIOD_PS
    wanted = [t for t in core_rises if fall < t <= last]
    seen = [p for p in trace.pulses() if p[0] > fall and p[0] <= last]
    assert [p[0] for p in seen] == wanted, (
        f"{label}: scan rises after the reset at {[p[0] for p in seen][:6]} ps, core rises at "
        f"{wanted[:6]} ps")
    short = [p for p in seen if p[1] != p[0] + CORE_HIGH_PS]
    assert not short, f"{label}: core pulses of other length after the reset: {short[:3]}"
    return passed


def check_core_stop(trace, fall, label):
    """Core reset: the pulse in progress ends whole, and no scan pulse rises after the fall."""
    passed = check_before_reset(trace, fall, label)
    tester_falls = trace.falls(trace.tester)
    for rise, end in passed:
        whole = min(t for t in tester_falls if t > rise)
        assert end == whole, f"{label}: tester pulse at {rise} ps ends at {end}, whole at {whole}"
    late = [p[0] for p in trace.pulses() if p[0] > fall]
    assert not late, f"{label}: scan pulses after the core reset at {late[:4]} ps"
    return passed


# -----------------------------------------------------------------------------
# Tester shift with a reset placed against test_clk_i
# -----------------------------------------------------------------------------
async def shift_until_stopped(bench, words, mode, applied):
    driver = bench.driver
    index = 0
    while not driver.stop:
        channels = words[index % len(words)]
        update = int(mode == lm.MODE_COMPRESSED and index == 0)
        strobe = await driver.cycle(channels, enable=1, update=update)
        applied.append((channels, update, strobe))
        index += 1


def replay(bench, mode, applied, count, label):
    """Step the model over the shift edges that reached the slice and compare their strobes."""
    words = [channels for channels, _, _ in applied[:count]]
    strobes = [strobe for _, _, strobe in applied[:count]]
    if mode == lm.MODE_COMPRESSED:
        expected = bench.model_pattern(words)
    else:
        expected = [bench.model.bypass_edge(channels) for channels in words]
    return compare_strobes(strobes, expected, f"{label}: shift")


def lead_for(phase, offset):
    """Delay from a core rise to the shift start that puts the reset at ``phase`` of clk_i."""
    return (phase - TESTER_RISE_PS - TARGET_CYCLE * TESTER_CYCLE_PS - offset) % CLK_PERIOD_PS


async def start_shift(env, bench, mode, phase, offset, rng):
    """Shift from a chosen core phase; returns the task, its edge list and the reset time."""
    dut = env.dut
    words = [rng.getrandbits(8) for _ in range(64)]
    applied = []
    await RisingEdge(dut.clk_i)
    core_rise = now_ps()
    lead = lead_for(phase, offset)
    await Timer(lead if lead else CLK_PERIOD_PS, unit="ps")
    start = now_ps()
    bench.driver.stop = False
    task = cocotb.start_soon(shift_until_stopped(bench, words, mode, applied))
    fall = start + TESTER_RISE_PS + TARGET_CYCLE * TESTER_CYCLE_PS + offset
    assert (fall - core_rise) % CLK_PERIOD_PS == phase, "reset phase arithmetic"
    return task, applied, fall


async def stop_shift(bench, task):
    bench.driver.stop = True
    await task
    bench.driver.stop = False
    bench.driver.park()
    bench.enable_high = False


async def tester_session(env, bench, mode, rng, label):
    """Enter ``mode``, shift, capture and unload against the model, then leave it."""
    await bench.enter(mode)
    compared = 0
    if mode == lm.MODE_COMPRESSED:
        for name in ("load", "unload"):
            data = [rng.getrandbits(8) for _ in range(bench.longest + 8)]
            seen, expected = await bench.pattern(data)
            compared += compare_strobes(seen, expected, f"{label}: session {name}")
            await bench.capture()
    else:
        for name in ("load", "unload"):
            words = [rng.getrandbits(8) for _ in range(lm.CHAINS_PER_CHANNEL * bench.longest)]
            seen, expected = await bench.bypass(words)
            compared += compare_strobes(seen, expected, f"{label}: session {name}")
            await bench.capture()
    assert compared > 0, f"{label}: session compared no strobe"
    await bench.enter(lm.MODE_FUNCTIONAL)


async def run_after_session(env, bench, mode, seed, label):
    """An LBIST run on the held slice after the tester session, from the LFSR the session left."""
    if mode == lm.MODE_COMPRESSED:
        env.model.lfsr = bench.model.lfsr
    await env.run_and_check(RunConfig(seed=seed, patterns=2, shift_len=env.max_len),
                            f"{label}: run after the session")
    bench.model.lfsr = env.model.lfsr


async def each_case(env, bench, cases, body):
    """Run ``body`` for every case, report all that fail, and recover between them."""
    dut = env.dut
    failures = []
    for case in cases:
        before = int(dut.clock_errors_o.value)
        try:
            await body(*case)
            errors = int(dut.clock_errors_o.value) - before
            assert errors == 0, f"clock monitor saw {errors} errors"
        except AssertionError as error:
            text = f"{case}: {error}".splitlines()[0]
            failures.append(text)
            dut._log.error(text)
            bench.driver.stop = True
            await Timer(2 * TESTER_CYCLE_PS, unit="ps")
            bench.driver.stop = False
            bench.driver.park()
            bench.enable_high = False
            dut.monitor_en_i.value = 1
            dut.rst_ni.value = 1
            dut.slice_rst_ni.value = 1
            if level(dut.trst_ni) != 1:
                dut.trst_ni.value = 1
            env.tap.jtag.clock_gated = True
            await env.cycles(8)
            if env._log_file is not None:
                await env.edge_log_stop()
            await env.tap.trst()
            env.tap.park()
            if await env.read("MODE") != lm.MODE_FUNCTIONAL:
                await env.tap.write(REG["MODE"], lm.MODE_FUNCTIONAL)
            await env.slice_reset()
            env.model.lfsr = None
            bench.model.lfsr = None
            bench.mode = lm.MODE_FUNCTIONAL
    assert not failures, f"{len(failures)} of {len(cases)} cases fail: " + " | ".join(failures)


def shift_cases():
    cases = [(mode, offset, phase) for mode in (lm.MODE_COMPRESSED, lm.MODE_BYPASS)
             for offset in TESTER_OFFSETS for phase in CORE_PHASES]
    cases += [(mode, offset, phase) for mode in (lm.MODE_COMPRESSED, lm.MODE_BYPASS)
              for offset in (1, 2_500) for phase in EDGE_PHASES]
    return cases


def shift_label(kind, mode, offset, phase):
    return (f"{kind} reset in a {MODE_NAMES[mode]} shift at rise{offset:+d} ps, "
            f"clk_i phase {phase} ps")


async def shift_to_reset(env, bench, mode, phase, offset, rng):
    """Fresh session in ``mode``, a shift started, then a wait to the reset's fall time."""
    await env.slice_reset()
    await bench.enter(mode)
    await env.edge_log_start()
    trace = ClockTrace(env.dut)
    trace.start()
    task, applied, fall = await start_shift(env, bench, mode, phase, offset, rng)
    await Timer(fall - now_ps(), unit="ps")
    return trace, task, applied, fall


# -----------------------------------------------------------------------------
# Slice reset in a tester-clock shift
# -----------------------------------------------------------------------------
async def slice_reset_shift_cases(env, modes):
    dut = env.dut
    bus = TimedApb(env)
    await env.tap_init()
    bench = TesterBench(env)
    count = [0]

    async def body(mode, offset, phase):
        label = shift_label("slice", mode, offset, phase)
        rng = random.Random(0x51CE + 97 * offset + phase + mode)
        count[0] += 1
        trace, task, applied, fall = await shift_to_reset(env, bench, mode, phase, offset, rng)

        # Reset, with the monitor off across the cut that the specification permits
        dut.slice_rst_ni.value = 0
        dut.monitor_en_i.value = 0
        first_after = env.edge + 1
        await Timer(1, unit="ps")
        assert level(dut.test_mode_o) == 0, f"{label}: test_mode_o not low at once"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        dut.monitor_en_i.value = 1
        release = await release_pin(env, dut.slice_rst_ni, 4)

        # First access, the tester clock still running
        first = await bus.read("MODE", edge=release + 4)
        assert (first.edge, first.err, first.rdata) == (release + 4, 0, lm.MODE_FUNCTIONAL), (
            f"{label}: first read of MODE {first}")
        await env.cycles(4)
        await FallingEdge(dut.clk_i)
        for port in ("scan_en_o", "tester_so_o", "chain_si_o"):
            value = getattr(dut, port).value
            assert set(str(value)) == {"0"}, f"{label}: {port} {value}"
        await stop_shift(bench, task)
        trace.stop()
        records = await env.edge_log_stop()
        edges = by_edge(records)

        passed = check_slice_cut(trace, fall, label, dut._log)
        replay(bench, mode, applied, len(passed), label)
        for edge in range(first_after, release + 8):
            assert (edges[edge].pulse, edges[edge].test_mode) == (1, 0), (
                f"{label}: edge {edge} pulse {edges[edge].pulse} test_mode_o "
                f"{edges[edge].test_mode}, functional clock expected")
        late = [e for e in range(first_after + 2, release + 8) if edges[e].scan_en != 0]
        assert not late, f"{label}: scan_en_o high at edges {late} after MODE left the tester mode"
        status = await env.read("STATUS")
        assert not status & (lm.STATUS_TEST_MODE | lm.STATUS_BUSY), f"{label}: STATUS 0x{status:x}"

        # The slice model clears, and the LFSR may have stepped at core pulses in the window
        env.model.slice_reset()
        bench.mode = lm.MODE_FUNCTIONAL
        if mode == lm.MODE_COMPRESSED:
            bench.model.lfsr = None
        await tester_session(env, bench, mode, rng, label)
        await run_after_session(env, bench, mode, 0x5100 + count[0], label)

    cases = [case for case in shift_cases() if case[0] in modes]
    await each_case(env, bench, cases, body)


@lbist_test(test_clock=False)
async def slice_reset_in_compressed_shift(env):
    """Slice reset against the tester clock's edges and phases in compressed mode: test_mode_o
    low at once, the shift pulse in progress whole or ended at the reset, the core clock at
    every edge after it, MODE functional in the first cycle, then a session and a run."""
    await slice_reset_shift_cases(env, (lm.MODE_COMPRESSED,))


@lbist_test(test_clock=False)
async def slice_reset_in_bypass_shift(env):
    """Slice reset against the tester clock's edges and phases in bypass mode, as in compressed
    mode."""
    await slice_reset_shift_cases(env, (lm.MODE_BYPASS,))


# -----------------------------------------------------------------------------
# Core reset in a tester-clock shift
# -----------------------------------------------------------------------------
async def core_reset_shift_cases(env, modes, cases=None):
    """Core resets in a tester shift, the cases of ``modes`` or ``cases`` (mode, offset, phase)."""
    dut = env.dut
    bus = TimedApb(env)
    await env.tap_init()
    bench = TesterBench(env)
    count = [0]

    async def body(mode, offset, phase):
        label = shift_label("core", mode, offset, phase)
        rng = random.Random(0xC02E + 97 * offset + phase + mode)
        count[0] += 1
        trace, task, applied, fall = await shift_to_reset(env, bench, mode, phase, offset, rng)

        # The reset takes effect at the second core edge after the fall, and the tester
        # raises no clock edge while the pin is low (section 7)
        dut.rst_ni.value = 0
        first_after = env.edge + 1 + CORE_RESET_EDGES
        release = await release_pin(env, dut.rst_ni, 5)
        for port in ("scan_en_o", "tester_so_o", "chain_si_o", "quiesce_req_o"):
            value = getattr(dut, port).value
            assert set(str(value)) == {"0"}, f"{label}: {port} {value} in the core reset"
        assert level(dut.test_mode_o) == 1, f"{label}: test_mode_o low in the core reset"

        # First access, the tester still shifting
        first = await bus.read("STATUS", edge=release + 4)
        assert (first.edge, first.err, first.rdata) == (release + 4, 0, lm.STATUS_TEST_MODE), (
            f"{label}: first read of STATUS {first}")
        await env.cycles(12)
        await stop_shift(bench, task)
        trace.stop()
        records = await env.edge_log_stop()

        passed = check_core_stop(trace, fall, label)
        for record in records:
            if record.edge >= first_after:
                assert (record.pulse, record.scan_en, record.test_mode) == (0, 0, 1), (
                    f"{label}: edge {record.edge} pulse {record.pulse} scan_en_o "
                    f"{record.scan_en} test_mode_o {record.test_mode}, held slice expected")
        values = await read_all(env)
        check_reset_values(values, status=lm.STATUS_TEST_MODE, what=f"{label}: ")

        # The held slice keeps what the passed edges shifted; the LFSR is zero
        replay(bench, mode, applied, len(passed), label)
        env.model.core_reset()
        bench.model.lfsr = 0
        bench.mode = lm.MODE_FUNCTIONAL
        await tester_session(env, bench, mode, rng, label)
        await run_after_session(env, bench, mode, 0xC200 + count[0], label)

    if cases is None:
        cases = [case for case in shift_cases() if case[0] in modes]
    await each_case(env, bench, cases, body)


@lbist_test(test_clock=False)
async def core_reset_in_compressed_shift(env):
    """Core reset against the tester clock's edges and phases in compressed mode, the tester
    clock kept running with no rising edge while rst_ni is low: no cut pulse and none after
    the reset, the slice held, reset values in the first cycle, then a session and a run."""
    await core_reset_shift_cases(env, (lm.MODE_COMPRESSED,))


@lbist_test(test_clock=False)
async def core_reset_in_bypass_shift(env):
    """Core reset against the tester clock's edges and phases in bypass mode, as in compressed
    mode."""
    await core_reset_shift_cases(env, (lm.MODE_BYPASS,))


# -----------------------------------------------------------------------------
# Register access driven bit by bit on the running TCK
# -----------------------------------------------------------------------------
def dr_bits(value, length=48):
    """(TMS, TDI) from Run-Test/Idle through one DR scan back to Run-Test/Idle."""
    bits = [(1, 0), (0, 0), (0, 0)]
    bits += [(int(i == length - 1), (value >> i) & 1) for i in range(length)]
    return bits + [(1, 0), (0, 0)]


def access_word(offset, wdata=0, write=0, issue=1):
    return (wdata & ALL_WORD) | ((offset & 0x3FFF) << 32) | (write << 46) | (issue << 47)


class TckAccess:
    """An idle cycle, the IR scan, the DR scan that issues the access, two idle cycles and the DR
    scan that captures its result. Rise k is the k-th rising edge of tck_i from the start."""

    def __init__(self, offset, wdata=0, write=0):
        # Run-Test/Idle first, also from Test-Logic-Reset
        bits = [(0, 0), (1, 0), (1, 0), (0, 0), (0, 0)]
        bits += [(int(i == 3), (IR_REG >> i) & 1) for i in range(4)]
        bits += [(1, 0), (0, 0)]
        issue_scan = len(bits)
        bits += dr_bits(access_word(offset, wdata, write))
        bits += [(0, 0)] * 2
        result_scan = len(bits)
        bits += dr_bits(0)
        self.bits = bits + [(0, 0)] * 2
        self.result_scan = result_scan
        self.points = {
            "capture": issue_scan + 2,
            "shift": issue_scan + 27,
            "issue": issue_scan + 52,
            "issue+1": issue_scan + 53,
            "result capture": result_scan + 2,
        }
        self.first_rise = None
        self.trst_time = None
        self.samples = []

    def rise(self, index):
        return self.first_rise + index * TCK_PERIOD_PS

    @property
    def issue_time(self):
        return self.rise(self.points["issue"])

    def result(self):
        """(rdata, done, err) of the result scan, when it ran."""
        base = self.result_scan + 3
        if len(self.samples) < base + 48:
            return None
        value = sum(bit << i for i, bit in enumerate(self.samples[base:base + 48]))
        return value & ALL_WORD, (value >> 32) & 1, (value >> 33) & 1

    async def _trst(self, env, when):
        dut = env.dut
        await Timer(when - now_ps(), unit="ps")
        dut.trst_ni.value = 0
        dut.tms_i.value = 1
        self.trst_time = when

        # Two TCK periods low with TCK running, released in a low phase, then TMS high
        await Timer(2 * TCK_PERIOD_PS, unit="ps")
        await FallingEdge(dut.tck_i)
        await Timer(TCK_PERIOD_PS // 4, unit="ps")
        dut.trst_ni.value = 1
        for _ in range(6):
            await RisingEdge(dut.tck_i)
        await FallingEdge(dut.tck_i)
        dut.tms_i.value = 0
        await RisingEdge(dut.tck_i)
        await FallingEdge(dut.tck_i)

    async def drive(self, env, trst_point=None, trst_offset=0, stop_after_issue=False):
        dut = env.dut
        tap = env.tap
        tap.jtag.clock_gated = True
        await FallingEdge(dut.tck_i)
        self.first_rise = now_ps() + TCK_HALF_PS
        injector = None
        if trst_point is not None:
            when = self.rise(self.points[trst_point]) + trst_offset
            injector = cocotb.start_soon(self._trst(env, when))
        dut.tms_i.value, dut.tdi_i.value = self.bits[0]
        for index in range(len(self.bits)):
            await RisingEdge(dut.tck_i)
            assert now_ps() == self.rise(index), f"TCK rise {index} off its period"
            self.samples.append(max(level(dut.tdo_o), 0))
            await FallingEdge(dut.tck_i)
            if self.trst_time is not None:
                break
            if stop_after_issue and index == self.points["issue"]:
                tap.jtag.clock_gated = False
                return
            if index + 1 < len(self.bits):
                dut.tms_i.value, dut.tdi_i.value = self.bits[index + 1]
        if injector is not None:
            await injector
        tap.park()


async def dropped_result(env, label, polls=20):
    """After a TAP reset Capture-DR shows zero data and no error until done."""
    for _ in range(polls):
        rdata, done, err = await env.tap.reg_scan()
        assert (rdata, err) == (0, 0), (
            f"{label}: Capture-DR after the TAP reset shows data 0x{rdata:x} err {err}")
        if done:
            return
    raise AssertionError(f"{label}: done not seen in {polls} scans after the TAP reset")


def tck_cases():
    offsets = {"capture": (-1, 1), "shift": (1,), "issue": TCK_OFFSETS, "issue+1": (-1, 1),
               "result capture": (-1, 1)}
    return [(point, offset) for point, group in offsets.items() for offset in group]


def hand_over_time(access):
    """First rise of clk_i after the issuing TCK rise."""
    return CORE_HIGH_PS + core_edges_at(access.issue_time) * CLK_PERIOD_PS


def outcome_rule(access, latency, label):
    """Performed when the TAP reset falls at or after the hand-over edge, and w, the edge at
    which the core performs the access."""
    hand_over = hand_over_time(access)
    # Zero-delay simulation has no setup window, so a reset on the hand-over edge would race it
    assert access.trst_time != hand_over, f"{label}: TAP reset on the hand-over edge"
    assert (hand_over - access.issue_time) % CLK_PERIOD_PS, f"{label}: issue on a core edge"
    w = core_edges_at(access.issue_time) + latency
    return access.trst_time > hand_over, w


async def learn_latency(env, bench):
    """Core edges from the issuing TCK rise to the edge w at which a mode write is performed."""
    await env.slice_reset()
    await env.edge_log_start()
    access = TckAccess(REG["MODE"], lm.MODE_COMPRESSED, write=1)
    await access.drive(env)
    await env.cycles(4)
    await FallingEdge(env.dut.clk_i)
    assert core_edges_at(now_ps()) == env.edge, "core edge times off the harness count"
    records = await env.edge_log_stop()
    taken = [r.edge for r in records if r.test_mode == 1]
    assert taken, "mode write on the TCK grid never took the slice"
    latency = taken[0] - 2 - core_edges_at(access.issue_time)
    result = access.result()
    if result is None or not result[1]:
        _, err = await env.tap.result()
        result = (0, 1, err)
    assert result[2] == 0, "mode write on the TCK grid completed with the error status"
    env.dut._log.info(f"mode write performed {latency} core edges after its issuing TCK rise")
    bench.mode = lm.MODE_COMPRESSED
    await bench.enter(lm.MODE_FUNCTIONAL)
    await env.slice_reset()
    return latency


# -----------------------------------------------------------------------------
# TAP reset in a register access
# -----------------------------------------------------------------------------
@lbist_test(test_clock=False)
async def tap_reset_in_mode_entry_access(env):
    """TAP reset against TCK edges in the access that writes compressed mode: withdrawn before
    the first core edge after the issuing TCK edge, performed at w from that edge on, the
    response dropped, then a TAP read and, when taken, a compressed session against the model."""
    dut = env.dut
    tap = await env.tap_init()
    bench = TesterBench(env)
    latency = await learn_latency(env, bench)
    counts = {False: 0, True: 0}

    async def body(point, offset):
        label = f"TAP reset at {point}{offset:+d} ps of a compressed mode write"
        rng = random.Random(0x7E + offset)
        await env.slice_reset()
        await env.edge_log_start()
        access = TckAccess(REG["MODE"], lm.MODE_COMPRESSED, write=1)
        await access.drive(env, point, offset)
        await env.cycles(8)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        rule, w = outcome_rule(access, latency, label)
        counts[rule] += 1
        mode = await env.read("MODE")
        performed = mode == lm.MODE_COMPRESSED
        assert mode in (lm.MODE_FUNCTIONAL, lm.MODE_COMPRESSED), f"{label}: MODE {mode}"
        assert performed == rule, f"{label}: MODE {mode}, performed expected {rule}"
        assert level(dut.test_mode_o) == int(performed), f"{label}: test_mode_o"
        if performed:
            assert (edges[w + 1].test_mode, edges[w + 2].test_mode) == (0, 1), (
                f"{label}: test_mode_o does not rise after w+1 = {w + 1}")
        else:
            assert all(r.pulse == 1 and r.test_mode == 0 for r in records), (
                f"{label}: functional clock lost")

        await dropped_result(env, label)
        data, err = await tap.read(REG["MODE"])
        assert (data, err) == (mode, 0), f"{label}: TAP read of MODE {data} err {err}"
        if performed:
            bench.mode = lm.MODE_COMPRESSED
            bench.model.lfsr = None
            for name in ("load", "unload"):
                data = [rng.getrandbits(8) for _ in range(bench.longest + 8)]
                seen, expected = await bench.pattern(data)
                assert compare_strobes(seen, expected, f"{label}: {name}") > 0
                await bench.capture()
            await bench.enter(lm.MODE_FUNCTIONAL)

    await each_case(env, bench, tck_cases(), body)
    dut._log.info(f"{counts[True]} cases performed, {counts[False]} withdrawn")


@lbist_test(test_clock=False)
async def tap_reset_in_status_read(env):
    """TAP reset against TCK edges in a TAP read of STATUS during a run: the run goes on and
    matches the model, the response is dropped, and TAP reads after it are right."""
    tap = await env.tap_init()
    bench = TesterBench(env)
    config = RunConfig(seed=0x57A7, patterns=300, shift_len=env.max_len)
    count = [0]

    async def body(point, offset):
        label = f"TAP reset at {point}{offset:+d} ps of a STATUS read in a run"
        count[0] += 1
        await env.slice_reset()
        written = await configure(env, RunConfig(**{**config.__dict__, "seed": 0x57A0 + count[0]}))
        prediction = env.predict(written)
        start = await env.start_run()
        await env.cycles(20)
        access = TckAccess(REG["STATUS"])
        await access.drive(env, point, offset)
        await dropped_result(env, label)
        data, err = await tap.read(REG["STATUS"])
        assert err == 0 and data & lm.STATUS_BUSY, (
            f"{label}: TAP read of STATUS 0x{data:x} err {err} during the run")
        status = await env.wait_done(written.cycles() + 200)
        outcome = await env.collect(written, prediction, written.expect, status, start)
        env.check(outcome, label)
        data, err = await tap.read(REG["STATUS"])
        assert (data, err) == (status, 0), f"{label}: TAP STATUS 0x{data:x}, APB 0x{status:x}"

    await each_case(env, bench, tck_cases(), body)


@lbist_test(test_clock=False)
async def tap_reset_in_start_write(env):
    """TAP reset against TCK edges in a TAP START: withdrawn before the first core edge after
    the issuing TCK edge, from that edge on a run started at w that matches the model, the
    response dropped, then a TAP read of STATUS."""
    dut = env.dut
    tap = await env.tap_init()
    bench = TesterBench(env)
    latency = await learn_latency(env, bench)
    config = RunConfig(seed=0x5A27, patterns=2, shift_len=env.max_len, divider=2, capture=3)
    counts = {False: 0, True: 0}

    async def body(point, offset):
        label = f"TAP reset at {point}{offset:+d} ps of a TAP START"
        await env.slice_reset()
        written = await configure(env, config)
        before = await env.read("STATUS")
        await env.edge_log_start()
        access = TckAccess(REG["CMD"], lm.CMD_START, write=1)
        await access.drive(env, point, offset)
        await env.cycles(written.cycles() + 60)
        records = await env.edge_log_stop()
        rule, w = outcome_rule(access, latency, label)
        counts[rule] += 1
        requested = [r.edge for r in records if r.quiesce_req == 1]
        performed = bool(requested)
        assert performed == rule, f"{label}: run started {performed}, expected {rule}"
        if performed:
            assert requested[0] == w + 2, (
                f"{label}: quiesce_req_o first high at {requested[0]}, START at w = {w}")
            prediction = env.predict(written)
            status = await env.wait_done(written.cycles() + 200)
            outcome = await env.collect(written, prediction, written.expect, status, w)
            env.check(outcome, label)
        else:
            status = await env.read("STATUS")
            assert status == before, f"{label}: STATUS 0x{before:x} -> 0x{status:x}"
            assert await env.read("IRQ_STATUS") == 0, f"{label}: interrupt without a run"
        await dropped_result(env, label)
        data, err = await tap.read(REG["STATUS"])
        assert (data, err) == (status, 0), f"{label}: TAP STATUS 0x{data:x}, APB 0x{status:x}"

    await each_case(env, bench, tck_cases(), body)
    dut._log.info(f"{counts[True]} cases performed, {counts[False]} withdrawn")


# -----------------------------------------------------------------------------
# Core reset before a performed TAP write's result reaches the TAP
# -----------------------------------------------------------------------------
RESULT_CASES = (
    [("mode", target, offset) for target, offset in
     ((0, 1), (0, CLK_PERIOD_PS // 4), (0, LOW_PHASE_PS - 1), (1, -1), (1, 1),
      (1, CLK_PERIOD_PS // 4), (2, -1), (4, 1), (20, 1))]
    + [("start", target, offset) for target, offset in
       ((2, 1), (2, CLK_PERIOD_PS // 4), (3, -1), (6, 1))]
    + [("start held", target, offset) for target, offset in ((5, 1), (6, -1), (9, 1))]
)


@lbist_test(test_clock=False)
async def core_reset_before_tap_result(env):
    """Core reset after a TAP write is performed at w and before its result reaches the TAP,
    which has TCK stopped: the error status, and the write took effect (a mode write takes
    the slice when the reset follows w+1, a START raises quiesce_req_o or loads the held
    slice), while every register returns to its reset value."""
    dut = env.dut
    bus = TimedApb(env)
    tap = await env.tap_init()
    bench = TesterBench(env)
    latency = await learn_latency(env, bench)
    config = RunConfig(seed=0x2E5, patterns=2, shift_len=env.max_len, divider=2, capture=3)

    async def body(kind, target, offset):
        label = f"core reset at w+{target}{offset:+d} ps after a TAP {kind} write"
        held = kind == "start held"
        if held:
            if level(dut.test_mode_o) != 1:
                await env.run_and_check(RunConfig(seed=0x4E1D, patterns=1, shift_len=env.max_len),
                                        "run that takes the slice")
        else:
            await env.slice_reset()
        if kind == "mode":
            access = TckAccess(REG["MODE"], lm.MODE_COMPRESSED, write=1)
        else:
            await configure(env, config)
            access = TckAccess(REG["CMD"], lm.CMD_START, write=1)
        await env.edge_log_start()

        # The reset lands at w + target; TCK stops after the issuing rise
        driver = cocotb.start_soon(access.drive(env, stop_after_issue=True))
        while access.first_rise is None:
            await FallingEdge(dut.clk_i)
        w = core_edges_at(access.issue_time) + latency

        async def inject():
            await at_offset(env, w + target, offset)
            dut.rst_ni.value = 0
            return await release_pin(env, dut.rst_ni, 5)

        release = await cocotb.start_soon(inject())
        await driver
        env.model.core_reset()
        first_after = first_edge_after(w + target, offset) + CORE_RESET_EDGES
        taken = held or (kind == "mode" and first_after > w + 1)
        status = lm.STATUS_TEST_MODE if taken else 0
        first = await bus.read("STATUS", edge=release + 4)
        assert (first.edge, first.err, first.rdata) == (release + 4, 0, status), (
            f"{label}: first read of STATUS {first}, expected 0x{status:x}")
        await env.cycles(8)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        values = await read_all(env)
        check_reset_values(values, status=status, what=f"{label}: ")
        assert level(dut.test_mode_o) == int(taken), f"{label}: test_mode_o, taken {taken}"

        # The write took effect before the reset
        if kind == "start":
            assert edges[w + 2].quiesce_req == 1 and edges[w + 1].quiesce_req == 0, (
                f"{label}: quiesce_req_o not raised after w+1 = {w + 1}")
        elif kind == "start held":
            assert (edges[w + 5].pulse, edges[w + 5].scan_en) == (1, 1), (
                f"{label}: no init pulse at e0+4 = {w + 5}")
            env.model.lfsr = None
        for record in records:
            if record.edge >= max(first_after, w + 2):
                assert record.pulse == int(not taken), (
                    f"{label}: scan pulse {record.pulse} at edge {record.edge}, taken {taken}")

        # TCK again: the access completes with the error status, and the next one normally
        tap.jtag.clock_gated = True
        tap.park()
        _, err = await tap.result()
        assert err == 1, f"{label}: the write completed without the error status"
        data, err = await tap.read(REG["MODE"])
        assert (data, err) == (lm.MODE_FUNCTIONAL, 0), f"{label}: TAP read of MODE {data} err {err}"

    await each_case(env, bench, RESULT_CASES, body)


# -----------------------------------------------------------------------------
# Status word across the clock crossing
# -----------------------------------------------------------------------------
def tap_word(status, mode):
    """STATUS bits 7:0 and MODE in bits 9:8, as the STATUS instruction captures them."""
    return (mode << 8) | status


async def timed_write(env, name, data):
    """APB write; returns (the time before it, the time after it), between which it is performed."""
    before = now_ps()
    err = await env.apb_write(REG[name], data)
    assert err == 0, f"write of {data:#x} to {name} refused"
    return before, now_ps()


async def poll_from_idle(env):
    """STATUS into the instruction register, then chained STATUS scans from Run-Test/Idle."""
    await env.tap.scan("STATUS", 0)
    poller = StatusPoller(env.dut, TAP_STATUS_BITS)
    poller.start()
    return poller


@lbist_test(test_clock=False)
async def status_word_at_run_end_and_mode_change(env):
    """STATUS polled through the TAP while runs start and end, while MODE goes from a tester
    mode to LBIST, and across a TAP reset and a core reset: every capture is a word that the
    status and MODE held within the capture's age window."""
    dut = env.dut
    tap = await env.tap_init()
    config = RunConfig(seed=0x5E1F, patterns=2, shift_len=env.max_len)
    problems = []

    # The first run takes the slice, so TEST_MODE is set from then on
    await env.run_and_check(config, "first run")
    passed = tap_word(lm.STATUS_DONE | lm.STATUS_PASS | lm.STATUS_TEST_MODE, lm.MODE_LBIST)
    running = tap_word(lm.STATUS_BUSY | lm.STATUS_TEST_MODE, lm.MODE_LBIST)
    compressed = tap_word(lm.STATUS_DONE | lm.STATUS_PASS | lm.STATUS_TEST_MODE,
                          lm.MODE_COMPRESSED)
    timeline = StatusTimeline(passed, TCK_PERIOD_PS, CLK_PERIOD_PS)
    irq = IrqWatch(dut)
    period_cycles = (TAP_STATUS_BITS + 4) * TCK_PERIOD_PS // CLK_PERIOD_PS

    # Runs whose ends step across the capture period
    poller = await poll_from_idle(env)
    for index in range(period_cycles // 4):
        written = await configure(env, config, irq_enable=lm.IRQ_DONE)
        env.predict(written)
        await poller.next_capture()
        await env.cycles(1 + 4 * index)
        earliest, latest = await timed_write(env, "CMD", lm.CMD_START)
        timeline.change(earliest, latest, running)
        rise = await irq.next_rise(index, written.cycles() + 400)
        timeline.change(rise - 2 * CLK_PERIOD_PS, rise, passed)
        await env.cycles(2 * period_cycles)
    await poller.stop()
    dut._log.info(f"runs: {timeline.summary(poller.captures)}")
    problems += timeline.check(poller.captures, "runs", TAP_STATUS_BITS)

    # Compressed mode entered through the TAP, then LBIST written by APB at a
    # time that steps across the capture period
    mode_captures = []
    for index in range(period_cycles // 4):
        before = now_ps()
        err = await tap.write(REG["MODE"], lm.MODE_COMPRESSED)
        assert err == 0, "TAP write of compressed mode refused"
        timeline.change(before, now_ps(), compressed)
        poller = await poll_from_idle(env)
        await poller.next_capture()
        await env.cycles(1 + 4 * index)
        earliest, latest = await timed_write(env, "MODE", lm.MODE_LBIST)
        timeline.change(earliest, latest, passed)
        await env.cycles(2 * period_cycles)
        await poller.stop()
        mode_captures += poller.captures
        problems += timeline.check(poller.captures, f"mode change {index}", TAP_STATUS_BITS)
    dut._log.info(f"mode changes: {timeline.summary(mode_captures)}")

    # A TAP reset alone, then STATUS captured at the earliest edge after it,
    # the 13th rising edge after the reset ends
    tap.jtag.clock_gated = True
    await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 0
    dut.tms_i.value = 1
    for _ in range(3):
        await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 1
    for tms in (1, 0, 1, 1, 0, 0):
        await FallingEdge(dut.tck_i)
        dut.tms_i.value = tms
    for bit in range(4):
        await FallingEdge(dut.tck_i)
        dut.tms_i.value = int(bit == 3)
        dut.tdi_i.value = (IR_STATUS >> bit) & 1
    await FallingEdge(dut.tck_i)
    dut.tms_i.value = 1
    await RisingEdge(dut.tck_i)
    poller = StatusPoller(dut, TAP_STATUS_BITS)
    poller.start()
    await poller.next_capture()
    await poller.next_capture()

    # A core reset alone in mid-polling. STATUS and MODE return to zero, and
    # TEST_MODE comes back with the end of the reset because the slice stays
    # taken and its synchronizer is not reset.
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    fall = now_ps()
    timeline.change(fall, fall + 4 * CLK_PERIOD_PS, 0)
    await env.cycles(3 * period_cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    rise = now_ps()
    timeline.change(rise, rise + 5 * CLK_PERIOD_PS, tap_word(lm.STATUS_TEST_MODE, 0))
    await env.cycles(2 * period_cycles)
    await poller.stop()
    tap.park()
    problems += timeline.check(poller.captures, "TAP reset and core reset", TAP_STATUS_BITS)

    first = poller.captures[0][1]
    if first != passed:
        problems.append(f"first capture after the TAP reset {first:#05x}, expected {passed:#05x}")
    delays = model_delays(dut.u_top.u_tap)
    dut._log.info(f"synchronizer model held back {delays} bits of the TAP's synchronizers")
    assert delays, "no bit held back: the synchronizer model is not in place"
    assert not problems, f"{len(problems)} problems:\n  " + "\n  ".join(problems[:25])

# =============================================================================
# test_lb_seq_unit.py
# Per-edge tests of the LBIST run sequencer
# =============================================================================
"""Expected values follow the interface specification, sections 5.1 to 5.3
and 6.4, and the sequencer contracts of the microarchitecture, sections 2.1
to 2.3. Entry ``t`` of a trace holds the outputs in the cycle that ends at
core edge ``t``, which is what the specification calls the value for edge
``t``; an output registered at edge ``t-1`` appears there."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
IDLE, QUIESCE, HANDOVER, INIT, LOAD, SETTLE, CAPTURE, RELAX, UNLOAD, COMPARE = range(10)
ERR_NONE, ERR_TIMEOUT, ERR_SLICE_RESET = 0, 3, 4

T0, T1 = 4, 2
CLOCK_NS = 2
EXPECT = 0x0123_4567_89AB_CDEF

SCAN_FIELDS = ("pulse", "scan_en", "lfsr_load", "lfsr_shift", "misr_clear", "misr_shift")


@dataclass
class Config:
    divider: int
    shift_len: int
    settle: int
    capture: int
    patterns: int
    timeout: int = 16


@dataclass
class Row:
    phase: int
    pulse: int = 0
    scan_en: int = 0
    lfsr_load: int = 0
    lfsr_shift: int = 0
    misr_clear: int = 0
    misr_shift: int = 0


# -----------------------------------------------------------------------------
# Run sequence table, interface specification section 5.2
# -----------------------------------------------------------------------------
def run_table(cfg):
    """Rows of edges 1 to E+1 relative to e0, the unload ends and E.

    Edge 1's pulse, when the slice had its functional clock, is given by the
    clock controller's functional owner, which it clears only at the edge
    after take (microarchitecture section 2.2), so the sequencer's own pulse
    request is low there."""
    d, s, g, k, p = cfg.divider, cfg.shift_len, cfg.settle, cfg.capture, cfg.patterns
    sd = s * d
    rows = {}
    for n in (1, 2, 3):
        rows[n] = Row(HANDOVER)
    rows[4] = Row(INIT, pulse=1, scan_en=1, lfsr_load=1, misr_clear=1)

    load_pulses = {4 + j * d for j in range(1, s + 1)}
    for n in range(5, 4 + sd + 1):
        rows[n] = Row(LOAD, pulse=int(n in load_pulses), scan_en=1, lfsr_shift=1)

    unload_ends = []
    for pattern in range(1, p + 1):
        b = 4 + sd + (pattern - 1) * (sd + 2 * g + k)
        for n in range(b + 1, b + g + 1):
            rows[n] = Row(SETTLE)
        for n in range(b + g + 1, b + g + k + 1):
            rows[n] = Row(CAPTURE, pulse=1)
        for n in range(b + g + k + 1, b + 2 * g + k + 1):
            rows[n] = Row(RELAX)
        unload_pulses = {b + 2 * g + k + j * d for j in range(1, s + 1)}
        for n in range(b + 2 * g + k + 1, b + 2 * g + k + sd + 1):
            rows[n] = Row(
                UNLOAD,
                pulse=int(n in unload_pulses),
                scan_en=1,
                lfsr_shift=1,
                misr_shift=1,
            )
        unload_ends.append(b + 2 * g + k + sd)

    e = 4 + sd + p * (sd + 2 * g + k)
    rows[e + 1] = Row(COMPARE)
    assert sorted(rows) == list(range(1, e + 2))
    assert unload_ends[-1] == e
    assert e + T1 == T0 + p * (sd + 2 * g + k) + sd + T1
    return rows, unload_ends, e


# -----------------------------------------------------------------------------
# One run: stimulus and expected trace
# -----------------------------------------------------------------------------
@dataclass
class Case:
    cfg: Config
    start: int = 3
    skip: bool = False
    ack_after: int | None = 2
    aborts: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    misr_match: bool = True
    tail: int = 4
    name: str = ""


@dataclass
class Outcome:
    e0: int | None
    end: int
    pass_: int = 0
    fail: int = 0
    aborted: int = 0
    err: int = ERR_NONE
    compare_edge: int | None = None


def outcome_of(case, e):
    """End edge (the edge at which the sequencer registers done) and result."""
    c, q = case.start, case.cfg.timeout
    if case.skip:
        ack_edge = None
        e0 = c
    else:
        ack_edge = c + case.ack_after if case.ack_after is not None and case.ack_after <= q else None
        e0 = ack_edge

    # Without an interruption: compare at E+1, or the last quiesce sample
    natural = e0 + e + 1 if e0 is not None else c + q

    # Abort (section 5.3) and slice reset (section 6.4), seen from edge C+1;
    # a reset already seen when the start is taken ends the run at C+1
    abort_edge = min((a for a in case.aborts if a > c), default=None)
    reset_edges = [r for r in case.resets if r > c]
    if c in case.resets:
        reset_edges.append(c + 1)
    reset_edge = min(reset_edges, default=None)
    stops = [x for x in (abort_edge, reset_edge) if x is not None and x <= natural]

    if stops:
        end = min(stops)
        if ack_edge is not None and end <= ack_edge:
            e0 = None
        if reset_edge == end:
            return Outcome(e0, end, err=ERR_SLICE_RESET)
        return Outcome(e0, end, aborted=1)
    if e0 is None:
        return Outcome(None, natural, err=ERR_TIMEOUT)
    if case.misr_match:
        return Outcome(e0, natural, pass_=1, compare_edge=natural)
    return Outcome(e0, natural, fail=1, compare_edge=natural)


def expected_trace(case):
    rows, unload_ends, e = run_table(case.cfg)
    out = outcome_of(case, e)
    c, x, e0 = case.start, out.end, out.e0
    last = x + 1 + case.tail
    trace = {}
    for t in range(1, last + 1):
        exp = {name: 0 for name in SCAN_FIELDS}
        exp.update(take=0, quiesce_req=0, busy=0, done=0, phase=IDLE)
        if c < t <= x:
            exp["busy"] = 1
            if e0 is not None and t > e0:
                row = rows[t - e0]
                exp["phase"] = row.phase
                for name in SCAN_FIELDS:
                    exp[name] = getattr(row, name)
            else:
                exp["phase"] = QUIESCE
        if e0 is not None and t == e0 + 1:
            exp["take"] = 1
        if not case.skip and c < t <= x + 1:
            exp["quiesce_req"] = 1
        if t == x + 1:
            exp.update(done=1, pass_=out.pass_, fail=out.fail, aborted=out.aborted, err=out.err)
            # T1 is two compare cycles, E+1 and E+2, so a run that reaches
            # its compare shows it up to the edge that sets DONE
            if out.compare_edge is not None:
                exp["phase"] = COMPARE
        if t > c:
            limit = min(t - 1, x)
            exp["patterns_done"] = (
                0 if e0 is None else sum(1 for u in unload_ends if e0 + u <= limit)
            )
            exp["cycles"] = 0 if e0 is None else max(0, min(t - 1, x + 1) - e0)
        trace[t] = exp
    return trace, out, last


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Sequencer:
    """Drives the sequencer at falling edges and checks every cycle."""

    OUTPUTS = {
        "pulse": "pulse_o",
        "scan_en": "scan_en_o",
        "lfsr_load": "lfsr_load_o",
        "lfsr_shift": "lfsr_shift_o",
        "misr_clear": "misr_clear_o",
        "misr_shift": "misr_shift_o",
        "take": "take_o",
        "quiesce_req": "quiesce_req_o",
        "busy": "busy_o",
        "done": "done_o",
        "phase": "phase_o",
        "pass_": "pass_o",
        "fail": "fail_o",
        "aborted": "aborted_o",
        "err": "err_o",
        "patterns_done": "patterns_done_o",
        "cycles": "cycles_o",
    }

    def __init__(self, dut):
        self.dut = dut
        self.errors = []

    async def reset(self, cfg):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("start_i", "abort_i", "slice_taken_i", "slice_in_reset_i", "quiesce_ack_i"):
            getattr(dut, name).value = 0
        dut.seed_i.value = 1
        dut.expect_i.value = EXPECT
        dut.misr_i.value = 0
        self.configure(cfg)
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def configure(self, cfg):
        dut = self.dut
        dut.divider_i.value = cfg.divider
        dut.shift_len_i.value = cfg.shift_len
        dut.settle_i.value = cfg.settle
        dut.capture_i.value = cfg.capture
        dut.patterns_i.value = cfg.patterns
        dut.timeout_i.value = cfg.timeout

    def sample(self):
        return {key: int(getattr(self.dut, port).value) for key, port in self.OUTPUTS.items()}

    def drive(self, case, out, t):
        dut = self.dut
        in_reset = t in case.resets
        dut.start_i.value = int(t == case.start)
        dut.abort_i.value = int(t in case.aborts)
        dut.slice_in_reset_i.value = int(in_reset)
        # test_mode_o falls with the slice reset itself, two edges before the
        # synchronized reset reaches the sequencer
        first_reset = min(case.resets, default=None)
        taken = case.skip and (first_reset is None or t < first_reset - 2)
        dut.slice_taken_i.value = int(taken)
        acking = (
            not case.skip
            and case.ack_after is not None
            and case.start + case.ack_after <= t <= out.end + 1
        )
        dut.quiesce_ack_i.value = int(acking)
        at_compare = out.compare_edge is not None and t == out.compare_edge
        if case.misr_match:
            dut.misr_i.value = EXPECT if at_compare else EXPECT ^ (1 << 63)
        else:
            dut.misr_i.value = EXPECT ^ 1 if at_compare else EXPECT

    async def run(self, case, configure=True):
        """One run from the present falling edge; edge 1 is the next rising edge."""
        if configure:
            assert case.start >= 2, "the configuration settles one edge before the start"
            self.configure(case.cfg)
        trace, out, last = expected_trace(case)
        label = case.name or str(case.cfg)
        for t in range(1, last + 1):
            if t > 1:
                await FallingEdge(self.dut.clk_i)
            got = self.sample()
            for key, value in trace[t].items():
                if got[key] != value and len(self.errors) < 40:
                    self.errors.append(f"{label} edge {t}: {key} = {got[key]}, expected {value}")
            self.drive(case, out, t)
        await FallingEdge(self.dut.clk_i)
        return out

    def check(self):
        for line in self.errors:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def run_cases(dut, cases):
    seq = Sequencer(dut)
    await seq.reset(cases[0].cfg)
    await FallingEdge(dut.clk_i)
    for case in cases:
        await seq.run(case)
    seq.check()


def first_edge(cfg, phase, pattern=1):
    """First edge of a phase, relative to e0, in the given pattern."""
    rows, _, _ = run_table(cfg)
    edges = [n for n, row in sorted(rows.items()) if row.phase == phase]
    if phase in (SETTLE, CAPTURE, RELAX, UNLOAD):
        length = {SETTLE: cfg.settle, CAPTURE: cfg.capture, RELAX: cfg.settle}.get(
            phase, cfg.shift_len * cfg.divider
        )
        return edges[(pattern - 1) * length]
    return edges[0]


# -----------------------------------------------------------------------------
# Schedules
# -----------------------------------------------------------------------------
@cocotb.test()
async def schedule_d1_s1_skipped(dut):
    """D=1, S=1, shortest settle and one capture pulse, slice already taken."""
    cfg = Config(divider=1, shift_len=1, settle=2, capture=1, patterns=3)
    await run_cases(dut, [Case(cfg, skip=True)])


@cocotb.test()
async def schedule_d8_k4_g15(dut):
    """D=8, four capture pulses, longest settle, after a handshake."""
    cfg = Config(divider=8, shift_len=3, settle=15, capture=4, patterns=2, timeout=10)
    await run_cases(dut, [Case(cfg, ack_after=3), Case(cfg, skip=True, misr_match=False)])


@cocotb.test()
async def schedule_dividers(dut):
    """Every divider with short and odd shift lengths, pass and fail."""
    cases = []
    for divider in (1, 2, 4, 8):
        for shift_len, capture, settle, patterns in ((1, 1, 2, 1), (2, 2, 3, 2), (7, 3, 5, 3)):
            cfg = Config(divider, shift_len, settle, capture, patterns, timeout=8)
            cases.append(Case(cfg, ack_after=1 + shift_len % 3))
            cases.append(Case(cfg, skip=True, misr_match=False))
    await run_cases(dut, cases)


@cocotb.test()
async def schedule_random(dut):
    """Random configurations and handshakes on a fixed seed."""
    rng = random.Random(20261)
    cases = []
    for _ in range(24):
        cfg = Config(
            divider=rng.choice((1, 2, 4, 8)),
            shift_len=rng.choice((1, 2, 3, rng.randint(4, 40))),
            settle=rng.randint(2, 15),
            capture=rng.randint(1, 4),
            patterns=rng.randint(1, 5),
            timeout=rng.randint(1, 12),
        )
        skip = rng.random() < 0.3
        cases.append(
            Case(
                cfg,
                start=rng.randint(2, 5),
                skip=skip,
                ack_after=rng.randint(1, 12),
                misr_match=rng.random() < 0.5,
                tail=rng.randint(1, 4),
            )
        )
    await run_cases(dut, cases)


@cocotb.test()
async def schedule_longest_shift(dut):
    """S=1,024 at D=1 and D=2."""
    cases = [
        Case(Config(1, 1024, 2, 2, 2)),
        Case(Config(2, 1024, 3, 1, 1), skip=True),
    ]
    await run_cases(dut, cases)


@cocotb.test()
async def back_to_back_runs(dut):
    """A start at the first edge the register file allows after a done.

    The register file sees done at X+1 and can perform the next START there,
    so start_i is sampled at X+2, the first edge of the next case."""
    cfg = Config(2, 3, 2, 2, 2, timeout=4)
    seq = Sequencer(dut)
    await seq.reset(cfg)
    await FallingEdge(dut.clk_i)
    await seq.run(Case(cfg, ack_after=2, tail=0))
    await seq.run(Case(cfg, start=1, skip=True, tail=0), configure=False)
    await seq.run(Case(cfg, start=1, ack_after=None, tail=0), configure=False)
    await seq.run(Case(cfg, start=1, ack_after=4, misr_match=False), configure=False)
    seq.check()


# -----------------------------------------------------------------------------
# Quiesce handshake
# -----------------------------------------------------------------------------
@cocotb.test()
async def quiesce_timeout(dut):
    """Samples at the Q edges after the start: no acknowledge, first, last."""
    cases = [
        Case(Config(1, 2, 2, 1, 1, timeout=1), ack_after=None, name="Q=1 none"),
        Case(Config(1, 2, 2, 1, 1, timeout=1), ack_after=1, name="Q=1 first"),
        Case(Config(1, 2, 2, 1, 1, timeout=1), ack_after=2, name="Q=1 late"),
        Case(Config(4, 2, 2, 1, 1, timeout=6), ack_after=None, name="Q=6 none"),
        Case(Config(4, 2, 2, 1, 1, timeout=6), ack_after=6, name="Q=6 last"),
        Case(Config(4, 2, 2, 1, 1, timeout=6), ack_after=7, name="Q=6 late"),
        Case(Config(2, 2, 2, 2, 1, timeout=300), ack_after=None, name="Q=300 none"),
    ]
    await run_cases(dut, cases)


# -----------------------------------------------------------------------------
# Abort and slice reset
# -----------------------------------------------------------------------------
PHASES = {
    "handover": HANDOVER,
    "init": INIT,
    "load": LOAD,
    "settle": SETTLE,
    "capture": CAPTURE,
    "relax": RELAX,
    "unload": UNLOAD,
    "compare": COMPARE,
}


def interrupt_cases(kind):
    """An abort or slice reset at each phase, at a phase's first edge and inside it."""
    cfg = Config(divider=4, shift_len=3, settle=3, capture=3, patterns=2, timeout=9)
    start, ack = 3, 4
    e0 = start + ack
    cases = []

    def add(edge, name, skip=False, length=1):
        edges = list(range(edge, edge + length))
        if kind == "abort":
            cases.append(Case(cfg, start=start, skip=skip, ack_after=ack, aborts=edges, name=name))
        else:
            cases.append(Case(cfg, start=start, skip=skip, ack_after=ack, resets=edges, name=name))

    length = 1 if kind == "abort" else 3
    add(start + 2, "quiesce", length=length)
    add(e0, "same edge as acknowledge", length=length)
    for name, phase in PHASES.items():
        add(e0 + first_edge(cfg, phase), name, length=length)
        if phase not in (INIT, COMPARE):
            add(e0 + first_edge(cfg, phase) + 1, name + " second edge", length=length)
    add(e0 + first_edge(cfg, UNLOAD, pattern=2) + 5, "unload mid-step", length=length)
    add(start + first_edge(cfg, LOAD) + 2, "load skipped handshake", skip=True, length=length)
    _, _, e = run_table(cfg)
    add(e0 + e, "last unload pulse", length=length)
    return cases


@cocotb.test()
async def abort_each_phase(dut):
    """ABORT seen at every phase, including the edge of the acknowledge."""
    await run_cases(dut, interrupt_cases("abort"))


@cocotb.test()
async def abort_idle_and_after_end(dut):
    """An abort while idle, or one edge after the compare, changes nothing."""
    cfg = Config(2, 2, 2, 1, 2, timeout=5)
    _, _, e = run_table(cfg)
    cases = [
        Case(cfg, start=4, skip=True, aborts=[2], name="idle"),
        Case(cfg, start=3, skip=True, aborts=[3 + e + 2], name="after compare"),
        Case(cfg, start=3, ack_after=None, aborts=[3 + 5 + 1], name="after timeout"),
    ]
    await run_cases(dut, cases)


@cocotb.test()
async def abort_then_smaller_divider(dut):
    """A run cut in mid-step at D=8, then runs at D=1 and D=2."""
    wide = Config(divider=8, shift_len=4, settle=2, capture=2, patterns=1, timeout=4)
    cases = [
        Case(wide, start=3, skip=True, aborts=[3 + first_edge(wide, LOAD) + 3], name="D=8 cut"),
        Case(Config(1, 3, 2, 1, 2, timeout=4), start=2, skip=True, name="D=1 after"),
        Case(wide, start=3, ack_after=2, resets=[5 + first_edge(wide, UNLOAD) + 5], name="D=8 reset"),
        Case(Config(2, 2, 3, 4, 1, timeout=4), start=2, ack_after=1, name="D=2 after"),
    ]
    await run_cases(dut, cases)


@cocotb.test()
async def slice_reset_each_phase(dut):
    """A synchronized slice reset at every phase ends the run with SLICE_RESET."""
    await run_cases(dut, interrupt_cases("reset"))


@cocotb.test()
async def slice_reset_meets_abort(dut):
    """Slice reset at the start edge, and a reset and an abort in one edge.

    A slice that was taken is untaken before its reset is seen, so a reset
    at the start edge always meets the handshake."""
    cfg = Config(1, 4, 2, 2, 2, timeout=6)
    cases = [
        Case(cfg, start=3, ack_after=2, resets=[3], name="reset at start"),
        Case(cfg, start=3, ack_after=2, resets=[9, 10], aborts=[9], name="reset and abort"),
        Case(cfg, start=3, ack_after=None, resets=[9], name="reset on last sample"),
    ]
    await run_cases(dut, cases)


# -----------------------------------------------------------------------------
# Cycle count past the split of its two halves
# -----------------------------------------------------------------------------
@cocotb.test()
async def cycle_count_carry(dut):
    """CYCLES and PATTERNS_DONE stay exact where the count passes 2^20.

    The run is too long to check every edge in Python, so counts are read
    on a few consecutive edges around each power of two and at the end."""
    cfg = Config(divider=8, shift_len=1024, settle=15, capture=4, patterns=128)
    case = Case(cfg, start=3, skip=True)
    rows, unload_ends, e = run_table(cfg)
    out = outcome_of(case, e)
    e0 = out.e0
    assert e + T1 > 1 << 20

    seq = Sequencer(dut)
    await seq.reset(cfg)
    await FallingEdge(dut.clk_i)
    dut.slice_taken_i.value = 1
    dut.misr_i.value = EXPECT ^ 1

    # Start, one edge at a time
    t = 1
    while t <= case.start:
        dut.start_i.value = int(t == case.start)
        await FallingEdge(dut.clk_i)
        t += 1
    dut.start_i.value = 0

    probes = []
    probes.extend(range(e0 + (1 << 20) - 2, e0 + (1 << 20) + 3))
    probes.extend(range(e0 + e - 1, e0 + e + 5))

    for probe in probes:
        # A timer wakes Python once per jump; it lands between edges and the
        # falling edge after it is the one before edge probe
        if probe > t + 1:
            await Timer(CLOCK_NS * (probe - t - 1) + CLOCK_NS / 4, unit="ns")
            await FallingEdge(dut.clk_i)
            t = probe
        elif probe == t + 1:
            await FallingEdge(dut.clk_i)
            t = probe
        got = seq.sample()
        exp_cycles = max(0, min(t - 1, out.end + 1) - e0)
        exp_patterns = sum(1 for u in unload_ends if e0 + u <= min(t - 1, out.end))
        if got["cycles"] != exp_cycles:
            seq.errors.append(f"edge {t}: cycles = {got['cycles']}, expected {exp_cycles}")
        if got["patterns_done"] != exp_patterns:
            seq.errors.append(
                f"edge {t}: patterns_done = {got['patterns_done']}, expected {exp_patterns}"
            )
        if t <= out.end:
            row = rows[t - e0]
            for name in SCAN_FIELDS + ("phase",):
                if got[name] != getattr(row, name):
                    seq.errors.append(
                        f"edge {t}: {name} = {got[name]}, expected {getattr(row, name)}"
                    )
        if t == out.end + 1 and not (got["done"] and got["pass_"]):
            seq.errors.append(f"edge {t}: no passing done")
        dut.misr_i.value = EXPECT if t == out.compare_edge else EXPECT ^ 1
    seq.check()
    assert out.end + 1 - e0 == T0 + cfg.patterns * (8192 + 34) + 8192 + T1

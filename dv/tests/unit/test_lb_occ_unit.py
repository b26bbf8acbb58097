# =============================================================================
# test_lb_occ_unit.py
# Clock controller edge timing, owners and resets
# =============================================================================
"""Expected edges follow the logic test interface specification, sections
3, 5.2, 6.5 and 7. Edge n is the n-th rising edge of clk_i, and the trace
entry of edge n holds the values in the cycle that edge n starts."""

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

# -----------------------------------------------------------------------------
# Clocks, in picoseconds
# -----------------------------------------------------------------------------
CORE_HALF = 833
CORE_PERIOD = 2 * CORE_HALF
TESTER_HALF = 5150

FUNC, LBIST, COMP, BYPASS = 0, 1, 2, 3

TRACED = ("test_mode_o", "slice_taken_o", "slice_in_reset_o", "burst_busy_o",
          "clk_sel_o", "core_en_o", "tester_en_o")


def level(signal):
    try:
        return int(signal.value)
    except ValueError:
        return -1


def now():
    return get_sim_time(unit="ps")


# -----------------------------------------------------------------------------
# Run pulses of the specification's run sequence, relative to e0
# -----------------------------------------------------------------------------
def run_pulses(shift, divider, settle, capture, patterns):
    pulses = [4] + [4 + j * divider for j in range(1, shift + 1)]
    for p in range(1, patterns + 1):
        base = 4 + shift * divider + (p - 1) * (shift * divider + 2 * settle + capture)
        pulses += [base + settle + i for i in range(1, capture + 1)]
        pulses += [base + 2 * settle + capture + j * divider for j in range(1, shift + 1)]
    end = 4 + shift * divider + patterns * (shift * divider + 2 * settle + capture)
    return pulses, end + 2


# -----------------------------------------------------------------------------
# Bench: clock drivers, scan clock monitor and per-edge trace
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.core_rise = None
        self.core_fall = None
        self.tester_rise = None
        self.tester_fall = None
        self.tester_running = False
        self.trace = {}
        self.core_pulses = []
        self.tester_pulses = []
        self.errors = []
        self.exempt = 0
        self.slice_low = []
        self.scan_rise = None
        self.scan_source = None
        self.scan_fall = None

    # Core clock, with the trace taken just before each falling edge
    async def core_clock(self):
        clk = self.dut.clk_i
        clk.value = 0
        await Timer(CORE_HALF, unit="ps")
        while True:
            self.edge += 1
            self.core_rise = now()
            clk.value = 1
            await Timer(CORE_HALF, unit="ps")
            self.trace[self.edge] = {name: level(getattr(self.dut, name)) for name in TRACED}
            self.core_fall = now()
            clk.value = 0
            await Timer(CORE_HALF, unit="ps")

    async def tester_edge(self, value):
        if value:
            self.tester_rise = now()
        else:
            self.tester_fall = now()
        self.dut.test_clk_i.value = value
        await Timer(TESTER_HALF, unit="ps")

    async def tester_pulses_out(self, count):
        for _ in range(count):
            await self.tester_edge(1)
            await self.tester_edge(0)

    async def tester_free_run(self):
        self.tester_running = True
        while self.tester_running:
            await self.tester_edge(1)
            await self.tester_edge(0)

    # Slice reset intervals, in which the specification allows any scan clock
    async def slice_watch(self):
        while True:
            await self.dut.slice_rst_ni.value_change
            if level(self.dut.slice_rst_ni) == 0:
                self.slice_low.append([now(), None])
            elif self.slice_low[-1][1] is None:
                self.slice_low[-1][1] = now()

    # The core's copy of test_mode_o moves only with a rising edge of clk_i
    async def taken_watch(self):
        taken = self.dut.slice_taken_o
        while True:
            await taken.value_change
            if now() != self.core_rise:
                self.fail(f"slice_taken_o changed to {level(taken)} between core edges")

    def in_slice_reset(self, start, stop):
        for low, high in self.slice_low:
            if start <= (high if high is not None else stop) and low <= stop:
                return True
        return False

    def fail(self, text):
        self.errors.append(f"{now()} ps: {text}")

    # Every high phase is a whole high phase of its source; every low phase
    # lasts at least half a core period
    async def scan_monitor(self):
        scan = self.dut.scan_clk_o
        while True:
            await scan.value_change
            value = level(scan)
            time = now()
            if value == 1:
                if self.scan_fall is not None and time - self.scan_fall < CORE_HALF:
                    if self.in_slice_reset(self.scan_fall, time):
                        self.exempt += 1
                    else:
                        self.fail(f"low phase of {time - self.scan_fall} ps")
                if time == self.core_rise:
                    self.scan_source = ("core", self.edge)
                elif time == self.tester_rise:
                    self.scan_source = ("tester", time)
                else:
                    self.scan_source = None
                self.scan_rise = time
            elif value == 0:
                self.scan_fall = time
                if self.scan_rise is None:
                    continue
                source = self.scan_source
                whole = source is not None and (
                    (source[0] == "core" and time == self.core_fall
                     and time - self.scan_rise == CORE_HALF)
                    or (source[0] == "tester" and time == self.tester_fall
                        and time - self.scan_rise == TESTER_HALF))
                if whole:
                    if source[0] == "core":
                        self.core_pulses.append(source[1])
                    else:
                        self.tester_pulses.append(source[1])
                elif self.in_slice_reset(self.scan_rise, time):
                    self.exempt += 1
                else:
                    self.fail(f"high phase {self.scan_rise} to {time} ps is no whole source phase")
            else:
                self.fail("scan clock unknown")

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.slice_rst_ni.value = 0
        dut.test_clk_i.value = 0
        dut.mode_i.value = FUNC
        dut.capture_i.value = 2
        dut.settle_i.value = 4
        dut.take_i.value = 0
        dut.pulse_i.value = 0
        dut.tester_se_i.value = 0
        await Timer(1, unit="ps")
        self.slice_low = [[now(), None]]
        cocotb.start_soon(self.slice_watch())
        cocotb.start_soon(self.core_clock())
        cocotb.start_soon(self.scan_monitor())
        cocotb.start_soon(self.taken_watch())
        await self.at_edge(4)
        await Timer(300, unit="ps")
        dut.rst_ni.value = 1
        dut.slice_rst_ni.value = 1
        await self.at_edge(10)
        assert level(dut.core_rst_no) == 1 and level(dut.slice_in_reset_o) == 0
        assert level(dut.slice_taken_o) == 0

    # Resume just after rising edge n
    async def at_edge(self, edge):
        assert edge > self.edge, f"edge {edge} already passed at {self.edge}"
        while self.edge < edge:
            await RisingEdge(self.dut.clk_i)

    async def edges(self, count):
        await self.at_edge(self.edge + count)

    def pulses(self, low, high):
        return sorted(n for n in self.core_pulses if low <= n <= high)

    def value(self, name, edge):
        return self.trace[edge][name]

    # Edge at which a traced value first takes its new level, searched from low
    def change_edge(self, name, low, high, new):
        for n in range(low, min(high, max(self.trace)) + 1):
            if self.trace[n][name] == new:
                return n
        return None

    def check_clean(self):
        self.dut._log.info(f"{self.exempt} scan clock phases inside a slice reset")
        assert not self.errors, "scan clock faults:\n" + "\n".join(self.errors[:10])

    # Mode write performed at the edge this returns
    async def write_mode(self, mode):
        await self.edges(1)
        self.dut.mode_i.value = mode
        return self.edge

    async def enter_tester(self, mode=COMP):
        w = await self.write_mode(mode)
        await self.at_edge(w + 8)
        return w

    # A pattern shifted on the tester clock, then a capture; returns edge a
    async def shift_and_capture(self, count):
        dut = self.dut
        await Timer(200, unit="ps")
        dut.tester_se_i.value = 1
        await Timer(3000, unit="ps")
        await self.tester_pulses_out(count)
        while not 150 < now() - self.core_rise < CORE_PERIOD - 150:
            await Timer(100, unit="ps")
        dut.tester_se_i.value = 0
        return self.edge + 1


def check_functional(bench, low, high):
    want = list(range(low, high + 1))
    got = bench.pulses(low, high)
    missing = sorted(set(want) - set(got))
    assert got == want, f"functional clock edges {low}..{high}: missing {missing}"


async def release_slice(bench):
    dut = bench.dut
    await Timer(400, unit="ps")
    dut.slice_rst_ni.value = 0
    start = bench.edge + 1
    await bench.edges(3)
    assert level(dut.slice_in_reset_o) == 1, "slice_in_reset_o not raised"
    await Timer(200, unit="ps")
    dut.slice_rst_ni.value = 1
    await bench.edges(8)
    assert level(dut.slice_in_reset_o) == 0, "slice_in_reset_o not lowered"
    assert level(dut.test_mode_o) == 0
    assert level(dut.clk_sel_o) == 0
    return start


# -----------------------------------------------------------------------------
# Functional clock and the run hand-over
# -----------------------------------------------------------------------------
@cocotb.test()
async def functional_clock(dut):
    bench = Bench(dut)
    await bench.start()
    await bench.edges(40)
    check_functional(bench, 4, bench.edge - 1)
    for n in range(11, bench.edge):
        assert bench.value("test_mode_o", n) == 0
        assert bench.value("slice_taken_o", n) == 0
        assert bench.value("clk_sel_o", n) == 0
        assert bench.value("burst_busy_o", n) == 0
    bench.check_clean()


@cocotb.parametrize(shape=[(3, 1, 2, 1, 2), (4, 2, 3, 4, 2), (2, 4, 2, 2, 1), (2, 8, 5, 3, 1)])
@cocotb.test()
async def run_handover(dut, shape):
    """Pulses of a run from the functional clock, sequencer pulses on the gate."""
    shift, divider, settle, capture, patterns = shape
    bench = Bench(dut)
    await bench.start()
    dut.mode_i.value = LBIST
    await bench.edges(6)
    pulses, done = run_pulses(shift, divider, settle, capture, patterns)
    e0 = bench.edge
    dut.take_i.value = 1
    dut.pulse_i.value = int(1 in pulses)
    for rel in range(1, done + 12):
        await bench.at_edge(e0 + rel)
        dut.take_i.value = 0
        dut.pulse_i.value = int(rel + 1 in pulses and rel + 1 > 1)
    await bench.edges(10)
    check_functional(bench, e0 - 10, e0 + 1)
    got = [n - e0 for n in bench.pulses(e0 + 2, bench.edge)]
    assert got == pulses, f"run pulses {got}, want {pulses}"
    assert bench.change_edge("test_mode_o", e0 - 5, e0 + 5, 1) == e0 + 1
    assert bench.change_edge("slice_taken_o", e0 - 5, e0 + 8, 1) == e0 + 3
    assert all(bench.value("clk_sel_o", n) == 0 for n in range(e0 - 5, bench.edge))
    assert level(dut.test_mode_o) == 1
    bench.check_clean()


@cocotb.test()
async def run_from_tester_clock(dut):
    """A core reset in a tester mode leaves the select on the tester clock, and
    the next run's hand-over moves it to the core clock at e0+3."""
    bench = Bench(dut)
    await bench.start()
    await bench.enter_tester(COMP)
    assert level(dut.clk_sel_o) == 1
    await Timer(300, unit="ps")
    dut.rst_ni.value = 0
    dut.mode_i.value = FUNC
    await bench.edges(4)
    dut.rst_ni.value = 1
    await bench.edges(6)
    assert level(dut.clk_sel_o) == 1 and level(dut.test_mode_o) == 1
    dut.mode_i.value = LBIST
    await bench.edges(3)
    e0 = bench.edge
    dut.take_i.value = 1
    await bench.at_edge(e0 + 1)
    dut.take_i.value = 0
    await bench.at_edge(e0 + 3)
    dut.pulse_i.value = 1
    await bench.at_edge(e0 + 4)
    dut.pulse_i.value = 0
    await bench.edges(6)
    assert bench.change_edge("clk_sel_o", e0, e0 + 6, 0) == e0 + 3
    assert bench.pulses(e0 - 15, bench.edge) == [e0 + 4]
    bench.check_clean()


# -----------------------------------------------------------------------------
# Tester modes
# -----------------------------------------------------------------------------
@cocotb.test()
async def tester_entry_and_exit(dut):
    bench = Bench(dut)
    await bench.start()
    w = await bench.write_mode(COMP)
    await bench.at_edge(w + 8)

    # Entry: last functional pulse, then the select and the tester gate
    check_functional(bench, w - 5, w + 1)
    assert bench.pulses(w + 2, bench.edge) == []
    assert bench.change_edge("test_mode_o", w - 2, w + 5, 1) == w + 1
    assert bench.change_edge("clk_sel_o", w - 2, w + 6, 1) == w + 3
    assert bench.change_edge("tester_en_o", w - 2, w + 6, 1) == w + 4

    # Shift on the tester clock
    count = len(bench.tester_pulses)
    await Timer(700, unit="ps")
    await bench.tester_pulses_out(6)
    assert len(bench.tester_pulses) == count + 6

    # Between the tester modes the tester clock stays
    v = await bench.write_mode(BYPASS)
    await bench.at_edge(v + 8)
    for n in range(v - 2, v + 8):
        assert bench.value("clk_sel_o", n) == 1 and bench.value("tester_en_o", n) == 1
    await Timer(700, unit="ps")
    await bench.tester_pulses_out(3)
    assert len(bench.tester_pulses) == count + 9

    # Exit: tester gate off, select back to the core clock, slice held
    x = await bench.write_mode(FUNC)
    await bench.at_edge(x + 20)
    assert bench.change_edge("tester_en_o", x - 2, x + 4, 0) == x + 1
    assert bench.change_edge("clk_sel_o", x - 2, x + 6, 0) == x + 3
    assert all(bench.value("test_mode_o", n) == 1 for n in range(w + 1, bench.edge))
    await Timer(700, unit="ps")
    await bench.tester_pulses_out(4)
    await bench.edges(4)
    assert len(bench.tester_pulses) == count + 9
    assert bench.pulses(w + 2, bench.edge) == []
    bench.check_clean()


@cocotb.parametrize(burst=[(2, 1), (4, 2), (3, 3), (15, 4), (7, 4)])
@cocotb.test()
async def capture_burst(dut, burst):
    settle, capture = burst
    bench = Bench(dut)
    await bench.start()
    dut.settle_i.value = settle
    dut.capture_i.value = capture
    w = await bench.enter_tester(COMP)
    for round_index in range(3):
        count = len(bench.tester_pulses)
        a = await bench.shift_and_capture(5 + round_index)
        assert len(bench.tester_pulses) == count + 5 + round_index
        await bench.at_edge(a + settle + capture + 12)

        want = [a + settle + 3 + i for i in range(capture)]
        got = bench.pulses(a - 20, bench.edge)
        assert got == want, f"burst pulses {got}, want {want} (a = {a})"
        assert bench.change_edge("clk_sel_o", a - 3, bench.edge, 0) == a + 2
        back = a + settle + capture + 5
        assert bench.change_edge("clk_sel_o", a + 2, bench.edge, 1) == back
        assert bench.change_edge("tester_en_o", a + 2, bench.edge, 1) == back + 1
        assert bench.value("tester_en_o", a + 2) == 0
        assert bench.value("burst_busy_o", a + 1) == 0
        assert all(bench.value("burst_busy_o", n) == 1 for n in range(a + 2, back + 1))
        assert bench.value("burst_busy_o", back + 1) == 0

        # The next pattern after the tester's wait passes whole
        await Timer(1000, unit="ps")
    assert all(bench.value("test_mode_o", n) == 1 for n in range(w + 1, bench.edge))
    bench.check_clean()


@cocotb.test()
async def exit_during_burst(dut):
    """Leaving the tester mode makes the owner Held, so a burst still running
    stops with the gate turned off after the write, like the tester gate."""
    bench = Bench(dut)
    await bench.start()
    dut.settle_i.value = 15
    dut.capture_i.value = 4
    await bench.enter_tester(BYPASS)
    a = await bench.shift_and_capture(4)
    await bench.at_edge(a + 18)
    w = await bench.write_mode(FUNC)
    assert w == a + 19
    await bench.edges(30)
    assert bench.pulses(a - 10, bench.edge) == [a + 18, a + 19, a + 20]
    for n in range(a + 2, bench.edge):
        assert bench.value("clk_sel_o", n) == 0 and bench.value("tester_en_o", n) == 0
        assert bench.value("test_mode_o", n) == 1
    assert bench.value("burst_busy_o", w + 1) == 0
    await Timer(700, unit="ps")
    count = len(bench.tester_pulses)
    await bench.tester_pulses_out(3)
    await bench.edges(3)
    assert len(bench.tester_pulses) == count
    bench.check_clean()


# -----------------------------------------------------------------------------
# Resets alone
# -----------------------------------------------------------------------------
@cocotb.parametrize(offset=[100, 2000, 6000])
@cocotb.test()
async def core_reset_mid_shift(dut, offset):
    """Core reset with the tester clock running: no runt, slice held, clock
    stopped until the slice reset."""
    bench = Bench(dut)
    await bench.start()
    await bench.enter_tester(COMP)
    await Timer(500, unit="ps")
    dut.tester_se_i.value = 1
    await Timer(2500, unit="ps")
    cocotb.start_soon(bench.tester_free_run())
    for _ in range(8):
        await RisingEdge(dut.test_clk_i)
    await Timer(offset, unit="ps")
    dut.rst_ni.value = 0
    dut.mode_i.value = FUNC
    hit = now()
    await bench.edges(6)
    dut.rst_ni.value = 1
    await bench.edges(60)
    bench.check_clean()
    late = [t for t in bench.tester_pulses if t > hit]
    assert not late, f"tester pulses after the core reset at {late}"
    assert bench.pulses(bench.edge - 80, bench.edge) == []
    stopped = bench.edge
    assert level(dut.test_mode_o) == 1 and level(dut.slice_taken_o) == 1
    assert all(v["test_mode_o"] == 1 for n, v in bench.trace.items() if n > stopped - 60)

    # Slice reset: functional clock at once, with the tester clock still running
    start = await release_slice(bench)
    bench.tester_running = False
    dut.tester_se_i.value = 0
    check_functional(bench, start, bench.edge - 1)
    assert bench.pulses(stopped - 60, start - 1) == []
    bench.check_clean()


@cocotb.parametrize(offset=[100, 1000])
@cocotb.test()
async def core_reset_mid_run(dut, offset):
    """Core reset during a run's capture pulses. The sequencer's registers
    clear with the same reset, so the test drops pulse_i with it."""
    bench = Bench(dut)
    await bench.start()
    dut.mode_i.value = LBIST
    await bench.edges(4)
    pulses, _ = run_pulses(4, 1, 2, 4, 3)
    e0 = bench.edge
    dut.take_i.value = 1
    cut = e0 + pulses[6]
    for rel in range(1, cut - e0):
        await bench.at_edge(e0 + rel)
        dut.take_i.value = 0
        dut.pulse_i.value = int(rel + 1 in pulses)
    await bench.at_edge(cut)
    await Timer(offset, unit="ps")
    dut.rst_ni.value = 0
    dut.pulse_i.value = 0
    dut.mode_i.value = FUNC
    await bench.edges(5)
    dut.rst_ni.value = 1
    await bench.edges(40)
    bench.check_clean()
    got = [n - e0 for n in bench.pulses(e0 + 2, bench.edge)]
    assert got == pulses[:7], f"pulses {got}, want {pulses[:7]}"
    assert level(dut.test_mode_o) == 1
    start = await release_slice(bench)
    check_functional(bench, start, bench.edge - 1)
    assert bench.pulses(cut + 1, start - 1) == []
    bench.check_clean()


@cocotb.test()
async def core_reset_mid_burst(dut):
    bench = Bench(dut)
    await bench.start()
    dut.settle_i.value = 2
    dut.capture_i.value = 4
    await bench.enter_tester(COMP)
    a = await bench.shift_and_capture(4)
    await bench.at_edge(a + 2 + 3)
    await Timer(150, unit="ps")
    dut.rst_ni.value = 0
    dut.mode_i.value = FUNC
    await bench.edges(4)
    dut.rst_ni.value = 1
    await bench.edges(30)
    bench.check_clean()
    assert bench.pulses(a - 10, bench.edge) == [a + 5], bench.pulses(a - 10, bench.edge)
    assert level(dut.test_mode_o) == 1
    start = await release_slice(bench)
    check_functional(bench, start, bench.edge - 1)
    bench.check_clean()


@cocotb.test()
async def core_reset_untaken(dut):
    """A slice that was not taken keeps its functional clock through a core
    reset, and the first cycle after it can start a tester mode."""
    bench = Bench(dut)
    await bench.start()
    await Timer(500, unit="ps")
    dut.rst_ni.value = 0
    first = bench.edge + 1
    await bench.edges(5)
    dut.rst_ni.value = 1

    # The synchronized reset ends two edges after the pin rises
    w = bench.edge + 2
    await bench.at_edge(w)
    dut.mode_i.value = COMP
    await bench.at_edge(w + 8)
    check_functional(bench, first - 4, w + 1)
    assert all(bench.value("slice_taken_o", n) == 0 for n in range(first - 4, w + 1))
    assert bench.change_edge("test_mode_o", w - 2, w + 5, 1) == w + 1
    assert bench.change_edge("clk_sel_o", w - 2, w + 6, 1) == w + 3
    assert bench.change_edge("tester_en_o", w - 2, w + 6, 1) == w + 4
    bench.check_clean()


@cocotb.parametrize(where=["run", "shift", "burst", "handover"])
@cocotb.test()
async def slice_reset_alone(dut, where):
    bench = Bench(dut)
    await bench.start()
    if where in ("run", "handover"):
        dut.mode_i.value = LBIST
        await bench.edges(3)
        e0 = bench.edge
        dut.take_i.value = 1
        await bench.at_edge(e0 + 1)
        dut.take_i.value = 0
        if where == "run":
            await bench.at_edge(e0 + 3)
            dut.pulse_i.value = 1
            await bench.at_edge(e0 + 9)
        else:
            await bench.at_edge(e0 + 2)
        await Timer(100, unit="ps")
    elif where == "shift":
        await bench.enter_tester(COMP)
        dut.tester_se_i.value = 1
        await Timer(2500, unit="ps")
        await bench.tester_pulses_out(3)
    else:
        await bench.enter_tester(BYPASS)
        a = await bench.shift_and_capture(3)
        await bench.at_edge(a + 6)
        await Timer(100, unit="ps")
    assert level(dut.test_mode_o) == 1

    # Assert the slice reset alone; the sequencer stops pulsing once it sees it
    dut.slice_rst_ni.value = 0
    await Timer(1, unit="ps")
    assert level(dut.test_mode_o) == 0, "test_mode_o not lowered at once"
    assert level(dut.clk_sel_o) == 0
    start = bench.edge + 1
    for _ in range(6):
        await bench.edges(1)
        if level(dut.slice_in_reset_o) == 1:
            break
    assert level(dut.slice_in_reset_o) == 1
    seen = bench.edge
    assert seen - start <= 2, f"slice_in_reset_o after {seen - start + 1} edges"
    dut.pulse_i.value = 0
    dut.mode_i.value = FUNC
    dut.tester_se_i.value = 0
    await bench.edges(3)
    await Timer(300, unit="ps")
    dut.slice_rst_ni.value = 1
    await bench.edges(20)
    check_functional(bench, start, bench.edge - 1)
    assert level(dut.test_mode_o) == 0 and level(dut.slice_in_reset_o) == 0

    # First access after the reset: a tester mode enters with its own timing
    w = await bench.write_mode(COMP)
    await bench.at_edge(w + 8)
    assert bench.change_edge("test_mode_o", w - 2, w + 5, 1) == w + 1
    assert bench.change_edge("clk_sel_o", w - 2, w + 6, 1) == w + 3
    assert bench.change_edge("tester_en_o", w - 2, w + 6, 1) == w + 4
    bench.check_clean()


@cocotb.parametrize(delay=[0, 1, 2])
@cocotb.test()
async def short_slice_reset_in_entry(dut, delay):
    """A slice reset pulse shorter than a cycle during a tester mode entry.
    The register file drops the tester mode once it sees the reset, which
    the test does at the edge after slice_in_reset_o rises."""
    bench = Bench(dut)
    await bench.start()
    w = await bench.write_mode(COMP)
    if delay:
        await bench.at_edge(w + delay)
    await Timer(100, unit="ps")
    dut.slice_rst_ni.value = 0
    start = bench.edge + 1
    await Timer(200, unit="ps")
    dut.slice_rst_ni.value = 1
    while level(dut.slice_in_reset_o) != 1:
        await bench.edges(1)
        assert bench.edge < start + 4, "slice reset not seen"
    await bench.edges(1)
    dut.mode_i.value = FUNC
    await bench.edges(20)
    check_functional(bench, start, bench.edge - 1)
    for n in range(start, bench.edge):
        assert bench.value("test_mode_o", n) == 0 and bench.value("clk_sel_o", n) == 0
    await Timer(700, unit="ps")
    await bench.tester_pulses_out(3)
    await bench.edges(2)
    assert bench.tester_pulses == []
    check_functional(bench, start, bench.edge - 1)
    bench.check_clean()


# -----------------------------------------------------------------------------
# Taken flag of the core side
# -----------------------------------------------------------------------------
async def take_by_run(bench):
    dut = bench.dut
    dut.mode_i.value = LBIST
    await bench.edges(3)
    e0 = bench.edge
    dut.take_i.value = 1
    await bench.at_edge(e0 + 1)
    dut.take_i.value = 0
    await bench.at_edge(e0 + 6)
    assert level(dut.test_mode_o) == 1 and level(dut.slice_taken_o) == 1
    return e0


@cocotb.parametrize(offset=[50, 700, 1000, 1600])
@cocotb.test()
async def slice_reset_taken_lag(dut, offset):
    """The core sees the slice untaken at the same edge as it sees the slice
    reset, the second edge after slice_rst_ni falls."""
    bench = Bench(dut)
    await bench.start()
    await take_by_run(bench)
    k = bench.edge
    await Timer(offset, unit="ps")
    dut.slice_rst_ni.value = 0
    await bench.edges(5)
    dut.mode_i.value = FUNC
    await Timer(300, unit="ps")
    dut.slice_rst_ni.value = 1
    await bench.edges(10)
    assert bench.value("slice_taken_o", k) == 1 and bench.value("slice_taken_o", k + 1) == 1
    assert bench.change_edge("slice_taken_o", k, bench.edge, 0) == k + 2
    assert bench.change_edge("slice_in_reset_o", k, bench.edge, 1) == k + 2
    assert all(bench.value("slice_taken_o", n) == 0 for n in range(k + 2, bench.edge))
    assert level(dut.test_mode_o) == 0
    bench.check_clean()


@cocotb.parametrize(length=[300, 1200, 5000])
@cocotb.test()
async def core_reset_keeps_taken(dut, length):
    """A taken slice reads as taken at every edge of a core reset and at the
    first edge after its release, when a boot run would take its START."""
    bench = Bench(dut)
    await bench.start()
    await take_by_run(bench)
    first = bench.edge
    await Timer(200, unit="ps")
    dut.rst_ni.value = 0
    dut.mode_i.value = FUNC
    await Timer(length, unit="ps")
    dut.rst_ni.value = 1
    while level(dut.core_rst_no) == 0:
        await bench.edges(1)
    release = bench.edge
    await bench.edges(6)
    assert release - first >= 2, f"core reset released {release - first} edges after it fell"
    assert all(bench.value("slice_taken_o", n) == 1 for n in range(first, bench.edge))
    assert all(bench.value("test_mode_o", n) == 1 for n in range(first, bench.edge))
    bench.check_clean()


@cocotb.test()
async def slice_reset_inside_core_reset(dut):
    """A slice reset that ends inside a core reset leaves the core seeing an
    untaken slice from the first edge after the core reset's release."""
    bench = Bench(dut)
    await bench.start()
    await take_by_run(bench)
    await Timer(200, unit="ps")
    dut.rst_ni.value = 0
    dut.mode_i.value = FUNC
    await bench.edges(2)
    await Timer(300, unit="ps")
    dut.slice_rst_ni.value = 0
    fall = bench.edge
    await Timer(500, unit="ps")
    dut.slice_rst_ni.value = 1
    await bench.edges(1)
    await Timer(400, unit="ps")
    dut.rst_ni.value = 1
    while level(dut.core_rst_no) == 0:
        await bench.edges(1)
    release = bench.edge
    await bench.edges(8)
    assert release - fall >= 2
    assert bench.change_edge("slice_taken_o", fall, bench.edge, 0) == fall + 2
    assert all(bench.value("slice_taken_o", n) == 0 for n in range(fall + 2, bench.edge))
    check_functional(bench, fall + 1, bench.edge - 1)
    bench.check_clean()

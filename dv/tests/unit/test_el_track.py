# =============================================================================
# test_el_track.py
# Per-edge tests of the error logger's tracker
# =============================================================================
"""Every cycle compares the takes, the candidate, the event, the untracked
pulse and count, and the entries through the window with the tracker model
of dv/model/el_track_model.py. The stimulus plays the two queues, the
injection register and the insert stage. A free entry shows count 0 and
the line it last held. The plusarg track_entries gives the harness's entry count, for the suite that
runs the random tests at four entries."""

import random
from collections import Counter
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model.el_track_model import (
    COUNTING,
    DUPLICATE,
    FREE,
    INSERTED,
    PARKED,
    PENDING,
    REFUSED,
    Inputs,
    Outputs,
    Report,
    Taken,
    TrackModel,
)

CLOCK_NS = 10
WINDOW = 32
ENTRIES = 32
LEAK_RESET = 600_000_000
EV_ERROR = 0

# -----------------------------------------------------------------------------
# Packing of the flat ports
# -----------------------------------------------------------------------------
REPORT_W = 43


def pack_report(r):
    return (
        (r.uncorrectable << 42)
        | (r.set << 31)
        | (r.way << 27)
        | (r.macro << 19)
        | (r.word << 8)
        | r.bit_index
    )


def unpack_report(v):
    return Report(
        (v >> 42) & 1,
        (v >> 31) & 0x7FF,
        (v >> 27) & 0xF,
        (v >> 19) & 0xFF,
        (v >> 8) & 0x7FF,
        v & 0xFF,
    )


def pack_item(report, repeat):
    return (pack_report(report) << 4) | repeat


def unpack_event(v):
    return dict(
        kind=(v >> 61) & 3,
        tag_port=(v >> 60) & 1,
        injected=(v >> 59) & 1,
        untracked=(v >> 58) & 1,
        replaced=(v >> 57) & 1,
        reason=(v >> 55) & 3,
        cause=(v >> 53) & 3,
        index=(v >> 47) & 0x3F,
        repeat=(v >> 43) & 0xF,
        report=unpack_report(v & ((1 << REPORT_W) - 1)),
    )


def unpack_cand(v):
    return dict(set=(v >> 11) & 0x7FF, way=(v >> 7) & 0xF, reason=(v >> 5) & 3, entry=v & 0x1F)


def unpack_entry(v):
    return dict(state=(v >> 19) & 3, set=(v >> 8) & 0x7FF, way=(v >> 4) & 0xF, count=v & 0xF)


# -----------------------------------------------------------------------------
# Traffic
# -----------------------------------------------------------------------------
@dataclass
class Traffic:
    data_rate: float = 0.0
    tag_rate: float = 0.0
    inject_rate: float = 0.0
    lines: list = field(default_factory=lambda: [(s, w) for s in range(4) for w in range(16)])
    ue_rate: float = 0.05
    max_repeat: int = 3
    ready_rate: float = 0.7
    latency: tuple = (3, 3)
    results: tuple = (INSERTED, DUPLICATE, REFUSED)
    result_weights: tuple = (6, 2, 2)
    unpark_rate: float = 0.0
    threshold_change_rate: float = 0.0
    thresholds: tuple = (4,)
    retire_ue_change_rate: float = 0.0
    leak_change_rate: float = 0.0
    leak_periods: tuple = (0,)


class Bench:
    def __init__(self, dut, seed, traffic=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.traffic = traffic or Traffic()
        self.entries = int(cocotb.plusargs.get("track_entries", ENTRIES))
        self.model = TrackModel(self.entries)
        self.data_queue = []
        self.tag_queue = []
        self.inject = None
        self.threshold = 4
        self.retire_ue = 1
        self.leak_period = 0
        self.expected = Outputs()
        self.done_edge = None
        self.stats = Counter()
        self.window_every = 1
        self.scripted = {}
        self.cycle = 0
        self.in_warm = False
        self.trace = []
        self.takes = []

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.por_ni.value = 0
        dut.warm_ni.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        dut.por_ni.value = 1
        dut.warm_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.threshold_i.value = self.threshold
        dut.retire_ue_i.value = self.retire_ue
        dut.leak_period_i.value = self.leak_period
        dut.leak_restart_i.value = 0
        dut.unpark_i.value = 0
        dut.data_valid_i.value = 0
        dut.data_item_i.value = 0
        dut.tag_valid_i.value = 0
        dut.tag_item_i.value = 0
        dut.inject_valid_i.value = 0
        dut.inject_report_i.value = 0
        dut.inject_tag_port_i.value = 0
        dut.cand_ready_i.value = 0
        dut.cand_done_i.value = 0
        dut.cand_result_i.value = 0
        dut.track_index_i.value = 0

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def fail(self, what):
        raise AssertionError(f"cycle after edge {self.model.edge}: {what}")

    def check_outputs(self):
        dut, exp = self.dut, self.expected

        self.trace.append(
            (self.model.edge, int(dut.event_valid_o.value), int(dut.cand_valid_o.value))
        )
        valid = int(dut.event_valid_o.value)
        if valid != (exp.event is not None):
            self.fail(f"event_valid_o {valid}, expected {exp.event}")
        if exp.event is not None:
            got = unpack_event(int(dut.event_o.value))
            want = dict(
                kind=EV_ERROR,
                tag_port=exp.event.tag_port,
                injected=exp.event.injected,
                untracked=exp.event.untracked,
                replaced=exp.event.replaced,
                reason=0,
                cause=0,
                index=0,
                repeat=exp.event.repeat,
                report=exp.event.report,
            )
            if got != want:
                self.fail(f"event {got}, expected {want}")
            self.stats["event"] += 1
            self.stats["replaced"] += exp.event.replaced
            self.stats["untracked_event"] += exp.event.untracked

        if int(dut.untracked_o.value) != exp.untracked:
            self.fail(f"untracked_o {int(dut.untracked_o.value)}, expected {exp.untracked}")
        self.stats["untracked"] += exp.untracked
        if int(dut.untracked_count_o.value) != exp.untracked_count:
            self.fail(
                f"untracked_count_o {int(dut.untracked_count_o.value)}, "
                f"expected {exp.untracked_count}"
            )

        valid = int(dut.cand_valid_o.value)
        if valid != (exp.cand is not None):
            self.fail(f"cand_valid_o {valid}, expected {exp.cand}")
        if exp.cand is not None:
            got = unpack_cand(int(dut.cand_o.value))
            want = dict(
                set=exp.cand.set, way=exp.cand.way, reason=exp.cand.reason, entry=exp.cand.entry
            )
            if got != want:
                self.fail(f"candidate {got}, expected {want}")

    async def check_window(self):
        dut = self.dut
        for index in range(WINDOW):
            dut.track_index_i.value = index
            await Timer(10, unit="ps")
            got = unpack_entry(int(dut.track_entry_o.value))
            if index >= self.entries:
                if got != unpack_entry(0):
                    self.fail(f"window index {index} beyond the entries shows {got}")
                continue
            want = self.model.entries[index]
            self.stats[f"state{want.state}"] += 1
            if (got["state"], got["set"], got["way"], got["count"]) != (
                want.state,
                want.set,
                want.way,
                want.count,
            ):
                self.fail(f"entry {index} {got}, expected {want}")

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def random_report(self):
        t = self.traffic
        s, w = self.rng.choice(t.lines)
        return Report(
            int(self.rng.random() < t.ue_rate),
            s,
            w,
            self.rng.randrange(256),
            self.rng.randrange(2048),
            self.rng.randrange(256),
        )

    def random_repeat(self):
        return self.rng.randint(1, self.traffic.max_repeat)

    def fill_sources(self):
        t, rng = self.traffic, self.rng
        if len(self.data_queue) < 8 and rng.random() < t.data_rate:
            self.data_queue.append((self.random_report(), self.random_repeat()))
        if len(self.tag_queue) < 8 and rng.random() < t.tag_rate:
            self.tag_queue.append((self.random_report(), self.random_repeat()))
        if self.inject is None and rng.random() < t.inject_rate:
            self.inject = (self.random_report(), rng.randint(0, 1))

    def random_controls(self, inputs):
        """Insert stage, unpark and configuration writes for the coming edge."""
        t, rng = self.traffic, self.rng
        edge = self.model.edge + 1

        if self.done_edge == edge:
            inputs.cand_done = 1
            inputs.cand_result = rng.choices(t.results, t.result_weights)[0]
            self.done_edge = None
            self.stats[f"result{inputs.cand_result}"] += 1
        elif self.done_edge is None and self.expected.cand is not None:
            if rng.random() < t.ready_rate:
                inputs.cand_ready = 1
                self.done_edge = edge + rng.randint(*t.latency)
                self.stats["cand_taken"] += 1
        elif self.done_edge is None and rng.random() < 0.3:
            inputs.cand_ready = 1

        if self.in_warm:
            return
        if rng.random() < t.unpark_rate:
            inputs.unpark = 1
        if rng.random() < t.threshold_change_rate:
            inputs.unpark = 1
            self.scripted.setdefault(edge, []).append(("threshold", rng.choice(t.thresholds)))
        if rng.random() < t.retire_ue_change_rate:
            self.scripted.setdefault(edge, []).append(("retire_ue", rng.randint(0, 1)))
        if rng.random() < t.leak_change_rate:
            inputs.leak_restart = 1
            self.scripted.setdefault(edge, []).append(("leak", rng.choice(t.leak_periods)))

    def apply_writes(self, edge):
        """Register writes performed at this edge show from the cycle it starts."""
        for name, value in self.scripted.pop(edge, []):
            if name == "threshold":
                self.threshold = value
            elif name == "retire_ue":
                self.retire_ue = value
            else:
                self.leak_period = value

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, controls=None, check_window=None):
        """Check the cycle that the last edge started, drive it, and advance to
        the next edge. controls(bench, inputs) may add to the random stimulus."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.apply_writes(self.model.edge)
        self.check_outputs()
        if check_window is None:
            check_window = self.cycle % self.window_every == 0
        if check_window:
            await self.check_window()
        self.cycle += 1

        # warm_ni changes in mid-cycle, so the coming edge is the first in or
        # out of the reset
        dut.warm_ni.value = int(not self.in_warm)
        self.model.warm_reset(self.in_warm)

        inputs = Inputs()
        if not self.in_warm:
            self.fill_sources()
        self.random_controls(inputs)
        if controls is not None:
            controls(self, inputs)
        inputs.threshold = self.threshold
        inputs.retire_ue = self.retire_ue
        inputs.leak_period = self.leak_period

        valids = (bool(self.data_queue), bool(self.tag_queue), self.inject is not None)
        dut.data_valid_i.value = int(valids[0])
        dut.data_item_i.value = pack_item(*self.data_queue[0]) if valids[0] else 0
        dut.tag_valid_i.value = int(valids[1])
        dut.tag_item_i.value = pack_item(*self.tag_queue[0]) if valids[1] else 0
        dut.inject_valid_i.value = int(valids[2])
        dut.inject_report_i.value = pack_report(self.inject[0]) if valids[2] else 0
        dut.inject_tag_port_i.value = self.inject[1] if valids[2] else 0
        dut.threshold_i.value = inputs.threshold
        dut.retire_ue_i.value = inputs.retire_ue
        dut.leak_period_i.value = inputs.leak_period
        dut.leak_restart_i.value = inputs.leak_restart
        dut.unpark_i.value = inputs.unpark
        dut.cand_ready_i.value = inputs.cand_ready
        dut.cand_done_i.value = inputs.cand_done
        dut.cand_result_i.value = inputs.cand_result
        await Timer(10, unit="ps")

        source = self.model.pick(valids)
        takes = (
            int(dut.data_take_o.value),
            int(dut.tag_take_o.value),
            int(dut.inject_take_o.value),
        )
        want = tuple(int(source == s) for s in range(3))
        if takes != want:
            self.fail(f"takes {takes}, expected {want} with valids {valids}")
        if source == 0:
            report, repeat = self.data_queue.pop(0)
            inputs.take = Taken(report, repeat, 0, 0)
        elif source == 1:
            report, repeat = self.tag_queue.pop(0)
            inputs.take = Taken(report, repeat, 1, 0)
        elif source == 2:
            report, tag_port = self.inject
            self.inject = None
            inputs.take = Taken(report, 1, tag_port, 1)
        if source is not None:
            self.stats["take"] += 1
            self.takes.append((self.model.edge + 1, source))
        if inputs.cand_done:
            self.stats["outcome"] += 1

        self.expected = self.model.step(inputs, source)
        await RisingEdge(dut.clk_i)

    async def run(self, cycles, controls=None):
        for _ in range(cycles):
            await self.step(controls)

    async def drain(self, cycles=6):
        saved = self.traffic
        self.traffic = Traffic(ready_rate=saved.ready_rate, latency=saved.latency,
                               results=saved.results, result_weights=saved.result_weights)
        await self.run(cycles)
        self.traffic = saved

    # -------------------------------------------------------------------------
    # Warm reset
    # -------------------------------------------------------------------------
    async def warm_reset(self, edges):
        """warm_ni low from the middle of a cycle across the given number of
        edges. The queues and injection are cleared and the configuration
        holds its reset values, as the other units do."""
        self.in_warm = True
        self.data_queue.clear()
        self.tag_queue.clear()
        self.inject = None
        self.scripted.clear()
        self.threshold = 4
        self.retire_ue = 1
        self.leak_period = LEAK_RESET
        await self.run(edges)
        self.in_warm = False
        self.stats["warm"] += 1


    # -------------------------------------------------------------------------
    # Power-on reset
    # -------------------------------------------------------------------------
    async def power_on_reset(self, edges):
        """por_ni and warm_ni low from the middle of a cycle across the given
        number of edges, released just after the last of them. The other
        units are reset too: the queues, the injection and the insert stage
        are empty and the configuration is at its reset values."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.por_ni.value = 0
        dut.warm_ni.value = 0
        self.data_queue.clear()
        self.tag_queue.clear()
        self.inject = None
        self.scripted.clear()
        self.done_edge = None
        self.threshold = 4
        self.retire_ue = 1
        self.leak_period = LEAK_RESET
        self.drive_idle()
        for _ in range(edges):
            await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        dut.por_ni.value = 1
        dut.warm_ni.value = 1
        self.model.edge += edges
        self.model.power_on()
        self.expected = Outputs()
        self.stats["por"] += 1


# -----------------------------------------------------------------------------
# Helpers for directed tests
# -----------------------------------------------------------------------------
def push_data(bench, report, repeat=1):
    bench.data_queue.append((report, repeat))


def push_tag(bench, report, repeat=1):
    bench.tag_queue.append((report, repeat))


def ce(s, w, macro=1):
    return Report(0, s, w, macro, 2 * s + 1, w)


def ue(s, w, macro=2):
    return Report(1, s, w, macro, 3 * s + 5, 0)


def quiet(**extra):
    extra.setdefault("ready_rate", 0.0)
    return Traffic(**extra)


# -----------------------------------------------------------------------------
# Directed tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def update_three_edges_after_take(dut):
    """A report taken at edge t updates at edge t+3 and shows its event from
    then; its threshold candidate is offered from t+3, taken at t+4, and the
    outcome three edges later frees the entry."""
    bench = Bench(dut, 1, quiet(ready_rate=1.0, results=(INSERTED,), result_weights=(1,)))
    await bench.start()
    await bench.run(2)
    push_data(bench, ce(5, 3), repeat=4)
    await bench.run(12)

    (take_edge, source), = bench.takes
    assert source == 0
    events = [edge for edge, event, _ in bench.trace if event]
    offers = [edge for edge, _, cand in bench.trace if cand]
    assert events == [take_edge + 3], (take_edge, events)
    assert offers == [take_edge + 3], (take_edge, offers)
    assert bench.model.entries[0].state == FREE


@cocotb.test()
async def pick_round_robin(dut):
    """With all three sources valid the takes rotate data, tag, injection."""
    bench = Bench(dut, 2, quiet())
    await bench.start()
    for n in range(12):
        push_data(bench, ce(1, n % 16))
        push_tag(bench, ce(2, n % 16))
    injected = []

    def keep_injecting(b, inputs):
        if b.inject is None:
            injected.append(1)
            b.inject = (ce(3, len(injected) % 16), 1)

    await bench.run(12, keep_injecting)
    sources = [source for _, source in bench.takes]
    assert sources[:9] == [0, 1, 2] * 3, sources
    await bench.drain()


@cocotb.test()
async def same_line_every_cycle(dut):
    """Back-to-back reports of one line on both ports hit the entry that the
    first allocated, each seeing the count of the one before. The candidate
    is parked, so the line is logged once."""
    bench = Bench(dut, 3, quiet(ready_rate=1.0, results=(DUPLICATE,), result_weights=(1,)))
    bench.threshold = 15
    await bench.start()
    for _ in range(10):
        push_data(bench, ce(7, 9), repeat=1)
        push_tag(bench, ce(7, 9), repeat=2)
    await bench.run(30)
    assert bench.stats["event"] == 1
    assert bench.stats["cand_taken"] == 1
    assert bench.model.entries[0].state == PARKED and bench.model.entries[0].count == 15


@cocotb.test()
async def replacement_back_to_back(dut):
    """A full tracker takes a new line every cycle by replacement, each
    replacing the lowest count left by the one ahead."""
    lines = [(s, w) for s in range(8, 12) for w in range(16)]
    bench = Bench(dut, 4, quiet())
    bench.threshold = 15
    bench.retire_ue = 0
    await bench.start()
    for n, line in enumerate(lines[:ENTRIES]):
        push_data(bench, ce(*line), repeat=1 + n % 5)
    await bench.run(ENTRIES + 4)
    for line in lines[ENTRIES:]:
        push_data(bench, ce(*line), repeat=1 + bench.rng.randrange(3))
        push_tag(bench, ue(*bench.rng.choice(lines)))
        await bench.step()
    await bench.run(12)
    assert bench.stats["replaced"] >= 20, bench.stats


@cocotb.test()
async def parked_entries_replaced_last(dut):
    """Refused candidates park; a full tracker of parked entries is replaced
    lowest count first, and an unpark returns the rest to counting."""
    bench = Bench(dut, 5, quiet(ready_rate=1.0, results=(REFUSED,), result_weights=(1,)))
    bench.threshold = 2
    bench.retire_ue = 0
    await bench.start()
    for w in range(16):
        push_data(bench, ce(20, w), repeat=2 + w % 3)
        push_tag(bench, ce(21, w), repeat=2 + (w * 7) % 4)
    await bench.run(ENTRIES * 6 + 20)
    assert sum(1 for e in bench.model.entries if e.state == PARKED) == ENTRIES
    for w in range(6):
        push_data(bench, ce(22, w), repeat=1)
    await bench.run(12)
    assert bench.stats["replaced"] == 6

    def unpark_once(b, inputs):
        if b.cycle == unpark_cycle:
            inputs.unpark = 1

    unpark_cycle = bench.cycle + 2
    await bench.run(6, unpark_once)
    assert all(e.state == COUNTING for e in bench.model.entries)


@cocotb.test()
async def all_pending_untracked(dut):
    """With every entry pending a report is untracked; a repeat of the last
    untracked line logged gives no event but is counted."""
    bench = Bench(dut, 6, quiet())
    bench.threshold = 1
    await bench.start()
    for w in range(16):
        push_data(bench, ce(30, w))
        push_tag(bench, ce(31, w))
    await bench.run(ENTRIES + 6)
    assert all(e.state == PENDING for e in bench.model.entries)
    for line in [(40, 1), (40, 1), (40, 2), (40, 1), (40, 1)]:
        push_data(bench, ce(*line))
    await bench.run(10)
    assert bench.stats["untracked"] == 5
    assert bench.stats["untracked_event"] == 3
    assert bench.model.untracked_count == 5


@cocotb.test()
async def leak_ticks_with_reports(dut):
    """Leak periods of 1 to 3 with a report on a shared line every cycle,
    so ticks and updates meet on one entry, and restarts in between."""
    lines = [(50, w) for w in range(6)]
    bench = Bench(
        dut,
        7,
        Traffic(
            data_rate=0.8,
            tag_rate=0.5,
            lines=lines,
            max_repeat=2,
            ue_rate=0.1,
            ready_rate=0.5,
            leak_change_rate=0.05,
            leak_periods=(1, 2, 3, 5),
        ),
    )
    bench.threshold = 9
    bench.leak_period = 2
    await bench.start()
    await bench.run(400)
    assert bench.stats["state0"] > 0 and bench.stats["event"] > 20, bench.stats


# -----------------------------------------------------------------------------
# Random mixes
# -----------------------------------------------------------------------------
def mix(seed, lines):
    rng = random.Random(seed)
    return Traffic(
        data_rate=rng.choice((0.5, 0.9, 1.0)),
        tag_rate=rng.choice((0.3, 0.7, 1.0)),
        inject_rate=0.05,
        lines=lines,
        ue_rate=rng.choice((0.02, 0.1, 0.3)),
        max_repeat=rng.choice((2, 4, 15)),
        ready_rate=rng.choice((0.2, 0.7, 1.0)),
        latency=(1, 5),
        unpark_rate=0.01,
        threshold_change_rate=0.01,
        thresholds=(1, 3, 4, 8, 15),
        retire_ue_change_rate=0.01,
        leak_change_rate=0.01,
        leak_periods=(0, 1, 2, 7, 40),
    )


async def random_run(dut, seed, lines, cycles, warm_every=None):
    bench = Bench(dut, seed, mix(seed, lines))
    bench.window_every = 3
    await bench.start()
    done = 0
    while done < cycles:
        burst = cycles - done if warm_every is None else min(warm_every, cycles - done)
        await bench.run(burst)
        done += burst
        if warm_every is not None and done < cycles:
            await bench.warm_reset(bench.rng.randint(2, 5))
    await bench.drain(10)
    dut._log.info("seed %d: %s", seed, dict(bench.stats))
    return bench


@cocotb.test()
async def random_hot_lines(dut):
    """Eight lines on both ports: hits, thresholds and candidates."""
    bench = await random_run(dut, 11, [(60, w) for w in range(8)], 1500)
    assert bench.stats["cand_taken"] > 10


@cocotb.test()
async def random_wide_pool(dut):
    """Sixty lines on both ports: a full tracker, replacement and parking."""
    lines = [(s, w) for s in range(70, 74) for w in range(15)]
    bench = await random_run(dut, 12, lines, 2500)
    assert bench.stats["replaced"] > 10


@cocotb.test()
async def random_untracked(dut):
    """Two hundred lines with an insert stage that rarely takes: untracked
    reports beside replacements."""
    lines = [(s, w) for s in range(100, 113) for w in range(16)]
    bench = Bench(dut, 13, mix(13, lines))
    bench.traffic.ready_rate = 0.02
    bench.traffic.thresholds = (1, 2)
    bench.threshold = 1
    bench.window_every = 4
    await bench.start()
    await bench.run(1500)
    dut._log.info("stats %s", dict(bench.stats))
    assert bench.stats["untracked"] > 5


@cocotb.test()
async def random_warm_resets(dut):
    """Random traffic with warm resets: the entries and candidates stay, the
    leak period restarts."""
    lines = [(s, w) for s in range(120, 123) for w in range(16)]
    bench = await random_run(dut, 14, lines, 2000, warm_every=300)
    assert bench.stats["warm"] >= 5


@cocotb.test()
async def random_power_on_resets(dut):
    """Random traffic with power-on resets in mid-run: everything restarts
    empty, the pick from the data queue."""
    lines = [(s, w) for s in range(130, 133) for w in range(16)]
    bench = Bench(dut, 15, mix(15, lines))
    bench.window_every = 3
    await bench.start()
    for _ in range(4):
        await bench.run(bench.rng.randint(150, 400))
        await bench.power_on_reset(bench.rng.randint(2, 4))
        bench.leak_period = bench.rng.choice((0, 3))
    await bench.run(200)
    await bench.drain(10)
    dut._log.info("stats %s", dict(bench.stats))
    assert bench.stats["por"] == 4


@cocotb.test()
async def untracked_count_saturates(dut):
    """UNTRACKED stops at its maximum. The count register is preset two below
    it, because 2^32 reports cannot be simulated."""
    bench = Bench(dut, 16, quiet())
    bench.threshold = 1
    await bench.start()
    for w in range(16):
        push_data(bench, ce(140, w))
        push_tag(bench, ce(141, w))
    await bench.run(ENTRIES + 6)

    def preset(b, inputs):
        dut.u_track.untracked_count_q.value = 2**32 - 3
        b.model.untracked_count = 2**32 - 3

    await bench.step(preset)
    for w in range(4):
        push_data(bench, ce(142, w))
    await bench.run(10)
    assert bench.stats["untracked"] == 4
    assert bench.model.untracked_count == 2**32 - 1
    assert int(dut.untracked_count_o.value) == 2**32 - 1

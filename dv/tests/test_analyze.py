# =============================================================================
# test_analyze.py
# Collection and analysis testbench of one slot
# =============================================================================

import json
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

ROOT = Path(os.environ.get("BGW_ROOT", Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from collect_model import (  # noqa: E402
    EARLY, IRR_MUST, IRR_SEARCH, NO_FAULT, REPAIRED, STATUS_NAMES, MapCase,
    Report, build_reports, cells_of, geometry, random_map, run_bank)
from solver import covers, solve, tree_nodes  # noqa: E402

CASES_FILE = ROOT / "dv" / "tests" / "cases" / "analyze_maps.json"
NUM_MAPS = int(os.environ.get("BGW_ANALYZE_MAPS", "2000"))
OVERLAP_MAPS = 300
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Last compare to result is 160 cycles at depth 3, of which the collar's
# reduction and the return stages take 6 before the collection input.
LATENCY_LIMIT = 154
RESULT_TIMEOUT = 400
IDLE_TIMEOUT = 200
MAX_TIMEOUTS = 3

RATE_TARGET = 0.999
MINIMUM_TARGET = 0.99

STATUS_CODES = {name: code for code, name in STATUS_NAMES.items()}


# -----------------------------------------------------------------------------
# Signal access
# -----------------------------------------------------------------------------
def value_of(handle):
    """Integer value of a signal, or None while any bit is X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


class Result:
    """One analysis result as read from the flat result ports."""

    def __init__(self, dut):
        self.macro = value_of(dut.result_macro_o)
        self.status = value_of(dut.result_status_o)
        self.finished = value_of(dut.result_finished_o)
        row_en = value_of(dut.result_row_en_o)
        rows = value_of(dut.result_rows_o)
        io_en = value_of(dut.result_io_en_o)
        ios = value_of(dut.result_ios_o)
        self.known = None not in (self.macro, self.status, self.finished,
                                  row_en, rows, io_en, ios)
        self.rows = []
        self.ios = []
        if self.known:
            self.rows = [(rows >> (9 * k)) & 0x1FF for k in range(4)
                         if (row_en >> k) & 1]
            self.ios = [(ios >> (8 * k)) & 0xFF for k in range(4)
                        if (io_en >> k) & 1]
        self.key = (self.macro, self.status, self.finished, row_en, rows,
                    io_en, ios)

    @property
    def spares(self):
        return len(self.rows) + len(self.ios)

    def __str__(self):
        if not self.known:
            return "result with unknown bits"
        name = STATUS_NAMES.get(self.status, str(self.status))
        return (f"macro {self.macro} {name} finished={self.finished} "
                f"rows={self.rows} ios={self.ios}")


# -----------------------------------------------------------------------------
# Bench: one clock step at a time, driving at the falling edge
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.results = []
        self.current = None
        self.ready_driven = False
        self.ready_wait = 0
        self.eos_cycles = []
        self.eos_abort_cycles = []
        self.releases = 0
        self.headers = {}
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.drive_idle()
        dut.spares_valid_i.value = 0
        dut.spares_macro_i.value = 0
        dut.spares_ar_i.value = 0
        dut.spares_ac_i.value = 0
        dut.result_ready_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await self.step()

    # monitor ------------------------------------------------------------------
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self._monitor()

    def _monitor(self):
        dut = self.dut
        if self.ready_driven:
            self.current = None
            self.ready_driven = False
            dut.result_ready_i.value = 0
        valid = value_of(dut.result_valid_o)
        if valid is None:
            self._error("result_valid_o is unknown after reset")
            valid = 0
        if valid:
            result = Result(dut)
            if self.current is None:
                self.current = result
                self.results.append((self.cycle, result))
                self.ready_wait = self.rng.choice([0, 0, 0, 1, 2, 3])
            elif result.key != self.current.key:
                self._error(f"held result changed from {self.current} to {result}")
            if self.ready_wait == 0:
                dut.result_ready_i.value = 1
                self.ready_driven = True
            else:
                self.ready_wait -= 1
        elif self.current is not None:
            self._error(f"result_valid_o dropped before result_ready_i: {self.current}")
            self.current = None
        if value_of(dut.eos_o):
            self.eos_cycles.append(self.cycle)
        if value_of(dut.eos_abort_o):
            self.eos_abort_cycles.append(self.cycle)
        if value_of(dut.bank_release_o):
            self.releases += 1
        if value_of(dut.bank_valid_o):
            self.headers[value_of(dut.bank_macro_o)] = {
                "any_fault": value_of(dut.bank_any_fault_o),
                "parent_overflow": value_of(dut.bank_parent_overflow_o),
                "child_overflow": value_of(dut.bank_child_overflow_o),
                "must_overflow": value_of(dut.bank_must_overflow_o),
            }

    def _error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    # drivers ------------------------------------------------------------------
    def drive_idle(self):
        self.drive_report(Report())

    def drive_report(self, rep):
        dut = self.dut
        io_bits = 0
        for k, io in enumerate(rep.ios[:4]):
            io_bits |= io << (8 * k)
        dut.fail_valid_i.value = int(rep.valid)
        dut.fail_row_i.value = rep.row
        dut.fail_count_i.value = rep.count
        dut.fail_io_i.value = io_bits
        dut.fail_eos_i.value = int(rep.eos)
        dut.fail_abort_i.value = int(rep.abort)

    async def wait_idle_free(self):
        for _ in range(IDLE_TIMEOUT):
            if value_of(self.dut.idle_free_o) == 1:
                return True
            await self.step()
        self._error("idle_free_o stayed low")
        return False

    async def write_spares(self, macro, ar, ac):
        await self.wait_idle_free()
        dut = self.dut
        dut.spares_valid_i.value = 1
        dut.spares_macro_i.value = macro
        dut.spares_ar_i.value = ar
        dut.spares_ac_i.value = ac
        await self.step()
        dut.spares_valid_i.value = 0

    async def feed(self, reports, gaps=True):
        """Drive reports one a cycle, with idle gaps; return the marker cycle."""
        marker = None
        for rep in reports:
            if gaps and self.rng.random() < 0.1:
                self.drive_idle()
                for _ in range(self.rng.randint(1, 3)):
                    await self.step()
            self.drive_report(rep)
            await self.step()
            if rep.eos:
                marker = self.cycle
        self.drive_idle()
        return marker

    async def wait_result(self, count, limit=RESULT_TIMEOUT):
        for _ in range(limit):
            if len(self.results) > count:
                return self.results[count]
            await self.step()
        return None

    async def wait_taken(self):
        for _ in range(20):
            if self.current is None:
                return
            await self.step()

    async def run_map(self, case, gaps=True):
        """One session: spares, reports, marker; returns (result, latency)."""
        await self.wait_taken()
        await self.write_spares(case.macro, case.ar, case.ac)
        count = len(self.results)
        marker = await self.feed(case.reports, gaps)
        got = await self.wait_result(count)
        if got is None:
            return None, None
        cycle, result = got
        return result, cycle - marker


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def soundness(case, result):
    """Problems of a repairable result: cover, spare limits, ranges."""
    problems = []
    _, num_rows, num_ios = geometry(case.macro)
    if not covers(case.faults, result.rows, result.ios):
        left = sorted(f for f in case.faults
                      if f[0] not in result.rows and f[1] not in result.ios)
        problems.append(f"faults left uncovered {left}")
    if len(result.rows) > case.ar:
        problems.append(f"{len(result.rows)} rows with ar={case.ar}")
    if len(result.ios) > case.ac:
        problems.append(f"{len(result.ios)} I/Os with ac={case.ac}")
    if any(r >= num_rows for r in result.rows) or any(c >= num_ios for c in result.ios):
        problems.append("spare address beyond the macro")
    return problems


class Expectation:
    """Model outcome of a case, with the alternative counting rule."""

    def __init__(self, case):
        self.model = run_bank(case.reports, case.ar, case.ac, case.macro).outcome()
        self.alt = run_bank(case.reports, case.ar, case.ac, case.macro,
                            count_flagged=False).outcome()
        self.solution = solve(case.faults, case.ar, case.ac)
        if self.model.status == REPAIRED:
            assert self.solution.spares == self.model.spares, case.describe()
        if self.model.status in (IRR_SEARCH, IRR_MUST):
            assert not self.solution.repairable, case.describe()


def load_cases():
    cases = {}
    for entry in json.loads(CASES_FILE.read_text()):
        faults = {tuple(f) for f in entry.get("faults", [])}
        if "reports" in entry:
            reports = [Report.of_word(row, ios) for row, ios in entry["reports"]]
            for row, ios in entry["reports"]:
                faults |= {(row, io) for io in ios}
        elif entry["stream"] == "march":
            rng = random.Random(entry["seed"])
            words = geometry(entry["macro"])[0]
            reports = build_reports(rng, cells_of(rng, faults, 0.0), words,
                                    passes=entry["passes"], marker_alone=False)
            reports = [r for r in reports if r.valid or r.eos]
        else:
            reports = [Report.of_word(r, [c]) for r, c in entry.get("faults", [])]
        if reports:
            reports[-1].eos = True
        else:
            reports = [Report.marker()]
        case = MapCase(entry["name"], entry["macro"], entry["ar"], entry["ac"],
                       faults, reports)
        case.expect = entry.get("expect")
        cases[entry["name"]] = case
    return cases


def check_case(case, result, latency, log):
    """Directed check of one result against the case file and the model."""
    expect = case.expect
    outcome = Expectation(case)

    # The hand expectation and the model must agree before the design is judged
    want = STATUS_CODES[expect["status"]]
    assert outcome.model.status == want, \
        f"{case.name}: model gives {outcome.model}, case file says {expect}"
    if "spares" in expect:
        assert outcome.model.spares == expect["spares"], \
            f"{case.name}: model gives {outcome.model}, case file says {expect}"

    problems = []
    if result is None:
        return [f"{case.name}: no result within {RESULT_TIMEOUT} cycles"]
    log.info(f"{case.name}: {result}, latency {latency}")
    if not result.known:
        return [f"{case.name}: result has unknown bits"]
    if result.macro != case.macro:
        problems.append(f"macro {result.macro}, expected {case.macro}")
    if result.status != want:
        problems.append(f"status {STATUS_NAMES.get(result.status)}, expected "
                        f"{expect['status']}")
    if want == REPAIRED and result.status == REPAIRED:
        problems += soundness(case, result)
        if result.spares != expect["spares"]:
            problems.append(f"{result.spares} spares, minimum {expect['spares']}")
        if "rows" in expect and "ios" in expect:
            if sorted(result.rows) != expect["rows"] or sorted(result.ios) != expect["ios"]:
                problems.append(f"expected the only repair rows {expect['rows']} "
                                f"ios {expect['ios']}")
    if want == NO_FAULT and result.spares:
        problems.append("spares enabled on a fault-free macro")
    if "finished" in expect and result.finished != expect["finished"]:
        problems.append(f"finished flag {result.finished}")
    if latency is not None and latency > LATENCY_LIMIT:
        problems.append(f"latency {latency} cycles, limit {LATENCY_LIMIT}")
    return [f"{case.name}: {p} | {case.describe()}" for p in problems]


async def run_directed(dut, names):
    bench = Bench(dut, random.Random(SEED))
    await bench.start()
    cases = load_cases()
    problems = []
    for name in names:
        case = cases[name]
        result, latency = await bench.run_map(case, gaps=False)
        found = check_case(case, result, latency, dut._log)
        if found:
            found.append(f"{case.name}: bank header {bench.headers.get(case.macro)}")
        problems += found
    problems += bench.errors
    for problem in problems:
        dut._log.error(f"MISS {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# -----------------------------------------------------------------------------
# Random maps near the spare limits
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_maps(dut):
    """2,000 random maps: soundness, repair rate, minimum count, latency."""
    bench = Bench(dut, random.Random(SEED + 1))
    await bench.start()
    rng = random.Random(SEED)
    log = dut._log

    repairable = repaired = minimal = unsound = 0
    unfinished = status_misses = early_unexplained = macro_errors = 0
    overflow_repairable = alt_matches = late = timeouts = maps = 0
    worst = 0
    misses = []

    def miss(kind, case, expect, result, extra=""):
        text = (f"MISS {kind}: {case.describe()} | expected {expect} | "
                f"seen {result} {extra}")
        misses.append(text)
        log.error(text)

    for index in range(NUM_MAPS):
        case = random_map(rng, index)
        expect = Expectation(case)
        result, latency = await bench.run_map(case)
        maps += 1
        if result is None:
            timeouts += 1
            miss("timeout", case, expect.model, "no result")
            if timeouts >= MAX_TIMEOUTS:
                break
            continue
        if not result.known:
            miss("unknown", case, expect.model, result)
            continue
        worst = max(worst, latency)
        if latency > LATENCY_LIMIT:
            late += 1
            miss("latency", case, expect.model, result, f"latency {latency}")
        if result.macro != case.macro:
            macro_errors += 1
            miss("macro", case, expect.model, result)

        solvable = expect.solution.repairable and case.faults
        if solvable:
            repairable += 1
        if result.status == REPAIRED:
            problems = soundness(case, result)
            if problems:
                unsound += 1
                miss("unsound", case, expect.model, result, "; ".join(problems))
            elif solvable:
                repaired += 1
                if result.spares == expect.solution.spares:
                    minimal += 1
                else:
                    miss("not minimum", case, expect.model, result)
            if not result.finished:
                unfinished += 1
                miss("search not finished", case, expect.model, result)
        elif solvable:
            kind = "repairable map lost"
            if expect.model.status in EARLY:
                overflow_repairable += 1
                kind = "CAM overflow on a repairable map"
            miss(kind, case, expect.model, result)
        if not case.faults and (result.status != NO_FAULT or result.spares):
            miss("fault-free map", case, expect.model, result)

        if result.status in EARLY and expect.model.status not in EARLY \
                and expect.alt.status not in EARLY:
            early_unexplained += 1
            miss("early irreparable not predicted", case, expect.model, result)
        if result.status != expect.model.status:
            if result.status == expect.alt.status:
                alt_matches += 1
                log.warning(f"status follows the alternative counting rule: "
                            f"{case.describe()} | {expect.model} | {result}")
            else:
                status_misses += 1
                if not (solvable and result.status != REPAIRED):
                    miss("status", case, expect.model, result)

    rate = repaired / repairable if repairable else 0.0
    share = minimal / repaired if repaired else 0.0
    log.info(f"analyze figures: seed {SEED}, maps {maps}, "
             f"repair rate {100 * rate:.3f}% ({repaired}/{repairable}), "
             f"minimum count {100 * share:.2f}% ({minimal}/{repaired}), "
             f"unsound {unsound}, worst latency {worst} cycles "
             f"(limit {LATENCY_LIMIT})")
    log.info(f"analyze details: status mismatches {status_misses}, "
             f"alternative-rule matches {alt_matches}, unpredicted early "
             f"{early_unexplained}, CAM overflow on repairable "
             f"{overflow_repairable}, search not finished {unfinished}, "
             f"macro errors {macro_errors}, late {late}, timeouts {timeouts}, "
             f"bench errors {len(bench.errors)}")

    assert timeouts == 0, f"{timeouts} maps got no result"
    assert unsound == 0, f"{unsound} unsound results"
    assert rate >= RATE_TARGET, f"repair rate {rate:.4f}"
    assert share >= MINIMUM_TARGET, f"minimum count share {share:.4f}"
    assert late == 0, f"worst latency {worst} over {LATENCY_LIMIT}"
    assert early_unexplained == 0, f"{early_unexplained} unpredicted early outcomes"
    assert status_misses == 0, f"{status_misses} status mismatches against the model"
    assert unfinished == 0 and macro_errors == 0
    assert not bench.errors, bench.errors[0]


@cocotb.test()
async def overlapped_maps(dut):
    """Sessions back to back: one bank is analyzed while the other collects."""
    bench = Bench(dut, random.Random(SEED + 3))
    await bench.start()
    rng = random.Random(SEED + 2)
    cases = [random_map(rng, index) for index in range(OVERLAP_MAPS)]
    problems = []

    # Next spares go in early half of the time, while the bank is still open
    await bench.write_spares(cases[0].macro, cases[0].ar, cases[0].ac)
    for index, case in enumerate(cases):
        following = cases[index + 1] if index + 1 < len(cases) else None
        early = following is not None and rng.random() < 0.5
        body = case.reports[:-1]
        await bench.feed(body)
        # Sessions take at least two cycles, as every real session does
        if not body:
            bench.drive_idle()
            await bench.step()
        if early:
            await bench.write_spares(following.macro, following.ar, following.ac)
        await bench.feed(case.reports[-1:])
        if following is not None and not early:
            await bench.write_spares(following.macro, following.ar, following.ac)
    for _ in range(RESULT_TIMEOUT):
        if len(bench.results) >= len(cases):
            break
        await bench.step()
    await bench.wait_taken()

    if len(bench.results) != len(cases):
        problems.append(f"{len(bench.results)} results for {len(cases)} sessions")
    for case, (_, result) in zip(cases, bench.results):
        if not result.known:
            problems.append(f"{case.name}: result with unknown bits")
            continue
        # After a lost or relabelled session the order no longer says which is which
        if result.macro != case.macro:
            problems.append(f"{case.name}: result of macro {result.macro} ({result}), "
                            f"expected macro {case.macro}; session lost or relabelled, "
                            f"later results not compared")
            break
        expect = Expectation(case)
        if result.status not in (expect.model.status, expect.alt.status):
            problems.append(f"{case.name}: {result}, expected {expect.model} | "
                            f"{case.describe()}")
        if result.status == REPAIRED:
            for text in soundness(case, result):
                problems.append(f"{case.name}: unsound, {text} | {case.describe()}")
            if expect.solution.repairable and result.spares != expect.solution.spares:
                problems.append(f"{case.name}: {result.spares} spares, minimum "
                                f"{expect.solution.spares} | {case.describe()}")
    dut._log.info(f"overlapped maps: {len(cases)} sessions, {len(bench.results)} results, "
                  f"{bench.releases} bank releases, {len(problems)} problems")
    problems += bench.errors
    for problem in problems:
        dut._log.error(f"MISS {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def spares_after_marker(dut):
    """Spares for a third session written just after the marker that opens the second."""
    bench = Bench(dut, random.Random(SEED))
    await bench.start()
    problems = []

    # Session 2 is pending when session 1 closes, then opens; session 3 follows
    for delay in (1, 2, 3, 5):
        await bench.wait_taken()
        for _ in range(RESULT_TIMEOUT // 4):
            await bench.step()
        count = len(bench.results)
        await bench.write_spares(1, 4, 4)
        await bench.feed([Report.of_word(10, [1])], gaps=False)
        await bench.write_spares(2, 4, 4)
        await bench.feed([Report.of_word(20, [2], eos=True)], gaps=False)
        for _ in range(delay - 1):
            await bench.step()
        await bench.write_spares(3, 4, 4)
        await bench.feed([Report.of_word(30, [3], eos=True)], gaps=False)
        await bench.feed([Report.of_word(40, [4], eos=True)], gaps=False)
        for _ in range(RESULT_TIMEOUT):
            await bench.step()
        expected = [(1, [10, 20]), (2, [30]), (3, [40])]
        seen = [(r.macro, sorted(r.rows + r.ios)) for _, r in bench.results[count:]]
        if seen != expected:
            problems.append(f"spares_valid_i {delay} cycles after the marker: results "
                            f"(macro, lines) {seen}, expected {expected}")
    problems += bench.errors
    for problem in problems:
        dut._log.error(f"MISS {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# -----------------------------------------------------------------------------
# Directed maps
# -----------------------------------------------------------------------------
@cocotb.test()
async def search_cap_maps(dut):
    """Both search-cap maps return the only 8-spare repair, search finished."""
    await run_directed(dut, ["dr1_first_map", "dr1_second_map",
                             "dr1_first_map_march"])


@cocotb.test()
async def full_tree(dut):
    """A map that visits all 251 nodes finishes within the budget."""
    case = load_cases()["full_tree"]
    faults = [(rep.row, rep.ios[0]) for rep in case.reports]
    parents = set(faults[:8])
    nodes, best, _ = tree_nodes(faults, parents, case.ar, case.ac)
    assert (nodes, best) == (251, None), f"tree of {nodes} nodes, best {best}"
    await run_directed(dut, ["full_tree"])


@cocotb.test()
async def storage_overflow(dut):
    """Parent and child overflow report the macro irreparable early."""
    await run_directed(dut, ["parent_overflow", "parent_overflow_line_only",
                             "child_overflow"])


@cocotb.test()
async def must_beyond_spares(dut):
    """Must-repair lines beyond the free spares."""
    await run_directed(dut, ["must_rows_beyond", "must_ios_beyond",
                             "must_rows_reduced", "must_no_spares",
                             "must_beyond_with_parents_full",
                             "must_row_no_io"])


@cocotb.test()
async def must_absorbs_children(dut):
    """A must line found mid-session frees the children already stored."""
    await run_directed(dut, ["must_absorbs_children",
                             "must_absorbs_children_full"])


@cocotb.test()
async def repeated_faults(dut):
    """One fault failing in every element creates no duplicate entry."""
    await run_directed(dut, ["one_fault_every_element", "full_store_repeated",
                             "no_fault", "tag_macro_edges"])


@cocotb.test()
async def bank_switch(dut):
    """Spares written for the next session do not reach the open bank."""
    bench = Bench(dut, random.Random(SEED))
    await bench.start()
    cases = load_cases()
    first = cases["dr2_first"]
    second = cases["dr2_second"]
    problems = []

    # Back to back, twice: the second time with no gap after the marker
    for gap in (10, 0):
        await bench.wait_taken()
        count = len(bench.results)
        await bench.write_spares(first.macro, first.ar, first.ac)
        await bench.feed(first.reports[:-1], gaps=False)
        await bench.write_spares(second.macro, second.ar, second.ac)
        bench.drive_idle()
        for _ in range(gap):
            await bench.step()
        marker = await bench.feed(first.reports[-1:], gaps=False)
        await bench.feed(second.reports, gaps=False)
        got_first = await bench.wait_result(count)
        got_second = await bench.wait_result(count + 1)
        result = got_first[1] if got_first else None
        latency = got_first[0] - marker if got_first else None
        problems += check_case(first, result, latency, dut._log)
        problems += check_case(second, got_second[1] if got_second else None,
                               None, dut._log)
    problems += bench.errors
    for problem in problems:
        dut._log.error(f"MISS {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def abort_marker(dut):
    """An abort marker frees its bank, and the next result holds none of it."""
    bench = Bench(dut, random.Random(SEED))
    await bench.start()
    cases = load_cases()
    aborted = cases["dr5_aborted"]
    following = cases["dr5_next"]
    problems = []

    # Next spares written before the abort marker, then after it
    aborted_reports = [Report.of_word(r.row, r.ios) for r in aborted.reports]
    normal_markers = 0
    for early_spares in (True, False):
        await bench.wait_taken()
        count = len(bench.results)
        aborts_before = len(bench.eos_abort_cycles)
        await bench.write_spares(aborted.macro, aborted.ar, aborted.ac)
        await bench.feed(aborted_reports, gaps=False)
        if early_spares:
            await bench.write_spares(following.macro, following.ar, following.ac)
        await bench.feed([Report.marker(abort=True)], gaps=False)
        if not early_spares:
            await bench.write_spares(following.macro, following.ar, following.ac)
        await bench.feed(following.reports, gaps=False)
        normal_markers += 1
        got = await bench.wait_result(count)
        problems += check_case(following, got[1] if got else None, None,
                               dut._log)
        for _ in range(60):
            await bench.step()
        for _, extra in bench.results[count + 1:]:
            problems.append(f"result of the aborted bank: {extra}")
        pulses = len(bench.eos_abort_cycles) - aborts_before
        if pulses != 1:
            problems.append(f"eos_abort_o pulsed {pulses} times for one abort marker")
    plain = [c for c in bench.eos_cycles if c not in bench.eos_abort_cycles]
    if len(plain) != normal_markers:
        problems.append(f"eos_o pulsed {len(plain)} times without eos_abort_o "
                        f"for {normal_markers} normal markers")
    problems += bench.errors
    for problem in problems:
        dut._log.error(f"MISS {problem}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

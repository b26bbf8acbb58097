# =============================================================================
# test_analyze_cap.py
# Analyzer outcomes with a search cap below the worst tree
# =============================================================================

import os
import random

import cocotb

from model.collect_model import IRR_CHILD, IRR_MUST, IRR_PARENT, IRR_SEARCH, NO_FAULT
from model.collect_model import REPAIRED, STATUS_NAMES, random_map, run_bank
from model.solver import covers, solve
from unit.test_analyze_smoke import Bank, analyze, start

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# A capped result is valid this many cycles after the cap (analyzer design, section 3)
CAP_LATENCY = 2

MAPS = 400
CAPPED_LEAST = 20


class ModelBank(Bank):
    """A bank of the collection model, whose fault flag the model keeps."""

    any_fault = False

    def header(self):
        return super().header() | (int(self.any_fault) << 3)


def unit_bank(model):
    """The collection model's closed bank in the layout of the wrapper."""
    bank = ModelBank(ar=model.ar, ac=model.ac, macro=model.macro)
    bank.any_fault = model.any_fault
    for parent in model.parents:
        bank.parents.append({"row": parent.row, "io": parent.io, "line_only": parent.line_only,
                             "row_must": parent.row_must, "io_must": parent.io_must})
    for child in model.children:
        other = child.point[1] if child.on_row else child.point[0]
        bank.children.append({"on_row": child.on_row, "parent": child.parent, "other": other})
    bank.parent_overflow = model.early == IRR_PARENT
    bank.child_overflow = model.early == IRR_CHILD
    bank.must_overflow = model.early == IRR_MUST
    return bank


class Tally:
    def __init__(self):
        self.finished = 0
        self.capped_repaired = 0
        self.capped_minimum = 0
        self.capped_irreparable = 0
        self.capped_solvable_irreparable = 0


def check_result(model, bank, result, cycles, cap, tally, name):
    expect = model.outcome()
    faults = model.stored()
    spares = len(result["rows"]) + len(result["ios"])
    assert len(result["rows"]) <= model.ar, f"{name}: rows beyond ar"
    assert len(result["ios"]) <= model.ac, f"{name}: I/Os beyond ac"

    if result["finished"]:
        tally.finished += 1
        assert result["status"] == expect.status, \
            f"{name}: {STATUS_NAMES[result['status']]}, expected {expect}"
        if expect.status == REPAIRED:
            assert covers(faults, result["rows"], result["ios"]), f"{name}: unsound repair"
            assert spares == expect.spares, f"{name}: {spares} spares, expected {expect}"
        return

    # Only a search stops at the cap, and it ends exactly there
    assert expect.status in (REPAIRED, IRR_SEARCH), \
        f"{name}: capped, but {expect} needs no search"
    assert cycles == cap + CAP_LATENCY, f"{name}: capped result after {cycles} cycles"
    if result["status"] == REPAIRED:
        tally.capped_repaired += 1
        assert covers(faults, result["rows"], result["ios"]), f"{name}: unsound capped repair"
        assert solve(faults, model.ar, model.ac).repairable
        assert spares >= expect.spares
        if spares == expect.spares:
            tally.capped_minimum += 1
    else:
        assert result["status"] == IRR_SEARCH, \
            f"{name}: capped with {STATUS_NAMES[result['status']]}"
        assert result["row_en"] == 0 and result["io_en"] == 0, f"{name}: lines enabled"
        tally.capped_irreparable += 1
        if expect.status == REPAIRED:
            tally.capped_solvable_irreparable += 1


async def search_cap(dut):
    cap = dut.SearchCap.value.to_unsigned()
    assert cap > 0, "the suite must build the analyzer with a test cap"
    await start(dut)
    return cap


# -----------------------------------------------------------------------------
# Random maps near the spare limits, many stopped at the cap
# -----------------------------------------------------------------------------
@cocotb.test()
async def capped_random_maps(dut):
    cap = await search_cap(dut)
    rng = random.Random(SEED)
    tally = Tally()
    for index in range(MAPS):
        case = random_map(rng, index)
        model = run_bank(case.reports, case.ar, case.ac, case.macro)
        bank = unit_bank(model)
        result, cycles = await analyze(dut, bank)
        check_result(model, bank, result, cycles, cap, tally, case.describe())
    capped = tally.capped_repaired + tally.capped_irreparable
    dut._log.info(f"cap {cap}, seed {SEED}: {MAPS} maps, {tally.finished} finished, "
                  f"{capped} capped ({tally.capped_repaired} repaired, "
                  f"{tally.capped_minimum} of them minimal, {tally.capped_irreparable} "
                  f"irreparable, {tally.capped_solvable_irreparable} of them solvable)")
    assert capped >= CAPPED_LEAST, f"only {capped} maps reached the cap"
    assert tally.capped_repaired > 0, "no capped map kept a solution"
    assert tally.capped_irreparable > 0, "no capped map ended without a solution"


# -----------------------------------------------------------------------------
# A capped search, then a map that finishes at once
# -----------------------------------------------------------------------------
@cocotb.test()
async def capped_then_finished(dut):
    cap = await search_cap(dut)
    tally = Tally()

    # The first map of the search-cap finding needs its whole tree
    cells = [(0, 6), (1, 1), (2, 4), (2, 5), (3, 4), (3, 5), (4, 3), (4, 8), (5, 3),
             (5, 5), (5, 7), (6, 7), (7, 3), (8, 3), (9, 1), (9, 6), (9, 7), (9, 8)]
    for round_index in range(3):
        bank = Bank(ar=4, ac=4, macro=42)
        for row, io in cells:
            bank.add_fault(row, io)
        result, cycles = await analyze(dut, bank)
        assert result["finished"] == 0, "the full tree finished within the test cap"
        assert cycles == cap + CAP_LATENCY
        faults = bank.faults()
        if result["status"] == REPAIRED:
            assert covers(faults, result["rows"], result["ios"]), "unsound capped repair"
        else:
            assert result["status"] == IRR_SEARCH
            assert result["row_en"] == 0 and result["io_en"] == 0

        # One fault: the first node is a solution at the root need
        bank = Bank(ar=4, ac=4, macro=7 + round_index)
        bank.add_fault(5, 7)
        result, _ = await analyze(dut, bank)
        assert result["finished"] == 1
        assert result["status"] == REPAIRED
        assert result["rows"] == [5] and result["ios"] == []
        assert result["macro"] == 7 + round_index

        bank = Bank(ar=4, ac=4, macro=3)
        result, _ = await analyze(dut, bank)
        assert result["status"] == NO_FAULT and result["finished"] == 1
    dut._log.info(f"cap {cap}: capped map and finished maps alternate three times")

# =============================================================================
# test_analyze_smoke.py
# Directed analyzer cases on hand-solved fault maps
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Field layout of the shared package
# -----------------------------------------------------------------------------
ROW_W = 9
IO_W = 8
PARENT_W = 4 + ROW_W + IO_W
CHILD_W = 2 + 3 + ROW_W
SLOTS = 4

RES_NO_FAULT = 1
RES_REPAIRED = 2
RES_IRR_PARENT = 3
RES_IRR_CHILD = 4
RES_IRR_MUST = 5
RES_IRR_SEARCH = 6

# Last compare to analysis done at depth 3, less collar, return and collection
LATENCY_LIMIT = 160 - 3 - 3 - 3


# Spare counts of the wrapper, read from its parameters at the start of a test
_config = {"rs": 4, "cs": 4}


def spares_config():
    return _config["rs"], _config["cs"]


class Bank:
    """Parent and child entries, filled the way collection stores faults."""

    def __init__(self, ar=None, ac=None, macro=0):
        self.rs, self.cs = spares_config()
        ar = self.rs if ar is None else ar
        ac = self.cs if ac is None else ac
        self.np = self.rs + self.cs
        self.nc = self.rs * (self.cs - 1) + self.cs * (self.rs - 1)
        self.ar = ar
        self.ac = ac
        self.macro = macro
        self.parents = []
        self.children = []
        self.parent_overflow = False
        self.child_overflow = False
        self.must_overflow = False

    def add_fault(self, row, io):
        for index, parent in enumerate(self.parents):
            if parent["row"] == row and not parent["line_only"]:
                self.children.append({"on_row": True, "parent": index, "other": io})
                return
        for index, parent in enumerate(self.parents):
            if parent["io"] == io and not parent["line_only"]:
                self.children.append({"on_row": False, "parent": index, "other": row})
                return
        self.parents.append({"row": row, "io": io, "line_only": False,
                             "row_must": False, "io_must": False})

    def add_must_row(self, row):
        self.parents.append({"row": row, "io": 0, "line_only": True,
                             "row_must": True, "io_must": False})

    def faults(self):
        cells = [(p["row"], p["io"]) for p in self.parents if not p["line_only"]]
        for child in self.children:
            parent = self.parents[child["parent"]]
            if child["on_row"]:
                cells.append((parent["row"], child["other"]))
            else:
                cells.append((child["other"], parent["io"]))
        return cells

    def header(self):
        any_fault = bool(self.parents)
        spares = (self.macro << 6) | (self.ar << 3) | self.ac
        return ((spares << 4) | (int(any_fault) << 3) | (int(self.parent_overflow) << 2)
                | (int(self.child_overflow) << 1) | int(self.must_overflow))

    def parent_word(self):
        assert len(self.parents) <= self.np
        word = 0
        for index, p in enumerate(self.parents):
            entry = ((1 << 20) | (int(p["line_only"]) << 19) | (int(p["row_must"]) << 18)
                     | (int(p["io_must"]) << 17) | (p["row"] << IO_W) | p["io"])
            word |= entry << (index * PARENT_W)
        return word

    def child_word(self):
        assert len(self.children) <= self.nc
        word = 0
        for index, c in enumerate(self.children):
            entry = (1 << 13) | (int(c["on_row"]) << 12) | (c["parent"] << 9) | c["other"]
            word |= entry << (index * CHILD_W)
        return word


def decode_result(value):
    rows_field = (value >> 36) & ((1 << (SLOTS * ROW_W)) - 1)
    ios_field = value & ((1 << (SLOTS * IO_W)) - 1)
    row_en = (value >> 72) & 0xF
    io_en = (value >> 32) & 0xF
    rows = [(rows_field >> (k * ROW_W)) & 0x1FF for k in range(SLOTS) if row_en >> k & 1]
    ios = [(ios_field >> (k * IO_W)) & 0xFF for k in range(SLOTS) if io_en >> k & 1]
    return {
        "macro": value >> 80,
        "status": (value >> 77) & 0x7,
        "finished": (value >> 76) & 1,
        "row_en": row_en,
        "io_en": io_en,
        "rows": rows,
        "ios": ios,
    }


async def reset(dut):
    dut.rst_ni.value = 0
    dut.bank_valid_i.value = 0
    dut.bank_hdr_i.value = 0
    dut.bank_parent_i.value = 0
    dut.bank_child_i.value = 0
    dut.result_ready_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def start(dut):
    _config["rs"] = dut.Rs.value.to_unsigned()
    _config["cs"] = dut.Cs.value.to_unsigned()
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)


async def analyze(dut, bank, ready_delay=0):
    """Offers a bank, returns the decoded result and the cycles to result_valid_o."""
    dut.bank_hdr_i.value = bank.header()
    dut.bank_parent_i.value = bank.parent_word()
    dut.bank_child_i.value = bank.child_word()
    dut.bank_valid_i.value = 1
    dut.result_ready_i.value = 0
    releases = 0
    release_cycle = None
    cycles = 0
    while True:
        await RisingEdge(dut.clk_i)
        if releases:
            dut.bank_valid_i.value = 0
        await ReadOnly()
        cycles += 1
        if int(dut.bank_release_o.value):
            releases += 1
            release_cycle = cycles
        if int(dut.result_valid_o.value):
            break
        assert cycles < 400, "no result"
    assert release_cycle is not None and release_cycle <= 4, f"release in cycle {release_cycle}"
    result = decode_result(dut.result_o.value.to_unsigned())
    for _ in range(ready_delay):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.result_valid_o.value) == 1
        assert decode_result(dut.result_o.value.to_unsigned()) == result
    await RisingEdge(dut.clk_i)
    dut.bank_valid_i.value = 0
    dut.result_ready_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.result_ready_i.value = 0
    await ReadOnly()
    assert int(dut.result_valid_o.value) == 0
    assert releases == 1, f"bank released {releases} times"
    await RisingEdge(dut.clk_i)
    return result, cycles


def check_covers(bank, result):
    for row, io in bank.faults():
        assert row in result["rows"] or io in result["ios"], f"fault ({row},{io}) not covered"
    assert len(result["rows"]) <= bank.ar
    assert len(result["ios"]) <= bank.ac


# -----------------------------------------------------------------------------
# Outcomes decided without a search
# -----------------------------------------------------------------------------
@cocotb.test()
async def early_outcomes(dut):
    await start(dut)

    bank = Bank(macro=77)
    result, _ = await analyze(dut, bank)
    assert result["status"] == RES_NO_FAULT
    assert result["macro"] == 77
    assert result["row_en"] == 0 and result["io_en"] == 0

    for flag, status in (("parent_overflow", RES_IRR_PARENT),
                         ("child_overflow", RES_IRR_CHILD),
                         ("must_overflow", RES_IRR_MUST)):
        bank = Bank(macro=130)
        bank.add_fault(3, 4)
        setattr(bank, flag, True)
        result, _ = await analyze(dut, bank)
        assert result["status"] == status, f"{flag}: status {result['status']}"
        assert result["row_en"] == 0 and result["io_en"] == 0

    # A committed row and nothing else to place
    bank = Bank(ar=2, ac=1, macro=5)
    bank.add_must_row(12)
    result, _ = await analyze(dut, bank)
    assert result["status"] == RES_REPAIRED
    assert result["rows"] == [12] and result["ios"] == []
    assert result["finished"] == 1


# -----------------------------------------------------------------------------
# Small maps solved by hand
# -----------------------------------------------------------------------------
@cocotb.test()
async def small_maps(dut):
    await start(dut)
    rs, cs = spares_config()

    # One fault: counts tie at one, so the row is taken
    bank = Bank(macro=9)
    bank.add_fault(5, 7)
    result, _ = await analyze(dut, bank, ready_delay=3)
    assert result["status"] == RES_REPAIRED and result["finished"] == 1
    assert result["rows"] == [5] and result["ios"] == []

    # Two orthogonal faults: two rows, in the order chosen
    bank = Bank()
    bank.add_fault(1, 1)
    bank.add_fault(2, 2)
    result, _ = await analyze(dut, bank)
    assert result["rows"] == [1, 2] and result["ios"] == []

    # Three faults on I/O 6: the I/O count wins over the row
    bank = Bank()
    for row in (4, 8, 9):
        bank.add_fault(row, 6)
    result, _ = await analyze(dut, bank)
    assert result["rows"] == [] and result["ios"] == [6]

    # No spare rows left: the I/Os take everything
    bank = Bank(ar=0, ac=2)
    bank.add_fault(1, 1)
    bank.add_fault(2, 2)
    result, _ = await analyze(dut, bank)
    assert result["status"] == RES_REPAIRED
    assert result["rows"] == [] and result["ios"] == [1, 2]

    # A committed row comes first, then the search's row
    bank = Bank(ar=2, ac=0)
    bank.add_fault(3, 9)
    bank.parents[0]["row_must"] = True
    bank.add_fault(7, 7)
    result, _ = await analyze(dut, bank)
    assert result["status"] == RES_REPAIRED
    assert result["rows"] == [3, 7] and result["ios"] == []

    # Orthogonal faults, one more than the spares
    bank = Bank(ar=rs // 2, ac=cs // 2)
    for k in range(bank.ar + bank.ac + 1):
        bank.add_fault(10 + k, 20 + k)
    result, _ = await analyze(dut, bank)
    assert result["status"] == RES_IRR_SEARCH
    assert result["finished"] == 1
    assert result["row_en"] == 0 and result["io_en"] == 0


# -----------------------------------------------------------------------------
# The two maps of the search-cap finding, only built with four spares of each kind
# -----------------------------------------------------------------------------
async def cap_map(dut, cells, rows, ios):
    await start(dut)
    bank = Bank(ar=4, ac=4, macro=42)
    for row, io in cells:
        bank.add_fault(row, io)
    result, cycles = await analyze(dut, bank)
    dut._log.info("map of %d faults: result after %d cycles", len(cells), cycles)
    assert result["status"] == RES_REPAIRED
    assert result["finished"] == 1
    assert sorted(result["rows"]) == rows
    assert sorted(result["ios"]) == ios
    check_covers(bank, result)
    assert cycles <= LATENCY_LIMIT


def full_size():
    top = cocotb.top
    return top.Rs.value.to_unsigned() == 4 and top.Cs.value.to_unsigned() == 4


if full_size():

    @cocotb.test()
    async def cap_map_first(dut):
        cells = [(0, 6), (1, 1), (2, 4), (2, 5), (3, 4), (3, 5), (4, 3), (4, 8), (5, 3),
                 (5, 5), (5, 7), (6, 7), (7, 3), (8, 3), (9, 1), (9, 6), (9, 7), (9, 8)]
        await cap_map(dut, cells, [0, 1, 4, 9], [3, 4, 5, 7])

    @cocotb.test()
    async def cap_map_second(dut):
        cells = [(1, 1), (1, 3), (2, 2), (2, 4), (3, 3), (4, 4)]
        for j in range(5, 9):
            cells += [(j, j), (j, 10 + j)]
        cells += [(10 + i, i) for i in range(1, 5)]
        await cap_map(dut, cells, [5, 6, 7, 8], [1, 2, 3, 4])

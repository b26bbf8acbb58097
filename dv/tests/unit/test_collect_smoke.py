# =============================================================================
# test_collect_smoke.py
# Directed collection cases with hand-derived banks
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Field layout of the shared package
# -----------------------------------------------------------------------------
ROW_W = 9
IO_W = 8
PARENT_W = 4 + ROW_W + IO_W
CHILD_W = 2 + 3 + ROW_W
REPORT_IOS = 4
COUNT_SAT = 5

# Marker on fail_i to eos_o, in cycles
EOS_DEPTH = 3


def sizes(dut):
    """Parent and child entries, read off the widths of the bank ports."""
    return len(dut.bank_parent_o.value) // PARENT_W, len(dut.bank_child_o.value) // CHILD_W


def fail_word(row=0, ios=(), count=None, valid=None, eos=False, abort=False):
    """Bit image of bgw_fail_t for a word failing on the given I/Os."""
    ios = sorted(ios)
    if count is None:
        count = min(len(ios), COUNT_SAT)
    if valid is None:
        valid = count > 0
    io_bits = 0
    for k, io in enumerate(ios[:REPORT_IOS]):
        io_bits |= io << (IO_W * k)
    word = int(valid)
    word = (word << ROW_W) | row
    word = (word << 3) | count
    word = (word << (REPORT_IOS * IO_W)) | io_bits
    word = (word << 1) | int(eos)
    return (word << 1) | int(abort)


def parent(row, io, line_only=False, row_must=False, io_must=False):
    return {"row": row, "io": io, "line_only": line_only,
            "row_must": row_must, "io_must": io_must}


def row_child(index, io):
    return {"on_row": True, "parent": index, "other": io}


def io_child(index, row):
    return {"on_row": False, "parent": index, "other": row}


# -----------------------------------------------------------------------------
# Driver and bank reader
# -----------------------------------------------------------------------------
class Collect:

    def __init__(self, dut):
        self.dut = dut
        self.np, self.nc = sizes(dut)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.fail_i.value = 0
        dut.spares_valid_i.value = 0
        dut.spares_i.value = 0
        dut.bank_release_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    async def spares(self, ar, ac, macro=0):
        """Write the spares once idle_free_o allows it, as the scheduler does."""
        dut = self.dut
        for _ in range(20):
            await ReadOnly()
            if dut.idle_free_o.value == 1:
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError("idle_free_o stayed low")
        await FallingEdge(dut.clk_i)
        dut.spares_valid_i.value = 1
        dut.spares_i.value = (macro << 6) | (ar << 3) | ac
        await RisingEdge(dut.clk_i)
        dut.spares_valid_i.value = 0

    async def send(self, words):
        """One word a cycle, back to back, then an idle input."""
        dut = self.dut
        for word in words:
            dut.fail_i.value = word
            await RisingEdge(dut.clk_i)
        dut.fail_i.value = 0

    async def wait_bank(self, limit=20):
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            if dut.bank_valid_o.value == 1:
                return self.read_bank()
            await RisingEdge(dut.clk_i)
        raise AssertionError("no frozen bank")

    def read_bank(self):
        dut = self.dut
        hdr = int(dut.bank_hdr_o.value)
        pword = int(dut.bank_parent_o.value)
        cword = int(dut.bank_child_o.value)
        parents = []
        for index in range(self.np):
            entry = (pword >> (index * PARENT_W)) & ((1 << PARENT_W) - 1)
            if entry >> 20 & 1:
                parents.append(parent((entry >> IO_W) & 0x1FF, entry & 0xFF,
                                      bool(entry >> 19 & 1), bool(entry >> 18 & 1),
                                      bool(entry >> 17 & 1)))
            else:
                parents.append(None)
        children = []
        for index in range(self.nc):
            entry = (cword >> (index * CHILD_W)) & ((1 << CHILD_W) - 1)
            if entry >> 13 & 1:
                children.append({"on_row": bool(entry >> 12 & 1),
                                 "parent": (entry >> 9) & 7, "other": entry & 0x1FF})
        return {
            "macro": hdr >> 10,
            "ar": (hdr >> 7) & 7,
            "ac": (hdr >> 4) & 7,
            "any_fault": bool(hdr >> 3 & 1),
            "parent_overflow": bool(hdr >> 2 & 1),
            "child_overflow": bool(hdr >> 1 & 1),
            "must_overflow": bool(hdr & 1),
            "parents": parents,
            "children": children,
        }

    async def release(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.bank_release_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.bank_release_i.value = 0

    async def session(self, words, ar=4, ac=4, macro=0):
        """Spares, the reports with the marker on the last one, the bank."""
        await self.spares(ar, ac, macro)
        await RisingEdge(self.dut.clk_i)
        words = list(words) if words else [fail_word(valid=False)]
        words[-1] |= 2
        await self.send(words)
        bank = await self.wait_bank()
        await self.release()
        return bank


def check_bank(bank, parents, children, any_fault=True, overflow=None):
    flags = {"parent_overflow": False, "child_overflow": False, "must_overflow": False}
    if overflow:
        flags[overflow] = True
    for name, value in flags.items():
        assert bank[name] == value, f"{name} is {bank[name]}, expected {value}"
    assert bank["any_fault"] == any_fault, f"any_fault is {bank['any_fault']}"
    if overflow:
        return
    got = [p for p in bank["parents"] if p is not None]
    assert bank["parents"][:len(got)] == got, f"parents not packed from 0: {bank['parents']}"
    assert got == parents, f"parents {got}, expected {parents}"
    key = lambda c: (c["parent"], c["on_row"], c["other"])
    assert sorted(bank["children"], key=key) == sorted(children, key=key), \
        f"children {bank['children']}, expected {children}"


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def single_fault(dut):
    """One fault becomes parent 0; the header carries the bank's spares."""
    unit = Collect(dut)
    await unit.start()
    bank = await unit.session([fail_word(17, [33])], ar=3, ac=2, macro=77)
    assert (bank["macro"], bank["ar"], bank["ac"]) == (77, 3, 2)
    check_bank(bank, [parent(17, 33)], [])


@cocotb.test()
async def empty_session(dut):
    """A marker alone freezes an empty bank without any_fault."""
    unit = Collect(dut)
    await unit.start()
    bank = await unit.session([])
    check_bank(bank, [], [], any_fault=False)


@cocotb.test()
async def eos_depth(dut):
    """The marker leaves the pipeline a fixed number of cycles after fail_i."""
    unit = Collect(dut)
    await unit.start()
    await unit.spares(4, 4)
    await RisingEdge(dut.clk_i)
    dut.fail_i.value = fail_word(valid=False, eos=True)
    cycles = 0
    while True:
        await RisingEdge(dut.clk_i)
        dut.fail_i.value = 0
        cycles += 1
        await ReadOnly()
        if dut.eos_o.value == 1:
            break
        assert cycles < 10, "no eos_o"
    assert cycles == EOS_DEPTH, f"eos_o after {cycles} cycles"
    assert dut.eos_abort_o.value == 0
    assert dut.bank_valid_o.value == 1
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.eos_o.value == 0, "eos_o longer than one cycle"


@cocotb.test()
async def repeated_fault(dut):
    """One word failing in every element is stored once."""
    unit = Collect(dut)
    await unit.start()
    bank = await unit.session([fail_word(5, [10, 11])] * 6)
    check_bank(bank, [parent(5, 10)], [row_child(0, 11)])


@cocotb.test()
async def column_fast_must_row(dut):
    """Five back-to-back faults on row 5 commit it at ac = 4 and free its children."""
    unit = Collect(dut)
    await unit.start()
    words = [fail_word(5, [io]) for io in (10, 11, 12, 13, 14)]
    bank = await unit.session(words)
    check_bank(bank, [parent(5, 10, row_must=True)], [])


@cocotb.test()
async def row_fast_must_io(dut):
    """Five back-to-back faults on I/O 7 commit it at ar = 4 and free its children."""
    unit = Collect(dut)
    await unit.start()
    words = [fail_word(row, [7]) for row in (1, 2, 3, 4, 5)]
    bank = await unit.session(words)
    check_bank(bank, [parent(1, 7, io_must=True)], [])


@cocotb.test()
async def four_on_a_row_stay(dut):
    """Four faults on one row at ac = 4 are not a must-repair row."""
    unit = Collect(dut)
    await unit.start()
    words = [fail_word(5, [io]) for io in (10, 11, 12, 13)]
    bank = await unit.session(words)
    check_bank(bank, [parent(5, 10)], [row_child(0, 11), row_child(0, 12), row_child(0, 13)])


@cocotb.test()
async def io_commit_then_row(dut):
    """A child freed by an I/O commit no longer counts for the next report's row."""
    unit = Collect(dut)
    await unit.start()
    # The commit of I/O 5 frees (10, 5), so row 10 then holds two faults, not three.
    words = [fail_word(10, [1]), fail_word(10, [5]), fail_word(20, [5]),
             fail_word(30, [5]), fail_word(10, [6])]
    bank = await unit.session(words, ar=2, ac=2)
    check_bank(bank, [parent(10, 1), parent(20, 5, io_must=True)], [row_child(0, 6)])


@cocotb.test()
async def row_commit_then_io(dut):
    """A child freed by a row commit no longer counts for the next report's I/O."""
    unit = Collect(dut)
    await unit.start()
    # The commit of row 4 frees (4, 7), so I/O 7 then holds two faults, not three.
    words = [fail_word(1, [7]), fail_word(4, [7]), fail_word(4, [9]),
             fail_word(4, [11]), fail_word(6, [7])]
    bank = await unit.session(words, ar=2, ac=2)
    check_bank(bank, [parent(1, 7), parent(4, 9, row_must=True)], [io_child(0, 6)])


@cocotb.test()
async def count_above_ac(dut):
    """A word with more failing I/Os than ac commits its row as a line-only entry."""
    unit = Collect(dut)
    await unit.start()
    bank = await unit.session([fail_word(9, [1, 2, 3])], ar=4, ac=2)
    check_bank(bank, [parent(9, 0, line_only=True, row_must=True)], [])


@cocotb.test()
async def must_row_absorbs_children(dut):
    """A must row found mid-session frees I/O children of two parents."""
    unit = Collect(dut)
    await unit.start()
    words = [
        fail_word(1, [1]),
        fail_word(2, [2]),
        fail_word(8, [1]),
        fail_word(8, [2]),
        fail_word(8, [3, 4, 5]),
        fail_word(8, [6]),
    ]
    bank = await unit.session(words, ar=4, ac=2)
    check_bank(bank, [parent(1, 1), parent(2, 2), parent(8, 0, line_only=True, row_must=True)], [])


@cocotb.test()
async def shared_row_and_io(dut):
    """A fault on the row of one parent and the I/O of another is a row child."""
    unit = Collect(dut)
    await unit.start()
    words = [fail_word(1, [1]), fail_word(2, [2]), fail_word(1, [2])]
    bank = await unit.session(words)
    check_bank(bank, [parent(1, 1), parent(2, 2)], [row_child(0, 2)])


@cocotb.test()
async def placement_in_io_order(dut):
    """Faults of one word are placed by ascending I/O."""
    unit = Collect(dut)
    await unit.start()
    # I/O 1 lies on parent 0's I/O and comes first, so it is an I/O child;
    # I/O 5 opens a parent and I/O 6 becomes that parent's row child.
    words = [fail_word(0, [1]), fail_word(9, [1, 5, 6])]
    bank = await unit.session(words)
    check_bank(bank, [parent(0, 1), parent(9, 5)], [io_child(0, 9), row_child(1, 6)])


@cocotb.test()
async def parent_overflow(dut):
    """One orthogonal fault more than the parent entries overflows; later reports are ignored."""
    unit = Collect(dut)
    await unit.start()
    np_, _ = sizes(dut)
    words = [fail_word(r, [r]) for r in range(np_ + 1)] + [fail_word(200, [200])]
    bank = await unit.session(words)
    check_bank(bank, [], [], overflow="parent_overflow")


@cocotb.test()
async def must_overflow(dut):
    """Must rows beyond ar overflow."""
    unit = Collect(dut)
    await unit.start()
    words = [fail_word(r, [1, 2, 3, 4, 5, 6]) for r in range(3)]
    bank = await unit.session(words, ar=2, ac=4)
    check_bank(bank, [], [], overflow="must_overflow")


@cocotb.test()
async def child_overflow(dut):
    """Full parents with three row children each, then one more child."""
    unit = Collect(dut)
    await unit.start()
    np_, nc = sizes(dut)
    per_row = nc // np_
    words = []
    parents = []
    for r in range(np_):
        parents.append(parent(r, r))
        words.append(fail_word(r, [r]))
        for c in range(per_row):
            words.append(fail_word(r, [20 + per_row * r + c]))
    bank = await unit.session(words)
    children = [row_child(r, 20 + per_row * r + c) for r in range(np_) for c in range(per_row)]
    check_bank(bank, parents, children)
    bank = await unit.session(words + [fail_word(100, [0])])
    check_bank(bank, [], [], overflow="child_overflow")


@cocotb.test()
async def io_commit_frees_room(dut):
    """Children freed by a word's own I/O commit take that word's new children."""
    unit = Collect(dut)
    await unit.start()
    np_, nc = sizes(dut)
    per_row = nc // np_
    words = []
    parents = []
    children = []
    for r in range(np_ - 1):
        parents.append(parent(r, r))
        words.append(fail_word(r, [r]))
        for c in range(per_row):
            words.append(fail_word(r, [20 + per_row * r + c]))
            children.append(row_child(r, 20 + per_row * r + c))
    for i in range(nc - len(children)):
        words.append(fail_word(50 + i, [i]))
        children.append(io_child(i, 50 + i))
    # Every child entry is taken. I/O 0 then holds three faults against ar = 2,
    # so it is committed, (50, 0) is freed and (60, 62) takes its entry.
    words.append(fail_word(60, [0, 61, 62]))
    parents[0]["io_must"] = True
    parents.append(parent(60, 61))
    children = [c for c in children if c != io_child(0, 50)] + [row_child(np_ - 1, 62)]
    bank = await unit.session(words, ar=2, ac=4)
    check_bank(bank, parents, children)


@cocotb.test()
async def abort_frees_bank(dut):
    """An abort marker frees the open bank and freezes nothing."""
    unit = Collect(dut)
    await unit.start()
    await unit.spares(4, 4)
    await RisingEdge(dut.clk_i)
    await unit.send([fail_word(3, [4]), fail_word(valid=False, eos=True, abort=True)])
    seen_abort = False
    for _ in range(6):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert dut.bank_valid_o.value == 0, "aborted bank frozen"
        if dut.eos_o.value == 1:
            assert dut.eos_abort_o.value == 1
            seen_abort = True
    assert seen_abort, "no eos_o for the abort marker"
    assert dut.idle_free_o.value == 1
    await FallingEdge(dut.clk_i)
    bank = await unit.session([fail_word(6, [7])])
    check_bank(bank, [parent(6, 7)], [])


@cocotb.test()
async def spares_switch_at_marker(dut):
    """Back-to-back sessions: the last report of the first is judged by its own spares."""
    unit = Collect(dut)
    await unit.start()
    await unit.spares(0, 4, macro=3)
    await RisingEdge(dut.clk_i)
    await unit.spares(4, 0, macro=11)
    # Report on the marker's cycle belongs to the closing bank, the next one
    # to the bank that the marker opens.
    await unit.send([
        fail_word(20, [5]),
        fail_word(30, [6]) | 2,
        fail_word(40, [7]),
        fail_word(41, [8]) | 2,
    ])
    first = await unit.wait_bank()
    assert (first["macro"], first["ar"], first["ac"]) == (3, 0, 4)
    # ar = 0: each single fault is a must-repair I/O
    check_bank(first, [parent(0, 5, line_only=True, io_must=True),
                       parent(0, 6, line_only=True, io_must=True)], [])
    await unit.release()
    second = await unit.wait_bank()
    assert (second["macro"], second["ar"], second["ac"]) == (11, 4, 0)
    # ac = 0: each single fault is a must-repair row
    check_bank(second, [parent(40, 0, line_only=True, row_must=True),
                        parent(41, 0, line_only=True, row_must=True)], [])
    await unit.release()


@cocotb.test()
async def frozen_banks_oldest_first(dut):
    """Two frozen banks are offered in the order they froze."""
    unit = Collect(dut)
    await unit.start()
    await unit.spares(4, 4, macro=1)
    await RisingEdge(dut.clk_i)
    await unit.send([fail_word(1, [1]) | 2])
    await unit.spares(4, 4, macro=2)
    await RisingEdge(dut.clk_i)
    await unit.send([fail_word(2, [2]) | 2])
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.idle_free_o.value == 0, "no bank should be free"
    await FallingEdge(dut.clk_i)
    first = await unit.wait_bank()
    assert first["macro"] == 1
    check_bank(first, [parent(1, 1)], [])
    await unit.release()
    second = await unit.wait_bank()
    assert second["macro"] == 2
    check_bank(second, [parent(2, 2)], [])
    await unit.release()
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.bank_valid_o.value == 0


@cocotb.test()
async def reset_mid_session(dut):
    """A reset in mid-session frees both banks; the unit then works as new."""
    unit = Collect(dut)
    await unit.start()
    await unit.spares(4, 4, macro=5)
    await RisingEdge(dut.clk_i)
    await unit.send([fail_word(1, [1]), fail_word(2, [2])])
    dut.fail_i.value = fail_word(3, [3])
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.bank_valid_o.value == 0
    assert dut.eos_o.value == 0
    assert dut.idle_free_o.value == 1
    await FallingEdge(dut.clk_i)
    dut.fail_i.value = fail_word(4, [4], eos=True)
    dut.rst_ni.value = 1
    # The marker in the first cycle after reset finds no open bank.
    await RisingEdge(dut.clk_i)
    dut.fail_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert dut.bank_valid_o.value == 0, "a bank froze without being prepared"
    await FallingEdge(dut.clk_i)
    bank = await unit.session([fail_word(7, [8])], macro=6)
    assert bank["macro"] == 6
    check_bank(bank, [parent(7, 8)], [])

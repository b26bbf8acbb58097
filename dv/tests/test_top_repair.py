# =============================================================================
# test_top_repair.py
# Repair delivery tests on the slice harness
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model import repair_model as rm
from model.march_model import FAULT_STUCK1, Fault, parse_program
from slice_env import SliceEnv

# Stuck-at faults are caught by this program in a third of March C- time
SHORT = parse_program("""
    up col w0
    up col r0 w1
    up col r1
""")

BOOT_TIMEOUT = 600_000
RUN_TIMEOUT = 200_000


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def stuck(row, io, mux=0):
    return Fault(FAULT_STUCK1, row, 4 * io + mux)


def row_fault(row, ios=(1, 2)):
    """Faults on one word whose only minimum repair is the row."""
    return [stuck(row, io) for io in ios]


def io_fault(io, rows=(7, 9)):
    """Faults on one I/O whose only minimum repair is the I/O."""
    return [stuck(row, io) for row in rows]


# -----------------------------------------------------------------------------
# Monitors
# -----------------------------------------------------------------------------
class FuseMonitor:
    """Fuse port traffic and a second copy of the port protocol checks."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.events = []
        self.errors = []
        self._rd = None
        self._pg = None
        cocotb.start_soon(self._run())

    def clear(self):
        self.events = []

    def programs(self):
        return [(e[1], e[2]) for e in self.events if e[0] == "pg"]

    def reads(self):
        return [e[1] for e in self.events if e[0] == "rd"]

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self._rd = None
                self._pg = None
                continue
            rd_req = int(dut.fuse_rd_req_o.value)
            pg_req = int(dut.fuse_pg_req_o.value)
            if rd_req and pg_req:
                self.errors.append(f"cycle {self.clock.cycle}: read and program requests together")
            if self._rd is not None:
                if not rd_req:
                    self.errors.append(f"cycle {self.clock.cycle}: read request dropped before ack")
                elif int(dut.fuse_rd_addr_o.value) != self._rd:
                    self.errors.append(f"cycle {self.clock.cycle}: read address changed")
            if self._pg is not None:
                if not pg_req:
                    self.errors.append(f"cycle {self.clock.cycle}: program request dropped "
                                       "before ack")
                elif (int(dut.fuse_pg_addr_o.value), int(dut.fuse_pg_data_o.value)) != self._pg:
                    self.errors.append(f"cycle {self.clock.cycle}: program address or data changed")
            if rd_req and self._rd is None:
                self._rd = int(dut.fuse_rd_addr_o.value)
            if pg_req and self._pg is None:
                self._pg = (int(dut.fuse_pg_addr_o.value), int(dut.fuse_pg_data_o.value))
            if int(dut.fuse_rd_ack_o.value) and self._rd is not None:
                self.events.append(("rd", self._rd, self.clock.cycle))
                self._rd = None
            if int(dut.fuse_pg_ack_o.value) and self._pg is not None:
                self.events.append(("pg", self._pg[0], self._pg[1], self.clock.cycle))
                self._pg = None


class ChainMonitor:
    """Bits shifted into and out of each group's chain, and update strobes."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.bits_in = [[] for _ in range(rm.NUM_GROUPS)]
        self.bits_out = [[] for _ in range(rm.NUM_GROUPS)]
        self.updates = []
        self.shift_cycles = []
        self.errors = []
        self._last_update = 0
        cocotb.start_soon(self._run())

    def clear(self):
        self.updates = []
        self.shift_cycles = []
        for group in range(rm.NUM_GROUPS):
            self.bits_in[group] = []
            self.bits_out[group] = []

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            shift = int(dut.rep_shift_o.value)
            update = int(dut.rep_update_o.value)
            if shift:
                self.shift_cycles.append(self.clock.cycle)
                sdi = int(dut.rep_sdi_o.value)
                sdo = int(dut.rep_sdo_o.value)
                for group in range(rm.NUM_GROUPS):
                    if (shift >> group) & 1:
                        self.bits_in[group].append(sdi)
                        self.bits_out[group].append((sdo >> group) & 1)
            if update:
                if update & self._last_update:
                    self.errors.append(f"cycle {self.clock.cycle}: update strobe longer "
                                       "than a cycle")
                for group in range(rm.NUM_GROUPS):
                    if (update >> group) & 1:
                        self.updates.append((self.clock.cycle, group, self.bits_in[group],
                                             self.bits_out[group]))
                        self.bits_in[group] = []
                        self.bits_out[group] = []
            self._last_update = update

    def check_update(self, entry, expected_chain):
        """Problems with one update against the chain value it must carry."""
        cycle, group, bits_in, bits_out = entry
        width = rm.CHAIN_W
        want = rm.chain_bits(expected_chain)
        problems = []
        if len(bits_in) != 2 * width:
            problems.append(f"group {group} update at {cycle}: {len(bits_in)} shift cycles, "
                            f"expected {2 * width}")
            return problems
        if bits_in[:width] != want:
            diff = [i for i in range(width) if bits_in[i] != want[i]]
            problems.append(f"group {group} update at {cycle}: first pass differs from the "
                            f"image at chain bits {diff[:8]}")
        if bits_in[width:] != bits_in[:width]:
            problems.append(f"group {group} update at {cycle}: second pass differs from first")
        if bits_out[width:] != bits_in[:width]:
            problems.append(f"group {group} update at {cycle}: return of the second pass "
                            "differs from the first pass")
        return problems


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.env = SliceEnv(dut)
        self.fuse = None
        self.chain = None
        self.store = rm.FuseStore()
        self.image = rm.RepairImage()
        self.allowed = {}

    async def start(self, store=None, boot=False, faults=None, program=True):
        """Clocks, blank macros, store contents, faults, then reset."""
        env = self.env
        await env.start()
        await env.clear_macros()
        self.store = store.copy() if store is not None else rm.FuseStore()
        await self.put_store(self.store)
        if faults:
            await env.inject_all(faults)
        self.fuse = FuseMonitor(self.dut, env.mon)
        self.chain = ChainMonitor(self.dut, env.mon)
        await env.reset(boot_en=int(boot))
        await env.cycles(4)
        if program and not boot:
            await env.program(SHORT)

    async def put_store(self, store):
        for word in range(rm.FUSE_WORDS):
            await self.env.fuse_write(word, store.words[word])
            await self.env.fuse_refuse(word, store.refuse[word])

    async def get_store(self):
        return [await self.env.fuse_read(word) for word in range(rm.FUSE_WORDS)]

    async def refuse(self, word, mask):
        self.store.refuse[word] |= mask
        await self.env.fuse_refuse(word, self.store.refuse[word])

    async def inject(self, faults):
        await self.env.inject_all(faults)

    async def error(self):
        value = await self.env.read("ERROR")
        return value & 0xF, (value >> 8) & 0xFF

    # -------------------------------------------------------------------------
    # Commands with the model alongside
    # -------------------------------------------------------------------------
    async def fuse_load(self, timeout=RUN_TIMEOUT):
        self.chain.clear()
        self.fuse.clear()
        result = self.image.fuse_load(self.store)
        self.allowed = {}
        status = await self.env.fuse_load(timeout)
        return status, result

    async def run(self, group_mask, repairs=None, repair=True):
        """RUN with repair; ``repairs`` maps macro to (new rows, new I/Os).

        Repaired macros may end as REPAIRED or, after their clean retest, as
        NO_FAULT; every other macro of the run ends as NO_FAULT.
        """
        self.chain.clear()
        status = await self.env.run(group_mask, repair=repair, timeout=RUN_TIMEOUT)
        repairs = repairs or {}
        for group in range(rm.NUM_GROUPS):
            if (group_mask >> group) & 1:
                for macro in range(group * 8, group * 8 + 8):
                    self.image.macros[macro].outcome = rm.RES_NO_FAULT
                    self.allowed.pop(macro, None)
        for macro, (rows, ios) in repairs.items():
            self.image.apply(macro, rows=rows, ios=ios)
            self.allowed[macro] = DONE_OUTCOMES
        return status

    async def fuse_program(self):
        self.fuse.clear()
        expected = rm.fuse_program(self.image, self.store)
        await self.env.command(self.env.regs.CMD_FUSE_PROGRAM)
        status = await self.env.wait_idle(RUN_TIMEOUT)
        return status, expected

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    async def window_problems(self, macros=None, outcomes=None):
        """Window words against the model; ``outcomes`` maps macro to allowed codes."""
        problems = []
        outcomes = {**self.allowed, **(outcomes or {})}
        for macro in (range(rm.NUM_MACROS) if macros is None else macros):
            want = self.image.windows(macro)
            for word in range(8):
                got = await self.env.win_read(macro, word)
                allowed = outcomes.get(macro)
                if allowed is None:
                    if got != want[word]:
                        problems.append(f"macro {macro} word {word}: 0x{got:08x}, "
                                        f"expected 0x{want[word]:08x}")
                    continue
                status_mask = 0x7 << rm.WIN_STATUS_SHIFT
                outcome = (got >> rm.WIN_STATUS_SHIFT) & 0x7
                if (got & ~status_mask) != (want[word] & ~status_mask) or outcome not in allowed:
                    problems.append(f"macro {macro} word {word}: 0x{got:08x}, expected "
                                    f"0x{want[word] & ~status_mask:08x} with outcome in "
                                    f"{sorted(allowed)}")
        return problems

    async def register_problems(self, macros=None, image=None):
        """Shift and active repair registers against the model image."""
        image = image or self.image
        problems = []
        for macro in (range(rm.NUM_MACROS) if macros is None else macros):
            shift, active = await self.env.repair_state(macro)
            want = image.register(macro)
            if active != want:
                problems.append(f"macro {macro}: active register 0x{active:019x}, "
                                f"expected 0x{want:019x}")
            if shift != want:
                problems.append(f"macro {macro}: shift register 0x{shift:019x}, "
                                f"expected 0x{want:019x}")
        return problems

    def load_chain_problems(self, groups=range(rm.NUM_GROUPS), image=None):
        """Every group updated once since the last clear, carrying the image."""
        image = image or self.image
        problems = []
        for group in groups:
            entries = [u for u in self.chain.updates if u[1] == group]
            if len(entries) != 1:
                problems.append(f"group {group}: {len(entries)} chain updates, expected 1")
                continue
            problems += self.chain.check_update(entries[0], image.chain(group))
        return problems

    async def store_problems(self):
        got = await self.get_store()
        return [f"fuse word {w}: 0x{got[w]:08x}, expected 0x{self.store.words[w]:08x}"
                for w in range(rm.FUSE_WORDS) if got[w] != self.store.words[w]]

    def program_problems(self, expected):
        """Program requests, read-back order and protocol against the model.

        Every body request of an entry that verifies is read back before its
        kind request, and the kind request before the next entry starts.
        """
        segments = []
        problems = rm.check_program_requests(self.fuse.programs(), expected.entries, segments)
        program_at = [i for i, e in enumerate(self.fuse.events) if e[0] == "pg"]
        for index, ok, first, end in segments:
            if not ok or end <= first:
                continue
            for position in range(first, end):
                word = self.fuse.events[program_at[position]][1]
                until = (program_at[end - 1] if position < end - 1 else
                         program_at[end] if end < len(program_at) else len(self.fuse.events))
                reads = [e[1] for e in self.fuse.events[program_at[position] + 1:until]
                         if e[0] == "rd"]
                if word not in reads:
                    step = "kind" if position == end - 1 else "body"
                    problems.append(f"entry {index}: {step} request to word {word} not read "
                                    "back in time")
        problems += self.protocol_problems()
        return problems

    def protocol_problems(self):
        problems = list(self.fuse.errors) + list(self.chain.errors)
        try:
            count = int(self.dut.u_fuse.protocol_errors.value)
        except AttributeError:
            count = 0
        if count:
            problems.append(f"fuse model counted {count} port protocol errors")
        return problems


def report(problems, limit=20):
    assert not problems, f"{len(problems)} problems:\n  " + "\n  ".join(problems[:limit])

def part(name):
    """Register a test of one part; +repair_part=NAME runs only that part's tests."""
    chosen = cocotb.plusargs.get("repair_part")

    def decorate(function):
        if chosen is None or chosen == name:
            return cocotb.test()(function)
        return function

    return decorate



def store_with(entries, start=0):
    return rm.store_from_entries([rm.encode_entry(*e) if isinstance(e, tuple) else e
                                  for e in entries], start)


ROW, IO = rm.KIND_ROW, rm.KIND_IO
DONE_OUTCOMES = {rm.RES_REPAIRED, rm.RES_NO_FAULT}


# -----------------------------------------------------------------------------
# Boot
# -----------------------------------------------------------------------------
@part("boot")
async def test_boot_with_fused_repairs(dut):
    """Boot decodes fused repairs of both macro types, then MBIST uses the rest."""
    store = store_with([
        (ROW, 3, 10), (ROW, 3, 20), (ROW, 3, 30), (IO, 3, 5),
        (IO, 77, 0), (IO, 77, 1), (IO, 77, 2), (IO, 77, 3),
        (ROW, 130, 400), (IO, 130, 70),
        (ROW, 135, 511), (IO, 135, 71),
        (ROW, 64, 0),
    ])
    faults = {
        3: row_fault(10, (1, 2)) + row_fault(50, (7, 8)),
        64: row_fault(0, (4, 5)),
        77: [stuck(5, 2), stuck(100, 9)],
        130: row_fault(511, (3, 4)),
    }
    bench = Bench(dut)
    await bench.start(store=store, boot=True, faults=faults)
    env = bench.env
    start_cycle = env.mon.cycle

    # boot to the end
    for _ in range(BOOT_TIMEOUT // 256):
        if int(dut.bisr_done_o.value):
            break
        await ClockCycles(dut.clk_i, 256)
    assert int(dut.bisr_done_o.value) == 1, "bisr_done_o not raised"
    assert int(dut.bisr_pass_o.value) == 1, "bisr_pass_o low with every macro repairable"

    loaded = rm.RepairImage()
    load = loaded.fuse_load(store)
    assert load.first_bad is None
    bench.image = loaded.copy()
    bench.image.apply(3, rows=[50])
    bench.image.apply(77, rows=[100])
    bench.image.apply(130, rows=[511])
    for macro in range(rm.NUM_MACROS):
        if macro not in (3, 77, 130):
            bench.image.macros[macro].outcome = rm.RES_NO_FAULT

    problems = []

    # sessions: every group once with March C-, each repaired group retested
    # ahead of every group not yet prepared. The group prepared to follow the
    # repaired one back to back may run before the retest (interface 6.4).
    sessions = env.mon.sessions(since=start_cycle)
    order = [s.group for s in sessions]
    first_pass = [g for i, g in enumerate(order) if g not in order[:i]]
    if first_pass != list(range(rm.NUM_GROUPS)):
        problems.append(f"session order {order}: groups not in ascending order")
    for group in range(rm.NUM_GROUPS):
        runs = [i for i, g in enumerate(order) if g == group]
        wanted = 2 if group in (0, 9, 16) else 1
        if len(runs) != wanted:
            problems.append(f"group {group}: {len(runs)} sessions, expected {wanted}")
        elif wanted == 2 and not (runs[1] == runs[0] + 1 or
                                  (runs[1] == runs[0] + 2 and order[runs[0] + 1] == group + 1)):
            problems.append(f"group {group}: retest at position {runs[1]} of {order}")
    for session in sessions:
        words = 2048 if session.group == 16 else 1024
        if len(session.ops) != 10 * words or session.gaps or session.aborted:
            problems.append(f"group {session.group}: {len(session.ops)} operations, "
                            f"{len(session.gaps)} gaps, aborted {session.aborted}")

    # each chain carries the fuse image before its group's first session
    first_session = {}
    for session in sessions:
        first_session.setdefault(session.group, session.first_cycle)
    for group in range(rm.NUM_GROUPS):
        updates = [u for u in bench.chain.updates if u[1] == group]
        if not updates:
            problems.append(f"group {group}: no chain update")
            continue
        problems += bench.chain.check_update(updates[0], loaded.chain(group))
        problems += bench.chain.check_update(updates[-1], bench.image.chain(group))
        if group in first_session and updates[0][0] >= first_session[group]:
            problems.append(f"group {group}: tested before its chain was updated")

    # status, summary and image
    status = await env.status()
    regs = env.regs
    for name in ("BOOT_DONE", "PASS", "IMAGE_VALID", "DONE"):
        if not status & getattr(regs, f"STATUS_{name}"):
            problems.append(f"STATUS.{name} clear after boot (0x{status:08x})")
    if status & (regs.STATUS_BUSY | regs.STATUS_ERROR):
        problems.append(f"STATUS busy or error after boot (0x{status:08x})")
    summary = await env.read("SUMMARY")
    want_summary = regs.SUMMARY_FAULT | regs.SUMMARY_REPAIRED | (3 << regs.SUMMARY_RETESTS_SHIFT)
    if summary != want_summary:
        problems.append(f"SUMMARY 0x{summary:08x}, expected 0x{want_summary:08x}")
    irq = await env.read("IRQ_STATUS")
    if not irq & regs.IRQ_DONE or irq & regs.IRQ_IRREPARABLE:
        problems.append(f"IRQ_STATUS 0x{irq:08x} after boot")
    problems += await bench.window_problems(
        outcomes={3: DONE_OUTCOMES, 77: DONE_OUTCOMES, 130: DONE_OUTCOMES})
    problems += await bench.register_problems()
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# One row left, no I/Os
# -----------------------------------------------------------------------------
@part("main")
async def test_one_row_left(dut):
    """Three fused rows and four fused I/Os leave one row for new faults."""
    store = store_with([(ROW, 21, 1), (ROW, 21, 2), (ROW, 21, 3),
                        (IO, 21, 10), (IO, 21, 11), (IO, 21, 12), (IO, 21, 13)])
    bench = Bench(dut)
    await bench.start(store=store)
    env = bench.env
    regs = env.regs
    problems = []

    # a single new fault takes the last row
    await bench.fuse_load()
    await bench.inject({21: [stuck(77, 40)]})
    status = await bench.run(1 << 2, {21: ([77], [])})
    if not status & regs.STATUS_PASS:
        problems.append(f"single fault: STATUS 0x{status:08x} without PASS")
    problems += await bench.window_problems(range(16, 24))
    problems += await bench.register_problems(range(16, 24))

    # two new faults on different rows and I/Os are beyond one row
    await bench.fuse_load()
    await env.clear_macros()
    await bench.inject({21: [stuck(80, 41), stuck(90, 50)]})
    await env.write("IRQ_STATUS", 0x7)
    status = await bench.run(1 << 2)
    bench.image.macros[21].outcome = rm.RES_IRR_MUST
    if status & regs.STATUS_PASS:
        problems.append(f"two faults: STATUS 0x{status:08x} with PASS")
    summary = await env.read("SUMMARY")
    if not summary & regs.SUMMARY_IRREPARABLE or summary & regs.SUMMARY_REPAIRED \
            or (summary >> regs.SUMMARY_RETESTS_SHIFT) & 0xFF:
        problems.append(f"two faults: SUMMARY 0x{summary:08x}")
    irq = await env.read("IRQ_STATUS")
    if not irq & regs.IRQ_IRREPARABLE:
        problems.append(f"two faults: IRQ_STATUS 0x{irq:08x} without IRREPARABLE")
    problems += await bench.window_problems(range(16, 24))
    problems += await bench.register_problems(range(16, 24))
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Faulty spare row
# -----------------------------------------------------------------------------
@part("main")
async def test_faulty_spare_row(dut):
    """A faulty spare row is replaced by the next slot, and fusing keeps the order."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    regs = env.regs
    macro = 42
    group = macro // 8
    await bench.fuse_load()
    await bench.inject({macro: row_fault(33, (3, 7)) + row_fault(256, (1, 2))})
    status = await bench.run(1 << group, {macro: ([33, 33], [])})
    problems = []
    if not status & regs.STATUS_PASS:
        problems.append(f"STATUS 0x{status:08x} without PASS")
    summary = await env.read("SUMMARY")
    retests = (summary >> regs.SUMMARY_RETESTS_SHIFT) & 0xFF
    if retests != 2:
        problems.append(f"SUMMARY.RETESTS {retests}, expected 2 (SUMMARY 0x{summary:08x})")
    sessions = [s.group for s in env.mon.sessions()]
    if sessions[-3:] != [group] * 3:
        problems.append(f"sessions {sessions}, expected three of group {group}")
    problems += await bench.window_problems(range(group * 8, group * 8 + 8))
    problems += await bench.register_problems(range(group * 8, group * 8 + 8))

    # program, then reload in the same slot order
    status, expected = await bench.fuse_program()
    if status & regs.STATUS_ERROR:
        problems.append(f"FUSE_PROGRAM ended with STATUS 0x{status:08x}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    problems += await bench.window_problems([macro])
    await bench.fuse_load()
    code, _ = await bench.error()
    if code != rm.ERR_NONE:
        problems.append(f"reload: ERROR.CODE {code}")
    problems += await bench.window_problems(range(group * 8, group * 8 + 8))
    problems += await bench.register_problems(range(group * 8, group * 8 + 8))
    problems += bench.load_chain_problems()

    # the second spare is good, so a new run finds nothing
    status = await bench.run(1 << group)
    summary = await env.read("SUMMARY")
    if summary != 0 or not status & regs.STATUS_PASS:
        problems.append(f"rerun after reload: SUMMARY 0x{summary:08x}, STATUS 0x{status:08x}")
    problems += await bench.window_problems(range(group * 8, group * 8 + 8))
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Programming and reload
# -----------------------------------------------------------------------------
@part("main")
async def test_program_verify_reload(dut):
    """Entries are programmed and read back, and a reload after reset reproduces the image."""
    store = store_with([(ROW, 48, 200), (IO, 129, 1)])
    faults = {
        48: row_fault(5, (10, 11)),
        50: io_fault(100, (7, 9)),
        129: row_fault(300, (20, 21)),
        134: io_fault(60, (33, 400)),
    }
    bench = Bench(dut)
    await bench.start(store=store, faults=faults)
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    await bench.run((1 << 6) | (1 << 16), {48: ([5], []), 50: ([], [100]),
                                           129: ([300], []), 134: ([], [60])})
    macros = list(range(48, 56)) + list(range(128, 136))
    problems += await bench.window_problems(macros)

    status, expected = await bench.fuse_program()
    assert expected.error == rm.ERR_NONE
    if status & regs.STATUS_ERROR or not status & regs.STATUS_DONE:
        problems.append(f"FUSE_PROGRAM: STATUS 0x{status:08x}")
    code, _ = await bench.error()
    if code != rm.ERR_NONE:
        problems.append(f"FUSE_PROGRAM: ERROR.CODE {code}")
    if [e[0] for e in expected.entries] != [2, 3, 4, 5]:
        problems.append(f"model appended at {[e[0] for e in expected.entries]}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    problems += await bench.window_problems(macros)

    # core reset, then reload
    before = bench.image.copy()
    await env.core_reset()
    await env.cycles(4)
    status = await env.status()
    if status & regs.STATUS_IMAGE_VALID:
        problems.append(f"IMAGE_VALID set after core reset (0x{status:08x})")
    await env.program(SHORT)
    await bench.fuse_load()
    code, _ = await bench.error()
    if code != rm.ERR_NONE:
        problems.append(f"reload: ERROR.CODE {code}")
    for macro in range(rm.NUM_MACROS):
        a = [(s.en, s.addr, s.fused) for s in before.macros[macro].rows + before.macros[macro].ios]
        b = [(s.en, s.addr, s.fused) for s in
             bench.image.macros[macro].rows + bench.image.macros[macro].ios]
        if a != b:
            problems.append(f"model: reload of macro {macro} gives {b}, programmed {a}")
    problems += await bench.window_problems()
    problems += await bench.register_problems()
    problems += bench.load_chain_problems()
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Design review DR-3
# -----------------------------------------------------------------------------
@part("load")
async def test_dr3_reload_and_refusal(dut):
    """Two loads leave the same image; a run after a core reset without a load is refused."""
    store = store_with([(ROW, 40, 17), (ROW, 40, 99)])
    bench = Bench(dut)
    await bench.start(store=store, faults={40: row_fault(200, (5, 6))})
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    await bench.run(1 << 5, {40: ([200], [])})
    window = [await env.win_read(40, k) for k in range(4)]
    if window[2] & 0x1FF != 200 or not window[2] & rm.WIN_EN:
        problems.append(f"soft repair of row 200 not in slot 2: {[hex(w) for w in window]}")

    for attempt in range(2):
        status, _ = await bench.fuse_load()
        code, _ = await bench.error()
        if code != rm.ERR_NONE or status & regs.STATUS_ERROR:
            problems.append(f"load {attempt + 1}: ERROR.CODE {code}, STATUS 0x{status:08x}")
        problems += await bench.window_problems()
        problems += bench.load_chain_problems()
    problems += await bench.register_problems()

    # core reset without a load
    await env.core_reset()
    await env.cycles(4)
    status = await env.status()
    if status & regs.STATUS_IMAGE_VALID:
        problems.append(f"IMAGE_VALID set after core reset (0x{status:08x})")
    bench.chain.clear()
    bench.fuse.clear()
    sessions_before = len(env.mon.sessions())
    for code_name in ("CMD_RUN", "CMD_FUSE_PROGRAM"):
        await env.write("IRQ_STATUS", 0x7)
        err = await env.apb_write(regs.CMD_OFFSET, getattr(regs, code_name))
        if err != 1:
            problems.append(f"{code_name} without a valid image: PSLVERR {err}")
        await env.cycles(50)
        code, _ = await bench.error()
        status = await env.status()
        irq = await env.read("IRQ_STATUS")
        if code != rm.ERR_IMAGE_VALID:
            problems.append(f"{code_name}: ERROR.CODE {code}, expected {rm.ERR_IMAGE_VALID}")
        if not status & regs.STATUS_ERROR or status & regs.STATUS_BUSY:
            problems.append(f"{code_name}: STATUS 0x{status:08x}")
        if not irq & regs.IRQ_ERROR:
            problems.append(f"{code_name}: IRQ_STATUS 0x{irq:08x} without ERROR")
    await env.cycles(200)
    if len(env.mon.sessions()) != sessions_before:
        problems.append("a session started without a valid image")
    if bench.chain.shift_cycles:
        problems.append(f"chains shifted without a valid image ({len(bench.chain.shift_cycles)} "
                        "cycles)")
    if bench.fuse.programs():
        problems.append(f"fuse programmed without a valid image: {bench.fuse.programs()}")
    problems += await bench.register_problems(image=bench.image)
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Design review DR-4
# -----------------------------------------------------------------------------
@part("fuse")
async def test_dr4_refused_bits(dut):
    """Two bits of an entry refuse to blow: the entry is voided and the slot retried."""
    bench = Bench(dut)
    await bench.start(faults={6: row_fault(37, (11, 12))})
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    await bench.run(1 << 0, {6: ([37], [])})
    await bench.refuse(0, (1 << 3) | (1 << 4))

    status, expected = await bench.fuse_program()
    assert [(e[0], e[4]) for e in expected.entries] == [(0, False), (1, True)]
    code, _ = await bench.error()
    if code != rm.ERR_NONE or status & regs.STATUS_ERROR:
        problems.append(f"retried entry: ERROR.CODE {code}, STATUS 0x{status:08x}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    window = await env.win_read(6, 0)
    if not window & rm.WIN_FUSED:
        problems.append(f"macro 6 row slot 0 not fused after the retry: 0x{window:08x}")

    status, load = await bench.fuse_load()
    code, entry = await bench.error()
    if (code, entry) != (rm.ERR_FUSE_ENTRY, 0):
        problems.append(f"load: ERROR 0x{code:x} entry {entry}, expected code 3 entry 0")
    if not status & regs.STATUS_ERROR:
        problems.append(f"load: STATUS 0x{status:08x} without ERROR")
    problems += await bench.window_problems()
    problems += await bench.register_problems()
    problems += bench.load_chain_problems()
    problems += bench.protocol_problems()
    report(problems)


@part("fuse")
async def test_dr4_reset_between_words(dut):
    """A core reset between the requests of a straddling entry leaves a bad entry."""
    store = store_with([(ROW, 9, 1)])
    bench = Bench(dut)
    await bench.start(store=store, faults={6: row_fault(37, (11, 12))})
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    await bench.run(1 << 0, {6: ([37], [])})
    active_before = [(await env.repair_state(m))[1] for m in range(8)]
    assert rm.straddles(1)

    # stop after the first program request of entry 1
    value = rm.encode_entry(ROW, 6, 37)
    bench.fuse.clear()
    updates_before = len(bench.chain.updates)
    await env.command(regs.CMD_FUSE_PROGRAM)
    for _ in range(20_000):
        await FallingEdge(dut.clk_i)
        if bench.fuse.programs():
            break
    programs = bench.fuse.programs()
    assert programs, "no program request within 20,000 cycles"
    await env.core_reset()
    await env.cycles(4)

    word, data = programs[0]
    body = rm.entry_word_masks(1, value & ~rm.KIND_MASK)
    if word not in body or data & ~body[word]:
        problems.append(f"first request word {word} data 0x{data:08x} is not body bits of "
                        f"entry 1 (expected words {sorted(body)})")
    else:
        bench.store.program(word, data)
    problems += await bench.store_problems()
    verdict, reason = rm.check_entry(bench.store.get_entry(1))
    if verdict != "bad":
        problems.append(f"entry 1 after the cut reads {verdict}")

    status = await env.status()
    if status & (regs.STATUS_BUSY | regs.STATUS_IMAGE_VALID | regs.STATUS_ERROR | regs.STATUS_DONE):
        problems.append(f"STATUS 0x{status:08x} after a reset in mid-programming")
    if len(bench.chain.updates) != updates_before:
        problems.append("chain updated during programming or reset")
    active_after = [(await env.repair_state(m))[1] for m in range(8)]
    if active_after != active_before:
        problems.append("active repairs of group 0 changed across the reset")

    # reload skips entry 1, then the slot is rebuilt and fused behind it
    await env.program(SHORT)
    status, load = await bench.fuse_load()
    code, entry = await bench.error()
    if (code, entry) != (rm.ERR_FUSE_ENTRY, 1):
        problems.append(f"reload: ERROR code {code} entry {entry}, expected code 3 entry 1")
    problems += await bench.window_problems()
    problems += await bench.register_problems()
    await bench.run(1 << 0, {6: ([37], [])})
    status, expected = await bench.fuse_program()
    if [e[0] for e in expected.entries] != [2]:
        problems.append(f"model appended at {[e[0] for e in expected.entries]}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    status, load = await bench.fuse_load()
    code, entry = await bench.error()
    if (code, entry) != (rm.ERR_FUSE_ENTRY, 1):
        problems.append(f"final load: ERROR code {code} entry {entry}, expected code 3 entry 1")
    if bench.image.macros[6].rows[0] != rm.Slot(True, 37, True):
        problems.append("model did not rebuild macro 6 row 37")
    problems += await bench.window_problems()
    problems += await bench.register_problems()
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Unprogrammable word
# -----------------------------------------------------------------------------
@part("fuse")
async def test_unprogrammable_word(dut):
    """A dead fuse word voids the entries on it, and later entries still load."""
    store = store_with([(ROW, 10, 1), (ROW, 11, 2), (ROW, 12, 3)])
    store.refuse[1] = 0xFFFFFFFF
    faults = {2: row_fault(40, (1, 2)), 4: row_fault(41, (1, 2)), 5: io_fault(7, (3, 5))}
    bench = Bench(dut)
    await bench.start(store=store, faults=faults)
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    await bench.run(1 << 0, {2: ([40], []), 4: ([41], []), 5: ([], [7])})
    status, expected = await bench.fuse_program()
    assert expected.error == rm.ERR_NONE
    assert [(e[0], e[4]) for e in expected.entries] == [(3, False), (4, True), (5, True),
                                                         (6, True)]
    code, _ = await bench.error()
    if code != rm.ERR_NONE:
        problems.append(f"program across the dead word: ERROR.CODE {code}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    status, load = await bench.fuse_load()
    code, entry = await bench.error()
    if (code, entry) != (rm.ERR_FUSE_ENTRY, 3):
        problems.append(f"load: ERROR code {code} entry {entry}, expected code 3 entry 3")
    problems += await bench.window_problems()
    problems += await bench.register_problems()

    # two entries in a row on the dead word stop programming
    store = store_with([(ROW, 10, 1)])
    store.refuse[1] = 0xFFFFFFFF
    bench.store = store
    await bench.put_store(store)
    await env.clear_macros()
    await bench.inject({2: row_fault(40, (1, 2)), 4: row_fault(41, (1, 2))})
    await bench.fuse_load()
    await bench.run(1 << 0, {2: ([40], []), 4: ([41], [])})
    await env.write("IRQ_STATUS", 0x7)
    status, expected = await bench.fuse_program()
    assert expected.error == rm.ERR_FUSE_VERIFY
    code, _ = await bench.error()
    if code != rm.ERR_FUSE_VERIFY or not status & regs.STATUS_ERROR:
        problems.append(f"second mismatch: ERROR.CODE {code}, STATUS 0x{status:08x}")
    irq = await env.read("IRQ_STATUS")
    if not irq & regs.IRQ_ERROR:
        problems.append(f"second mismatch: IRQ_STATUS 0x{irq:08x}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    problems += await bench.window_problems(range(8))
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Full store
# -----------------------------------------------------------------------------
@part("load")
async def test_fuse_full(dut):
    """The last entry is used, and the next slot stops programming with FUSE_FULL."""
    entries = []
    for j in range(rm.NUM_ENTRIES - 1):
        macro = 16 + j % 120
        if j < 120:
            entries.append((ROW, macro, j % 200))
        else:
            entries.append((IO, macro, j % 72))
    store = store_with(entries)
    bench = Bench(dut)
    await bench.start(store=store, faults={1: row_fault(5, (1, 2)), 2: row_fault(6, (1, 2))})
    env = bench.env
    regs = env.regs
    problems = []
    status, load = await bench.fuse_load()
    assert load.first_bad is None
    code, _ = await bench.error()
    if code != rm.ERR_NONE:
        problems.append(f"load of 203 good entries: ERROR.CODE {code}")
    await bench.run(1 << 0, {1: ([5], []), 2: ([6], [])})
    status, expected = await bench.fuse_program()
    assert expected.error == rm.ERR_FUSE_FULL
    code, _ = await bench.error()
    if code != rm.ERR_FUSE_FULL or not status & regs.STATUS_ERROR:
        problems.append(f"full store: ERROR.CODE {code}, STATUS 0x{status:08x}")
    problems += bench.program_problems(expected)
    problems += await bench.store_problems()
    problems += await bench.window_problems(range(8))
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Bad entries
# -----------------------------------------------------------------------------
def bad_entry_list():
    wrong_parity = rm.encode_entry(ROW, 103, 8) ^ (1 << 19)
    kind0 = rm.encode_entry(rm.KIND_EMPTY, 102, 7)
    return [
        (ROW, 100, 5),
        (rm.KIND_INVALID, 101, 6),
        kind0,
        wrong_parity,
        (ROW, 136, 9),
        (IO, 255, 3),
        (ROW, 104, 256),
        (IO, 105, 144),
        (IO, 132, 72),
        0,
        (ROW, 106, 1), (ROW, 106, 2), (ROW, 106, 3), (ROW, 106, 4), (ROW, 106, 5),
        (IO, 107, 1), (IO, 107, 2), (IO, 107, 3), (IO, 107, 4), (IO, 107, 5),
        (ROW, 133, 511), (IO, 133, 71), (ROW, 104, 255), (IO, 105, 143),
        (ROW, 8, 9),
    ]


@part("error")
async def test_bad_entries(dut):
    """Every kind of bad entry is skipped and the first one's index reported."""
    entries = bad_entry_list()
    store = store_with(entries)
    bench = Bench(dut)
    await bench.start(store=store)
    env = bench.env
    regs = env.regs
    problems = []
    expected_bad = [1, 2, 3, 4, 5, 6, 7, 8, 14, 19]
    for first in (1, 4, 14):
        status, load = await bench.fuse_load()
        model_bad = [j for j, _ in load.bad]
        assert model_bad == [j for j in expected_bad if j >= first], model_bad
        code, entry = await bench.error()
        if (code, entry) != (rm.ERR_FUSE_ENTRY, first):
            problems.append(f"load with first bad {first}: ERROR code {code} entry {entry}")
        if not status & regs.STATUS_ERROR or not status & regs.STATUS_IMAGE_VALID:
            problems.append(f"load with first bad {first}: STATUS 0x{status:08x}")
        problems += await bench.window_problems()
        problems += bench.load_chain_problems()
        # blank the bad entries before the next first one
        next_first = {1: 4, 4: 14}.get(first)
        if next_first is None:
            break
        for j in expected_bad:
            if first <= j < next_first:
                bench.store.put_entry(j, 0)
        await bench.put_store(bench.store)
    problems += await bench.register_problems()
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Chain return mismatch
# -----------------------------------------------------------------------------
@part("load")
async def test_chain_mismatch(dut):
    """A broken chain return ends the update with CHAIN and no strobe for that group."""
    store = store_with([(ROW, 3, 11), (ROW, 20, 12)])
    bench = Bench(dut)
    await bench.start(store=store)
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    first_image = bench.image.copy()
    problems += await bench.register_problems()

    bench.store.put_entry(2, rm.encode_entry(ROW, 20, 99))
    bench.store.put_entry(3, rm.encode_entry(ROW, 3, 98))
    await bench.put_store(bench.store)
    await FallingEdge(dut.clk_i)
    dut.chain_flip_i.value = 1 << 2
    await env.write("IRQ_STATUS", 0x7)
    status, _ = await bench.fuse_load()
    code, _ = await bench.error()
    if code != rm.ERR_CHAIN or not status & regs.STATUS_ERROR:
        problems.append(f"broken chain: ERROR.CODE {code}, STATUS 0x{status:08x}")
    irq = await env.read("IRQ_STATUS")
    if not irq & regs.IRQ_ERROR:
        problems.append(f"broken chain: IRQ_STATUS 0x{irq:08x}")
    if any(u[1] == 2 for u in bench.chain.updates):
        problems.append("group 2 got an update strobe with a broken chain")
    # groups after the broken one may or may not be updated; each must be whole
    updated = {u[1] for u in bench.chain.updates}
    for group in (0, 1):
        if group not in updated:
            problems.append(f"group {group} not updated before the broken group")
    for macro in range(rm.NUM_MACROS):
        _, active = await env.repair_state(macro)
        fresh = macro // 8 in updated
        want = bench.image.register(macro) if fresh else first_image.register(macro)
        if active != want:
            problems.append(f"macro {macro}: active 0x{active:019x}, expected 0x{want:019x}")
    problems += bench.load_chain_problems(sorted(updated))
    if len(updated) < rm.NUM_GROUPS - 1:
        dut._log.info("chain error stopped the load after %d updated groups", len(updated))
    await FallingEdge(dut.clk_i)
    dut.chain_flip_i.value = 0
    problems += bench.protocol_problems()
    report(problems)


# -----------------------------------------------------------------------------
# Core reset in mid-shift
# -----------------------------------------------------------------------------
@part("error")
async def test_reset_mid_chain_shift(dut):
    """A core reset in mid-shift leaves every active repair as it was."""
    store = store_with([(ROW, g * 8 + 1, g + 1) for g in range(rm.NUM_GROUPS)])
    bench = Bench(dut)
    await bench.start(store=store)
    env = bench.env
    regs = env.regs
    problems = []
    await bench.fuse_load()
    old = bench.image.copy()
    problems += await bench.register_problems()

    # new entries for every group, then cut the load in group 3's second pass
    for g in range(rm.NUM_GROUPS):
        bench.store.put_entry(rm.NUM_GROUPS + g, rm.encode_entry(IO, g * 8 + 2, g + 3))
    await bench.put_store(bench.store)
    new = rm.RepairImage()
    new.fuse_load(bench.store)
    bench.chain.clear()
    await env.command(regs.CMD_FUSE_LOAD)
    cut = False
    for _ in range(200_000):
        await FallingEdge(dut.clk_i)
        if len(bench.chain.bits_in[3]) >= rm.CHAIN_W + 100:
            cut = True
            break
    assert cut, "group 3 chain never reached its second pass"
    updated = {u[1] for u in bench.chain.updates}
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # an access in the first cycle after the reset ends
    data, err = await env.apb_read(regs.ID_OFFSET)
    if err != 0 or data != regs.ID_VALUE:
        problems.append(f"first access after reset: ID 0x{data or 0:08x}, PSLVERR {err}")
    await env.cycles(100)
    if any(u[1] not in updated for u in bench.chain.updates):
        problems.append("a group was updated after the cut")
    if 3 in updated:
        problems.append("group 3 was updated before the cut")
    for macro in range(rm.NUM_MACROS):
        _, active = await env.repair_state(macro)
        want = new.register(macro) if macro // 8 in updated else old.register(macro)
        if active != want:
            problems.append(f"macro {macro}: active 0x{active:019x}, expected 0x{want:019x}")
    status = await env.status()
    if status & 0x7F:
        problems.append(f"STATUS 0x{status:08x} after a core reset in mid-shift")
    code, _ = await bench.error()
    irq = await env.read("IRQ_STATUS")
    if code or irq:
        problems.append(f"ERROR.CODE {code}, IRQ_STATUS 0x{irq:08x} after the reset")

    # a fresh load completes the new image
    status, _ = await bench.fuse_load()
    problems += await bench.register_problems()
    problems += bench.load_chain_problems()
    problems += bench.protocol_problems()
    report(problems)

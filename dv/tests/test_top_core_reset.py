# =============================================================================
# test_top_core_reset.py
# Core resets off the clock grid against the edge monitor
# =============================================================================
"""Core resets whose ``rst_ni`` falls at a random sub-cycle offset in or just
before the update strobe of a fuse load, a preparation and a merge, during
fuse programming, and during a session with the collars holding the
functional port.

The harness's edge monitors (``bgw_edge_monitor``) count every change of a
controller output or a collar output that faces logic outside the core reset
and is not taken at a rising edge of ``clk_i``. Every case also reads ``ID``
with its setup phase in the first cycle after the reset ends, and a strobe
case checks that the eight macros of the group hold wholly the old or wholly
the new image, the one that interface specification section 3.2 gives for
the cycle in which the pin fell.

Offsets are drawn from ``COCOTB_RANDOM_SEED`` and logged with each case.
"""

import os
import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge, Timer

from model import repair_model as rm
from model.march_model import FAULT_STUCK1, Fault, parse_program
from slice_env import CLK_PERIOD_PS, SliceEnv

SHORT = parse_program("""
    up col w0
    up col r0 w1
    up col r1
""")

LOW_EDGES = 4
RELEASE_PS = 100
CHAIN_SHIFTS = 2 * rm.CHAIN_W
TIMEOUT = 200_000
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Cycles before the strobe cycle in which rst_ni falls, and whether the
# macros then end with the new image: the strobe is given whole when its
# cycle ends at the reset's edge or earlier.
STROBE_PLACEMENTS = (0, 1, 2, 0)
TAKES_NEW = {0: True, 1: True, 2: False}


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def rng_of(salt):
    return random.Random(SEED * 6151 + salt)


def sub_cycle(rng):
    """An offset after a rising edge, in ps, never on either clock edge."""
    half = CLK_PERIOD_PS // 2
    offset = half
    while offset == half:
        offset = rng.randint(1, CLK_PERIOD_PS - 1)
    return offset


def group_macros(group):
    return range(group * rm.NUM_SLOTS, (group + 1) * rm.NUM_SLOTS)


def row_entries(rng, group):
    """One row entry for every macro of the group, at random rows."""
    return [rm.encode_entry(rm.KIND_ROW, macro, rng.randrange(rm.macro_rows(macro)))
            for macro in group_macros(group)]


class StrobeWatch:
    """Shift cycles and update strobe of one group's chain, timed in ps."""

    def __init__(self, dut, group):
        self.dut = dut
        self.group = group
        self.shift_end = Event()
        self.strobe = Event()
        self.shift_end_ps = None
        self.strobe_ps = None
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.dut
        shifted = 0
        rise = None
        while True:
            await First(dut.rep_shift_o.value_change, dut.rep_update_o.value_change)
            now = get_sim_time("ps")
            shift = (int(dut.rep_shift_o.value) >> self.group) & 1
            if shift and rise is None:
                rise = now
            elif not shift and rise is not None:
                shifted += round((now - rise) / CLK_PERIOD_PS)
                rise = None
                if shifted >= CHAIN_SHIFTS and self.shift_end_ps is None:
                    self.shift_end_ps = now
                    self.shift_end.set()
            if (int(dut.rep_update_o.value) >> self.group) & 1 and self.strobe_ps is None:
                self.strobe_ps = now
                self.strobe.set()


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.env = SliceEnv(dut)
        self.strobe_distance = None
        self.problems = []

    async def start(self):
        env = self.env
        await env.start()
        await env.clear_macros()
        await env.fuse_clear()
        await env.reset()
        await env.cycles(4)

    def fail(self, label, what):
        self.problems.append(f"{label}: {what}")

    def report(self, limit=30):
        assert not self.problems, (f"{len(self.problems)} problems:\n  "
                                   + "\n  ".join(self.problems[:limit]))

    # -------------------------------------------------------------------------
    # Store, image and macros
    # -------------------------------------------------------------------------
    async def put_entries(self, entries):
        """Entries from index 0 on, written over the words they touch."""
        store = rm.store_from_entries(entries)
        top = (len(entries) * rm.ENTRY_W + rm.FUSE_WORD_W - 1) // rm.FUSE_WORD_W
        for word in range(top):
            await self.env.fuse_write(word, store.words[word])
        return store

    async def actives(self, group):
        return [(await self.env.repair_state(macro))[1] for macro in group_macros(group)]

    def check_image(self, label, group, seen, old_regs, new_regs, want_new):
        """Every macro of the group on one image, the one expected."""
        if old_regs == new_regs:
            self.fail(label, "old and new images are equal, so the case checks nothing")
            return
        if seen == new_regs:
            outcome = "new"
        elif seen == old_regs:
            outcome = "old"
        else:
            mixed = ["new" if s == n else "old" if s == o else "neither"
                     for s, o, n in zip(seen, old_regs, new_regs)]
            self.fail(label, f"macros of group {group} mixed: {mixed}")
            return
        if (outcome == "new") != want_new:
            self.fail(label, f"macros kept the {outcome} image, expected the "
                      f"{'new' if want_new else 'old'} one")
        self.dut._log.info(f"{label}: {outcome} image")

    async def cut_load(self, group, label):
        """FUSE_LOAD ended by a broken chain return just after ``group``'s update."""
        dut = self.dut
        env = self.env
        stop = group + 1
        await FallingEdge(dut.clk_i)
        dut.chain_flip_i.value = 1 << stop
        status = await env.fuse_load(TIMEOUT)
        await FallingEdge(dut.clk_i)
        dut.chain_flip_i.value = 0
        if not status & env.regs.STATUS_IMAGE_VALID:
            self.fail(label, f"image not valid after the load, STATUS 0x{status:08x}")
        return status

    # -------------------------------------------------------------------------
    # Reset and the first access after it
    # -------------------------------------------------------------------------
    async def reset_at(self, label, offset_ps):
        """rst_ni falls ``offset_ps`` after the edge just passed, for LOW_EDGES edges.

        Then ID is read with its setup phase in the first cycle after the
        reset ends, at the second rising edge after the pin rises.
        """
        dut = self.dut
        env = self.env
        regs = env.regs
        edges_before = int(dut.edge_errors_o.value)
        funcs_before = int(dut.func_errors_o.value)
        await Timer(offset_ps, unit="ps")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, LOW_EDGES)
        await Timer(RELEASE_PS, unit="ps")
        dut.rst_ni.value = 1

        # reset ends at the second edge, setup phase in the cycle after it
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        if str(dut.apb_pready.value) != "0":
            self.fail(label, f"pready_o {dut.apb_pready.value} at the end of the reset")
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = regs.ID_OFFSET
        dut.apb_pstrb.value = 0
        await FallingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        wait_state = str(dut.apb_pready.value)
        await FallingEdge(dut.clk_i)
        ready = str(dut.apb_pready.value)
        err = str(dut.apb_pslverr.value)
        data = dut.apb_prdata.value
        data = data.to_unsigned() if data.is_resolvable else None
        await FallingEdge(dut.clk_i)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        if wait_state != "0" or ready != "1" or err != "0" or data != regs.ID_VALUE:
            self.fail(label, f"first access: pready {wait_state} then {ready}, PSLVERR {err}, "
                      f"ID {data if data is None else hex(data)}")

        status = await env.status()
        if status & (regs.STATUS_BUSY | regs.STATUS_IMAGE_VALID | regs.STATUS_ERROR):
            self.fail(label, f"STATUS 0x{status:08x} after the reset")
        hold = dut.func_hold_o.value
        if not hold.is_resolvable or hold.to_unsigned():
            self.fail(label, f"func_hold_o {hold} after the reset")
        await FallingEdge(dut.clk_i)
        edges = int(dut.edge_errors_o.value) - edges_before
        if edges:
            self.fail(label, f"{edges} output changes between clk_i edges")
        funcs = int(dut.func_errors_o.value) - funcs_before
        if funcs:
            self.fail(label, f"{funcs} functional traffic errors")
        protocol = int(dut.u_fuse.protocol_errors.value)
        if protocol:
            self.fail(label, f"fuse model counted {protocol} port protocol errors")

    async def reset_near_strobe(self, label, watch, cycles_before, offset_ps):
        """Pin falls ``cycles_before`` cycles ahead of the strobe cycle of ``watch``.

        The first case of a test measures the strobe's distance from the
        chain's last shift, which places the later ones.
        """
        dut = self.dut
        if self.strobe_distance is None:
            if cycles_before:
                raise ValueError("the first case must measure the strobe distance")
            await watch.strobe.wait()
            self.strobe_distance = round((watch.strobe_ps - watch.shift_end_ps)
                                         / CLK_PERIOD_PS)
            dut._log.info(f"update strobe {self.strobe_distance} edges after the last shift")
        else:
            await watch.shift_end.wait()
            edges = self.strobe_distance - cycles_before
            if edges > 0:
                await ClockCycles(dut.clk_i, edges)
        anchor = get_sim_time("ps")
        await self.reset_at(label, offset_ps)
        watch.stop()

        # the strobe rises at its own edge when that edge comes before the reset's
        if cycles_before < 2:
            strobe = anchor + cycles_before * CLK_PERIOD_PS
            if watch.strobe_ps != strobe:
                self.fail(label, f"strobe rose at {watch.strobe_ps} ps, expected {strobe} ps")


# -----------------------------------------------------------------------------
# Strobe of a fuse load
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_in_load_strobe(dut):
    """Core reset at a random offset in or before the update strobe of a fuse load."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = rng_of(1)
    for index, before in enumerate(STROBE_PLACEMENTS):
        group = rng.randrange(2)
        offset = sub_cycle(rng)
        label = f"load case {index}, group {group}, {before} cycles before, +{offset} ps"
        old = await bench.actives(group)
        store = await bench.put_entries(row_entries(rng, group))
        new = rm.RepairImage()
        new.fuse_load(store)
        new = [new.register(m) for m in group_macros(group)]

        watch = StrobeWatch(dut, group)
        await env.command(env.regs.CMD_FUSE_LOAD)
        await bench.reset_near_strobe(label, watch, before, offset)
        bench.check_image(label, group, await bench.actives(group), old, new, TAKES_NEW[before])
    bench.report()


# -----------------------------------------------------------------------------
# Strobe of a preparation
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_in_prepare_strobe(dut):
    """Core reset at a random offset in or before the update strobe of a preparation."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = rng_of(2)
    for index, before in enumerate(STROBE_PLACEMENTS):
        group = rng.randrange(2)
        offset = sub_cycle(rng)
        label = f"prepare case {index}, group {group}, {before} cycles before, +{offset} ps"

        # image A on the macros, then image B loaded with the group's chain broken
        store = await bench.put_entries(row_entries(rng, group))
        old = rm.RepairImage()
        old.fuse_load(store)
        old = [old.register(m) for m in group_macros(group)]
        await bench.cut_load(group, label)
        store = await bench.put_entries(row_entries(rng, group))
        new = rm.RepairImage()
        new.fuse_load(store)
        new = [new.register(m) for m in group_macros(group)]
        await FallingEdge(dut.clk_i)
        dut.chain_flip_i.value = 1 << group
        await env.fuse_load(TIMEOUT)
        await FallingEdge(dut.clk_i)
        dut.chain_flip_i.value = 0
        seen = await bench.actives(group)
        if seen != old:
            bench.fail(label, "image A not on the macros before the preparation")

        # the run's preparation shifts and updates the out-of-step chain
        watch = StrobeWatch(dut, group)
        await env.run(1 << group, wait=False)
        await bench.reset_near_strobe(label, watch, before, offset)
        bench.check_image(label, group, await bench.actives(group), old, new, TAKES_NEW[before])
    bench.report()


# -----------------------------------------------------------------------------
# Strobe of a merge
# -----------------------------------------------------------------------------
def row_fault(row):
    """Two failing I/Os of one word, whose only minimum repair is the row."""
    return [Fault(FAULT_STUCK1, row, 4 * io) for io in (1, 2)]


@cocotb.test()
async def reset_in_merge_strobe(dut):
    """Core reset at a random offset in or before the update strobe of a merge."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = rng_of(3)
    for index, before in enumerate(STROBE_PLACEMENTS):
        group = rng.randrange(2)
        macro = group * rm.NUM_SLOTS + rng.randrange(rm.NUM_SLOTS)
        row = rng.randrange(rm.macro_rows(macro))
        offset = sub_cycle(rng)
        label = (f"merge case {index}, macro {macro} row {row}, {before} cycles before, "
                 f"+{offset} ps")
        await env.clear_macros()
        await env.load_faults(macro, row_fault(row))

        store = await bench.put_entries([0] * rm.NUM_SLOTS)
        image = rm.RepairImage()
        image.fuse_load(store)
        old = [image.register(m) for m in group_macros(group)]
        image.apply(macro, rows=[row])
        new = [image.register(m) for m in group_macros(group)]
        await bench.cut_load(group, label)
        await env.program(SHORT)

        watch = StrobeWatch(dut, group)
        await env.run(1 << group, repair=True, wait=False)
        await bench.reset_near_strobe(label, watch, before, offset)
        bench.check_image(label, group, await bench.actives(group), old, new, TAKES_NEW[before])
    bench.report()


# -----------------------------------------------------------------------------
# Fuse programming
# -----------------------------------------------------------------------------
class ProgramWatch:
    """Address and data of every program request at its acknowledge."""

    def __init__(self, dut):
        self.dut = dut
        self.acked = []
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.fuse_pg_ack_o)
            self.acked.append((int(dut.fuse_pg_addr_o.value), int(dut.fuse_pg_data_o.value)))


@cocotb.test()
async def reset_in_fuse_program(dut):
    """Core reset at a random offset in a fuse program request."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = rng_of(4)
    for index in range(3):
        group = rng.randrange(2)
        macro = group * rm.NUM_SLOTS + rng.randrange(rm.NUM_SLOTS)
        row = rng.randrange(rm.macro_rows(macro))
        request = rng.randrange(2)
        delay = rng.randrange(5)
        offset = sub_cycle(rng)
        label = (f"program case {index}, macro {macro} row {row}, request {request} "
                 f"+{delay} cycles +{offset} ps")
        await env.clear_macros()
        await env.load_faults(macro, row_fault(row))
        await bench.put_entries([0] * 16)
        await bench.cut_load(group, label)
        await env.program(SHORT)
        await env.run(1 << group, repair=True, wait=True, timeout=TIMEOUT)
        before = [await env.fuse_read(word) for word in range(rm.FUSE_WORDS)]

        watch = ProgramWatch(dut)
        await env.command(env.regs.CMD_FUSE_PROGRAM)
        for _ in range(request):
            await RisingEdge(dut.fuse_pg_req_o)
            await FallingEdge(dut.fuse_pg_req_o)
        await RisingEdge(dut.fuse_pg_req_o)
        if delay:
            await ClockCycles(dut.clk_i, delay)
        await bench.reset_at(label, offset)
        watch.stop()

        want = list(before)
        for word, data in watch.acked:
            want[word] |= data
        after = [await env.fuse_read(word) for word in range(rm.FUSE_WORDS)]
        for word in range(rm.FUSE_WORDS):
            if after[word] != want[word]:
                bench.fail(label, f"fuse word {word}: 0x{after[word]:08x}, expected "
                           f"0x{want[word]:08x} from the acknowledged requests")
        dut._log.info(f"{label}: {len(watch.acked)} requests acknowledged before the reset")
    bench.report()


# -----------------------------------------------------------------------------
# Functional traffic under hold
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_under_functional_hold(dut):
    """Core reset at a random offset in a session whose collars hold the functional port."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    assert int(dut.func_traffic_o.value), "run with +func_traffic=1"
    rng = rng_of(5)
    for index in range(3):
        group = rng.randrange(2)
        delay = rng.randrange(400)
        offset = sub_cycle(rng)
        label = f"traffic case {index}, group {group}, {delay} cycles into hold, +{offset} ps"
        await bench.cut_load(group, label)
        await env.run(1 << group, wait=False)
        first = group * rm.NUM_SLOTS
        for _ in range(TIMEOUT):
            await RisingEdge(dut.clk_i)
            if (dut.func_hold_o.value.to_unsigned() >> first) & 0xFF == 0xFF:
                break
        else:
            bench.fail(label, "collars never took the functional port")
            continue
        await ClockCycles(dut.clk_i, delay + 1)
        if (dut.func_hold_o.value.to_unsigned() >> first) & 0xFF != 0xFF:
            bench.fail(label, "hold ended before the reset")
        await bench.reset_at(label, offset)

        checked = int(dut.func_reads_checked_o.value)
        await env.cycles(300)
        after = int(dut.func_reads_checked_o.value)
        if after <= checked:
            bench.fail(label, "no functional read checked after the reset")
        dut._log.info(f"{label}: {after - checked} functional reads checked in 300 cycles "
                      "after the reset")
    bench.report()

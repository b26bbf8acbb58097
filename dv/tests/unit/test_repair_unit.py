# =============================================================================
# test_repair_unit.py
# Directed repair unit cases against the repair model
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from model.repair_model import (
    CHAIN_W, ENTRY_MASK, KIND_EMPTY, ERR_CHAIN, ERR_FUSE_ENTRY, ERR_FUSE_FULL,
    ERR_FUSE_VERIFY, ERR_IMAGE_VALID, ERR_NONE, FUSE_WORDS, KIND_INVALID,
    KIND_IO, KIND_ROW, NUM_ENTRIES, NUM_GROUPS, NUM_MACROS, NUM_SLOTS,
    RES_ABORTED, RES_IRR_MUST, RES_NO_FAULT, RES_REPAIRED, FuseStore,
    RepairImage, check_program_requests, encode_entry, entry_word_masks,
    fuse_program, kind_word, store_from_entries, straddles,
)

CLK_NS = 10

# Command codes of the shared package
CMD_LOAD = 0
CMD_PREPARE = 1
CMD_MERGE = 2
CMD_PROGRAM = 3
CMD_ABORT = 4

# Window acknowledge bound of the unit interfaces
WIN_LIMIT = 14

# -----------------------------------------------------------------------------
# Packed field layout of the shared package
# -----------------------------------------------------------------------------
SPARES_W = 14
RESULT_W = 88


def decode_status(value):
    return {
        "any_fault": value & 1,
        "irreparable": (value >> 1) & 1,
        "new_spares": (value >> 2) & 1,
        "entry": (value >> 3) & 0xFF,
        "code": (value >> 11) & 0xF,
        "err": (value >> 15) & 1,
    }


def encode_result(macro, status, rows=(), ios=()):
    value = 0
    for k, io in enumerate(ios):
        value |= (io & 0xFF) << (8 * k)
        value |= 1 << (32 + k)
    for k, row in enumerate(rows):
        value |= (row & 0x1FF) << (36 + 9 * k)
        value |= 1 << (72 + k)
    value |= 1 << 76
    value |= (status & 0x7) << 77
    value |= (macro & 0xFF) << 80
    return value


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.updates = [0] * NUM_GROUPS
        self.shift_cycles = [0] * NUM_GROUPS
        self.spares = []
        self.ready_pulses = [0] * NUM_SLOTS
        self.program_requests = []
        self.fuse_events = []
        self.win_worst = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLK_NS, unit="ns").start())
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.cmd_group_i.value = 0
        dut.cmd_apply_i.value = 0
        dut.result_valid_i.value = 0
        dut.result_i.value = 0
        dut.win_req_i.value = 0
        dut.win_macro_i.value = 0
        dut.win_word_i.value = 0
        dut.chain_flip_i.value = 0
        dut.probe_group_i.value = 0
        dut.bd_we_i.value = 0
        dut.bd_addr_i.value = 0
        dut.bd_data_i.value = 0
        dut.bd_refuse_we_i.value = 0
        dut.bd_refuse_i.value = 0
        cocotb.start_soon(self._monitor())
        await self.reset()

    async def reset(self):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 3)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if not dut.rst_ni.value:
                continue
            update = int(dut.rep_update_o.value)
            shift = int(dut.rep_shift_o.value)
            for g in range(NUM_GROUPS):
                if (update >> g) & 1:
                    self.updates[g] += 1
                if (shift >> g) & 1:
                    self.shift_cycles[g] += 1
            valid = int(dut.spares_valid_o.value)
            if valid:
                spares = int(dut.spares_o.value)
                for s in range(NUM_SLOTS):
                    if (valid >> s) & 1:
                        part = (spares >> (SPARES_W * s)) & ((1 << SPARES_W) - 1)
                        self.spares.append((s, part >> 6, (part >> 3) & 7, part & 7))
            ready = int(dut.result_ready_o.value)
            for s in range(NUM_SLOTS):
                if (ready >> s) & 1:
                    self.ready_pulses[s] += 1
            if dut.fuse_pg_req_o.value and dut.fuse_pg_ack_o.value:
                self.program_requests.append(
                    (int(dut.fuse_pg_addr_o.value), int(dut.fuse_pg_data_o.value)))
                self.fuse_events.append(("pg", int(dut.fuse_pg_addr_o.value)))
            if dut.fuse_rd_req_o.value and dut.fuse_rd_ack_o.value:
                self.fuse_events.append(("rd", int(dut.fuse_rd_addr_o.value)))

    def clear_counts(self):
        self.updates = [0] * NUM_GROUPS
        self.shift_cycles = [0] * NUM_GROUPS
        self.spares = []
        self.ready_pulses = [0] * NUM_SLOTS
        self.program_requests = []
        self.fuse_events = []

    def unread_programs(self):
        """Programmed words with no read of the same word after them."""
        pending = set()
        for kind, word in self.fuse_events:
            if kind == "pg":
                pending.add(word)
            else:
                pending.discard(word)
        return sorted(pending)

    # -------------------------------------------------------------------------
    # Fuse backdoor
    # -------------------------------------------------------------------------
    async def write_store(self, store):
        dut = self.dut
        for word in range(FUSE_WORDS):
            await FallingEdge(dut.clk_i)
            dut.bd_we_i.value = 1
            dut.bd_refuse_we_i.value = 1
            dut.bd_addr_i.value = word
            dut.bd_data_i.value = store.words[word]
            dut.bd_refuse_i.value = store.refuse[word]
        await FallingEdge(dut.clk_i)
        dut.bd_we_i.value = 0
        dut.bd_refuse_we_i.value = 0

    async def read_store(self):
        dut = self.dut
        words = []
        for word in range(FUSE_WORDS):
            dut.bd_addr_i.value = word
            await FallingEdge(dut.clk_i)
            words.append(int(dut.bd_rdata_o.value))
        return words

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    async def command(self, cmd, group=0, apply=0, limit=200000):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cmd_valid_i.value = 1
        dut.cmd_i.value = cmd
        dut.cmd_group_i.value = group
        dut.cmd_apply_i.value = apply
        for _ in range(limit):
            accepted = bool(dut.cmd_ready_o.value)
            await FallingEdge(dut.clk_i)
            if accepted:
                break
        else:
            raise AssertionError(f"command {cmd} not accepted in {limit} cycles")
        dut.cmd_valid_i.value = 0
        start = self.cycle
        for _ in range(limit):
            assert not dut.cmd_ready_o.value or dut.done_o.value, "ready while running"
            if dut.done_o.value:
                status = decode_status(int(dut.status_o.value))
                dut._log.info("command %d group %d took %d cycles", cmd, group,
                              self.cycle - start)
                await FallingEdge(dut.clk_i)
                assert not dut.done_o.value, "done held for more than one cycle"
                return status
            await FallingEdge(dut.clk_i)
        raise AssertionError(f"command {cmd} did not finish in {limit} cycles")

    # -------------------------------------------------------------------------
    # Window
    # -------------------------------------------------------------------------
    async def window(self, macro, word):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.win_req_i.value = 1
        dut.win_macro_i.value = macro
        dut.win_word_i.value = word
        waited = 0
        while True:
            await FallingEdge(dut.clk_i)
            waited += 1
            if dut.win_ack_o.value:
                data = int(dut.win_rdata_o.value)
                break
            assert waited <= WIN_LIMIT, f"window not acknowledged in {WIN_LIMIT} cycles"
        await FallingEdge(dut.clk_i)
        dut.win_req_i.value = 0
        self.win_worst = max(self.win_worst, waited)
        return data

    async def windows(self, macro):
        return [await self.window(macro, k) for k in range(8)]

    async def check_image(self, model, macros=range(NUM_MACROS)):
        for m in macros:
            got = await self.windows(m)
            want = model.windows(m)
            assert got == want, f"macro {m}: window {[hex(v) for v in got]} " \
                                f"expected {[hex(v) for v in want]}"

    async def active_chain(self, group):
        self.dut.probe_group_i.value = group
        await FallingEdge(self.dut.clk_i)
        return int(self.dut.probe_active_o.value)

    async def check_chains(self, model, groups=range(NUM_GROUPS)):
        for g in groups:
            got = await self.active_chain(g)
            assert got == model.chain(g), f"group {g}: active chain differs"

    def check_fuse_port(self):
        assert int(self.dut.fuse_errors_o.value) == 0, "fuse port protocol errors"

    # -------------------------------------------------------------------------
    # Analysis results held until taken
    # -------------------------------------------------------------------------
    def offer_results(self, results):
        value = 0
        for s, result in enumerate(results):
            value |= result << (RESULT_W * s)
        self.dut.result_i.value = value
        self.dut.result_valid_i.value = (1 << NUM_SLOTS) - 1

    async def hold_results(self, results):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.offer_results(results)
        valid = (1 << NUM_SLOTS) - 1
        taken = 0
        while valid:
            await FallingEdge(dut.clk_i)
            valid &= ~taken
            dut.result_valid_i.value = valid
            taken = int(dut.result_ready_o.value)


async def loaded(dut, store):
    env = Env(dut)
    await env.start()
    await env.write_store(store)
    status = await env.command(CMD_LOAD)
    model = RepairImage()
    result = model.fuse_load(store)
    assert status["code"] == result.error
    return env, model, result, status


def sample_store():
    """Entries of every class: good, gaps, straddles, bad, tag macros."""
    entries = [
        encode_entry(KIND_ROW, 40, 17),
        encode_entry(KIND_ROW, 40, 99),
        encode_entry(KIND_IO, 40, 5),
        encode_entry(KIND_INVALID, 3, 3),
        encode_entry(KIND_ROW, 130, 300),
        0,
        encode_entry(KIND_ROW, 40, 17),
        encode_entry(KIND_IO, 135, 71),
        encode_entry(KIND_IO, 128, 72),
        encode_entry(KIND_ROW, 127, 256),
        encode_entry(KIND_ROW, 136, 4),
        encode_entry(KIND_ROW, 40, 3),
        encode_entry(KIND_IO, 9, 143),
        encode_entry(KIND_ROW, 0, 0),
        encode_entry(KIND_ROW, 6, 37) ^ (1 << 19),
        1 << 9,
    ]
    store = store_from_entries(entries)
    store.put_entry(60, encode_entry(KIND_IO, 64, 100))
    store.put_entry(201, encode_entry(KIND_ROW, 71, 200))
    store.put_entry(203, encode_entry(KIND_IO, 71, 1))
    return store


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_load_and_reload(dut):
    """Load decodes every entry, shifts every chain, and a second load matches."""
    store = sample_store()
    env = Env(dut)
    await env.start()
    await env.write_store(store)
    assert not dut.image_valid_o.value

    model = RepairImage()
    result = model.fuse_load(store)

    # Window reads keep being answered while the load runs
    task = cocotb.start_soon(env.command(CMD_LOAD))
    while not task.done():
        await env.window(40, 0)
    status = task.result()
    assert status["err"] == 1 and status["code"] == ERR_FUSE_ENTRY
    assert status["entry"] == result.first_bad == 3
    assert dut.image_valid_o.value
    assert env.updates == [1] * NUM_GROUPS
    assert env.shift_cycles == [2 * CHAIN_W] * NUM_GROUPS
    await env.check_image(model)
    await env.check_chains(model)

    env.clear_counts()
    status = await env.command(CMD_LOAD)
    assert status["code"] == ERR_FUSE_ENTRY and status["entry"] == 3
    assert env.updates == [1] * NUM_GROUPS
    await env.check_image(model)
    await env.check_chains(model)
    env.check_fuse_port()
    dut._log.info("worst window wait %d cycles", env.win_worst)


@cocotb.test()
async def test_blank_load_and_refusals(dut):
    """A blank store loads clean, programming needs a valid image."""
    env = Env(dut)
    await env.start()
    await env.write_store(FuseStore())
    status = await env.command(CMD_PROGRAM)
    assert status["err"] == 1 and status["code"] == ERR_IMAGE_VALID
    assert env.program_requests == []
    assert await env.window(5, 0) == 0

    status = await env.command(CMD_LOAD)
    assert status["err"] == 0 and status["code"] == ERR_NONE
    model = RepairImage()
    model.fuse_load(FuseStore())
    await env.check_image(model, macros=[0, 77, 135])

    # A core reset drops the image
    await env.reset()
    assert not dut.image_valid_o.value
    status = await env.command(CMD_PROGRAM)
    assert status["code"] == ERR_IMAGE_VALID


@cocotb.test()
async def test_prepare_merge_abort(dut):
    """Free spares, merge with apply and retest spare, merge without apply, abort."""
    store = sample_store()
    env, model, _, _ = await loaded(dut, store)
    group = 5
    base = group * NUM_SLOTS

    # Chain is in step after the load, so Prepare only writes spares
    env.clear_counts()
    status = await env.command(CMD_PREPARE, group)
    assert status["err"] == 0
    assert env.shift_cycles[group] == 0
    want = [(s, base + s) + model.free_spares(base + s) for s in range(NUM_SLOTS)]
    assert sorted(env.spares) == want

    # Results of group 5, macro 40 has slots 0..2 rows and a free row
    results = [encode_result(base + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[0] = encode_result(base + 0, RES_REPAIRED, ios=[6, 7])
    results[1] = encode_result(base + 1, RES_REPAIRED, rows=[1, 2, 3], ios=[9])
    results[3] = encode_result(base + 3, RES_IRR_MUST)
    env.clear_counts()
    holder = cocotb.start_soon(env.hold_results(results))
    status = await env.command(CMD_MERGE, group, apply=1)
    await holder
    assert status["err"] == 0
    assert status["new_spares"] == 1 and status["irreparable"] == 1
    assert status["any_fault"] == 1
    assert env.ready_pulses == [1] * NUM_SLOTS
    model.apply(base + 0, ios=[6, 7])
    model.apply(base + 1, rows=[1, 2, 3], ios=[9])
    model.macros[base + 3].outcome = RES_IRR_MUST
    for s in (2, 4, 5, 6, 7):
        model.macros[base + s].outcome = RES_NO_FAULT
    assert env.updates[group] == 1 and sum(env.updates) == 1
    await env.check_image(model, macros=range(base, base + NUM_SLOTS))
    await env.check_chains(model, groups=[group])

    # Retest spares: the chain stays in step, so no shift
    env.clear_counts()
    status = await env.command(CMD_PREPARE, group)
    assert env.shift_cycles[group] == 0
    want = [(s, base + s) + model.free_spares(base + s) for s in range(NUM_SLOTS)]
    assert sorted(env.spares) == want

    # Merge without apply records outcomes only
    results = [encode_result(base + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[2] = encode_result(base + 2, RES_REPAIRED, rows=[5])
    env.clear_counts()
    holder = cocotb.start_soon(env.hold_results(results))
    status = await env.command(CMD_MERGE, group, apply=0)
    await holder
    assert status["new_spares"] == 0 and status["any_fault"] == 1
    assert status["irreparable"] == 0
    assert sum(env.updates) == 0
    for s in range(NUM_SLOTS):
        model.macros[base + s].outcome = RES_NO_FAULT
    model.macros[base + 2].outcome = RES_REPAIRED
    await env.check_image(model, macros=range(base, base + NUM_SLOTS))

    # Abort marks the group
    status = await env.command(CMD_ABORT, group)
    assert status["err"] == 0
    for s in range(NUM_SLOTS):
        model.macros[base + s].outcome = RES_ABORTED
    await env.check_image(model, macros=range(base - 1, base + NUM_SLOTS + 1))
    env.check_fuse_port()


@cocotb.test()
async def test_faulty_spare_row(dut):
    """A spare row found faulty on retest is given to the next slot as well."""
    store = store_from_entries([encode_entry(KIND_ROW, 18, 200)])
    env, model, _, _ = await loaded(dut, store)
    group = 2
    base = group * NUM_SLOTS
    results = [encode_result(base + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[2] = encode_result(base + 2, RES_REPAIRED, rows=[200])
    holder = cocotb.start_soon(env.hold_results(results))
    status = await env.command(CMD_MERGE, group, apply=1)
    await holder
    assert status["new_spares"] == 1
    model.apply(18, rows=[200])
    for s in (0, 1, 3, 4, 5, 6, 7):
        model.macros[base + s].outcome = RES_NO_FAULT
    await env.check_image(model, macros=[18])
    await env.check_chains(model, groups=[group])


@cocotb.test()
async def test_program_and_reload(dut):
    """Programming appends after the last entry, kind bits last, and reloads."""
    store = sample_store()
    env, model, _, _ = await loaded(dut, store)
    group = 8
    base = group * NUM_SLOTS
    results = [encode_result(base + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[0] = encode_result(base, RES_REPAIRED, rows=[33, 34], ios=[140])
    results[7] = encode_result(base + 7, RES_REPAIRED, ios=[0, 2, 3])
    holder = cocotb.start_soon(env.hold_results(results))
    await env.command(CMD_MERGE, group, apply=1)
    await holder
    model.apply(base, rows=[33, 34], ios=[140])
    model.apply(base + 7, ios=[0, 2, 3])
    for s in range(1, 7):
        model.macros[base + s].outcome = RES_NO_FAULT

    # The store's last entry is 203, so the first append is full
    model_store = store.copy()
    expected = fuse_program(model, model_store)
    env.clear_counts()
    status = await env.command(CMD_PROGRAM)
    assert status["code"] == expected.error == ERR_FUSE_FULL
    assert env.program_requests == []

    # Drop the tail entries and program again
    store = sample_store()
    store.put_entry(201, 0)
    store.put_entry(203, 0)
    await env.write_store(store)
    status = await env.command(CMD_LOAD)
    model = RepairImage()
    model.fuse_load(store)
    holder = cocotb.start_soon(env.hold_results(results))
    await env.command(CMD_MERGE, group, apply=1)
    await holder
    model.apply(base, rows=[33, 34], ios=[140])
    model.apply(base + 7, ios=[0, 2, 3])
    for s in range(1, 7):
        model.macros[base + s].outcome = RES_NO_FAULT
    model_store = store.copy()
    expected = fuse_program(model, model_store)
    assert expected.error == ERR_NONE and len(expected.entries) == 6
    env.clear_counts()
    task = cocotb.start_soon(env.command(CMD_PROGRAM))
    while not task.done():
        await env.window(base + 7, 4)
    status = task.result()
    assert status["err"] == 0 and status["code"] == ERR_NONE
    problems = check_program_requests(env.program_requests, expected.entries)
    assert not problems, problems
    assert await env.read_store() == model_store.words
    await env.check_image(model, macros=range(base, base + NUM_SLOTS))

    # A second program finds nothing to do
    env.clear_counts()
    status = await env.command(CMD_PROGRAM)
    assert status["err"] == 0 and env.program_requests == []

    # Reload rebuilds the same slots from the fuses
    reloaded = RepairImage()
    result = reloaded.fuse_load(model_store)
    status = await env.command(CMD_LOAD)
    assert status["code"] == result.error and status["entry"] == result.first_bad
    await env.check_image(reloaded)
    await env.check_chains(reloaded, groups=[group])
    env.check_fuse_port()


@cocotb.test()
async def test_program_refused_bits(dut):
    """Refused bits blow the entry to kind 3 and retry, twice stops with an error."""
    store = FuseStore()
    store.refuse_entry_bits(0, (1 << 3) | (1 << 4))
    env, model, _, _ = await loaded(dut, store)
    results = [encode_result(s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[6] = encode_result(6, RES_REPAIRED, rows=[37])
    holder = cocotb.start_soon(env.hold_results(results))
    await env.command(CMD_MERGE, 0, apply=1)
    await holder
    model.apply(6, rows=[37])
    for s in (0, 1, 2, 3, 4, 5, 7):
        model.macros[s].outcome = RES_NO_FAULT
    model_store = store.copy()
    expected = fuse_program(model, model_store)
    env.clear_counts()
    status = await env.command(CMD_PROGRAM)
    assert status["code"] == expected.error == ERR_NONE
    problems = check_program_requests(env.program_requests, expected.entries)
    assert not problems, problems
    assert env.unread_programs() == []
    assert await env.read_store() == model_store.words
    await env.check_image(model, macros=[6])

    # The next load skips the blown entry and rebuilds the slot
    reloaded = RepairImage()
    result = reloaded.fuse_load(model_store)
    status = await env.command(CMD_LOAD)
    assert status["code"] == ERR_FUSE_ENTRY and status["entry"] == result.first_bad == 0
    await env.check_image(reloaded, macros=range(0, 8))
    await env.check_chains(reloaded, groups=[0])

    # Two refusals in a row end with FUSE_VERIFY, later slots stay unfused
    store = FuseStore()
    store.refuse_entry_bits(0, 1 << 1)
    store.refuse_entry_bits(1, 1 << 12)
    await env.write_store(store)
    status = await env.command(CMD_LOAD)
    model = RepairImage()
    model.fuse_load(store)
    results = [encode_result(8 + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[1] = encode_result(9, RES_REPAIRED, ios=[37])
    results[2] = encode_result(10, RES_REPAIRED, ios=[40])
    holder = cocotb.start_soon(env.hold_results(results))
    await env.command(CMD_MERGE, 1, apply=1)
    await holder
    model.apply(9, ios=[37])
    model.apply(10, ios=[40])
    for s in (0, 3, 4, 5, 6, 7):
        model.macros[8 + s].outcome = RES_NO_FAULT
    model_store = store.copy()
    expected = fuse_program(model, model_store)
    env.clear_counts()
    status = await env.command(CMD_PROGRAM)
    assert status["err"] == 1 and status["code"] == expected.error == ERR_FUSE_VERIFY
    problems = check_program_requests(env.program_requests, expected.entries)
    assert not problems, problems
    assert env.unread_programs() == []
    assert await env.read_store() == model_store.words
    assert not model.macros[10].ios[0].fused
    await env.check_image(model, macros=[9, 10])
    env.check_fuse_port()


@cocotb.test()
async def test_reset_inside_straddling_entry(dut):
    """A core reset between the two body words leaves a bad entry, not a repair."""
    store = store_from_entries([encode_entry(KIND_ROW, 1, 2)])
    env, model, _, _ = await loaded(dut, store)
    assert straddles(1)
    results = [encode_result(s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[4] = encode_result(4, RES_REPAIRED, ios=[77])
    holder = cocotb.start_soon(env.hold_results(results))
    await env.command(CMD_MERGE, 0, apply=1)
    await holder

    # Reset as the first body word of entry 1 is acknowledged
    task = cocotb.start_soon(env.command(CMD_PROGRAM))
    for _ in range(100_000):
        if env.program_requests:
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError("no program request in 100,000 cycles")
    task.cancel()
    dut.cmd_valid_i.value = 0
    await env.reset()
    words = await env.read_store()
    partial = FuseStore(words)
    value = encode_entry(KIND_IO, 4, 77)
    assert env.program_requests[0] == (kind_word(1), entry_word_masks(1, value & ~3)[0])
    assert partial.get_entry(1) & 3 == 0 and partial.get_entry(1) != 0

    reloaded = RepairImage()
    result = reloaded.fuse_load(partial)
    status = await env.command(CMD_LOAD)
    assert status["code"] == ERR_FUSE_ENTRY and status["entry"] == result.first_bad == 1
    await env.check_image(reloaded, macros=range(0, 8))
    env.check_fuse_port()


@cocotb.test()
async def test_chain_return_error(dut):
    """A chain that returns other bits ends with CHAIN and no update strobe."""
    env, model, _, _ = await loaded(dut, FuseStore())
    group = 3
    base = group * NUM_SLOTS
    before = await env.active_chain(group)
    dut.chain_flip_i.value = 1 << group
    results = [encode_result(base + s, RES_NO_FAULT) for s in range(NUM_SLOTS)]
    results[1] = encode_result(base + 1, RES_REPAIRED, rows=[9])
    holder = cocotb.start_soon(env.hold_results(results))
    env.clear_counts()
    status = await env.command(CMD_MERGE, group, apply=1)
    await holder
    assert status["err"] == 1 and status["code"] == ERR_CHAIN
    assert status["new_spares"] == 1
    assert env.updates == [0] * NUM_GROUPS
    assert await env.active_chain(group) == before

    # The chain stays out of step, so Prepare tries again and fails again
    env.clear_counts()
    status = await env.command(CMD_PREPARE, group)
    assert status["code"] == ERR_CHAIN
    assert env.shift_cycles[group] == 2 * CHAIN_W
    assert env.updates == [0] * NUM_GROUPS and env.spares == []

    # With the return fixed the chain is shifted and the spares follow
    dut.chain_flip_i.value = 0
    env.clear_counts()
    status = await env.command(CMD_PREPARE, group)
    assert status["err"] == 0
    assert env.updates[group] == 1
    model.apply(base + 1, rows=[9])
    await env.check_chains(model, groups=[group])
    assert len(env.spares) == NUM_SLOTS


@cocotb.test()
async def test_fuse_entry_count_limit(dut):
    """More entries than spares of a macro, and entries at both store ends."""
    entries = [encode_entry(KIND_IO, 9, i) for i in range(6)]
    store = store_from_entries(entries)
    store.put_entry(NUM_ENTRIES - 1, encode_entry(KIND_ROW, 135, 511))
    env, model, result, status = await loaded(dut, store)
    assert status["entry"] == result.first_bad == 4
    await env.check_image(model, macros=[9, 135])
    assert model.macros[135].rows[0].addr == 511
    assert ENTRY_MASK == (1 << 20) - 1


def random_entry(rng):
    """An entry drawn from every class, on few macros so slots run out."""
    choice = rng.random()
    macro = rng.choice([0, 7, 40, 41, 127, 128, 135])
    kind = rng.choice([KIND_ROW, KIND_IO])
    limit = (512 if macro >= 128 else 256) if kind == KIND_ROW else \
        (72 if macro >= 128 else 144)
    if choice < 0.35:
        return 0
    if choice < 0.75:
        return encode_entry(kind, macro, rng.randrange(limit))
    if choice < 0.80:
        return encode_entry(kind, macro, rng.randrange(limit)) ^ (1 << 19)
    if choice < 0.85:
        return encode_entry(KIND_EMPTY, macro, rng.randrange(1, 512))
    if choice < 0.90:
        return encode_entry(KIND_INVALID, macro, rng.randrange(512))
    if choice < 0.95:
        return encode_entry(kind, rng.randrange(136, 256), rng.randrange(limit))
    if limit == 512:
        macro, limit = 40, 256
    return encode_entry(kind, macro, rng.randrange(limit, 512))


@cocotb.test()
async def test_random_stores(dut):
    """Loads of random stores on fixed seeds match the model, with window traffic."""
    env = Env(dut)
    await env.start()
    for seed in (1, 2, 3):
        rng = random.Random(seed)
        entries = [random_entry(rng) for _ in range(NUM_ENTRIES)]
        store = store_from_entries(entries)
        await env.write_store(store)
        model = RepairImage()
        result = model.fuse_load(store)
        task = cocotb.start_soon(env.command(CMD_LOAD))
        while not task.done():
            await env.window(rng.randrange(NUM_MACROS), rng.randrange(8))
        status = task.result()
        assert status["code"] == result.error
        if result.first_bad is not None:
            assert status["entry"] == result.first_bad
        await env.check_image(model)
        await env.check_chains(model)
    env.check_fuse_port()

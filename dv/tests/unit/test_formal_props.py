# =============================================================================
# test_formal_props.py
# Random streams through the formal property wrappers
# =============================================================================
"""The wrappers in formal/ carry the proof properties as concurrent assertions
when built without FORMAL. Each failed assertion adds one to errors_o, and
every run must also have exercised the checks (checks_o)."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
ELEM_W = 22
NUM_ELEMS = 16
TAG_GROUP = 16
DATA_DEPTH = 64
TAG_DEPTH = 128

RESULT_STATUS_LSB = 77
STATUS_NAMES = ["not run", "no fault", "repaired", "parent overflow", "child overflow",
                "must overflow", "search failed", "aborted"]
STATUSES = [0] * 8

ROW_LIMIT = 16
IO_LIMIT = 8
SPARES = 2


def elem_word(direction, order, ops):
    word = direction | (order << 1) | ((len(ops) - 1) << 3)
    for k, (write, inverse) in enumerate(ops):
        word |= (write | (inverse << 1)) << (6 + 2 * k)
    return word


def random_program(rng, count):
    value = 0
    for index in range(count):
        ops = [(rng.randint(0, 1), rng.randint(0, 1)) for _ in range(rng.randint(1, 3))]
        value |= elem_word(rng.randint(0, 1), rng.randint(0, 3), ops) << (ELEM_W * index)
    return value


def fail_word(valid, row=0, count=0, ios=(), eos=0, abort=0):
    io_field = 0
    for k, io in enumerate(ios):
        io_field |= io << (8 * k)
    return (valid << 46) | (row << 37) | (count << 34) | (io_field << 2) | (eos << 1) | abort


def spares_word(macro, ar, ac):
    return (macro << 6) | (ar << 3) | ac


async def reset(dut, inputs):
    for name, value in inputs.items():
        getattr(dut, name).value = value
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


# -----------------------------------------------------------------------------
# March order
# -----------------------------------------------------------------------------
async def march_order(dut, rng):
    program_elems = rng.randint(1, 4)
    group = rng.choice([rng.randint(0, 15), TAG_GROUP])
    depth = TAG_DEPTH if group == TAG_GROUP else DATA_DEPTH
    await reset(dut, {
        "prog_i": random_program(rng, NUM_ELEMS),
        "last_elem_i": program_elems - 1,
        "bg_mask_i": rng.randint(1, 15),
        "start_valid_i": 0,
        "start_group_i": 0,
        "abort_i": 0,
        "watch_addr_i": rng.randrange(depth),
        "watch_elem_i": rng.randrange(program_elems),
    })

    # Back-to-back sessions, the last one sometimes aborted
    sessions = rng.randint(1, 3)
    abort_at = rng.randint(50, 400) if rng.random() < 0.3 else None
    cycle = 0
    started = 0
    while True:
        want = started < sessions
        dut.start_valid_i.value = int(want)
        dut.start_group_i.value = group
        dut.abort_i.value = int(abort_at is not None and cycle == abort_at)
        await RisingEdge(dut.clk_i)
        if want and int(dut.start_ready_o.value):
            started += 1
        await FallingEdge(dut.clk_i)
        cycle += 1
        req = int(dut.req_o.value)
        if started == sessions and not (req >> 23) & 1 and cycle > 2:
            break
        assert cycle < 200000, "session did not end"
    dut.start_valid_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)


# -----------------------------------------------------------------------------
# Signature soundness
# -----------------------------------------------------------------------------
def random_report(rng, watch, last):
    if rng.random() < 0.3:
        row, io = watch
        others = rng.sample([i for i in range(IO_LIMIT) if i != io], rng.randint(0, 2))
        ios = sorted([io] + others)
    else:
        row = rng.randrange(ROW_LIMIT)
        ios = sorted(rng.sample(range(IO_LIMIT), rng.randint(1, 5)))
    count = min(len(ios), 5)
    return fail_word(1, row, count, ios[:4], eos=last)


def reporter(rng, watch):
    """Reports on a few rows and I/Os per run, so that faults repeat, lines
    fill up and reports overlap the one ahead."""
    rows = [watch[0]] + rng.sample(range(ROW_LIMIT), rng.randint(1, 5))
    ios = sorted(set([watch[1]] + rng.sample(range(IO_LIMIT), rng.randint(2, 5))))
    previous = None

    def report(last):
        nonlocal previous
        if previous is not None and rng.random() < 0.3:
            word = previous
        elif rng.random() < 0.1:
            word = random_report(rng, watch, 0)
        else:
            chosen = sorted(rng.sample(ios, min(len(ios), rng.choice([1, 1, 1, 2, 2, 3]))))
            word = fail_word(1, rng.choice(rows), len(chosen), chosen)
        previous = word
        return word | (last << 1)

    return report


async def signature(dut, rng):
    watch = (rng.randrange(ROW_LIMIT), rng.randrange(IO_LIMIT))
    await reset(dut, {
        "fail_i": 0,
        "spares_valid_i": 0,
        "spares_i": 0,
        "result_ready_i": 0,
        "watch_row_i": watch[0],
        "watch_io_i": watch[1],
    })

    async def cycle(fail=0, spares=None):
        dut.fail_i.value = fail
        dut.spares_valid_i.value = int(spares is not None)
        dut.spares_i.value = 0 if spares is None else spares
        ready = rng.random() < 0.6
        dut.result_ready_i.value = int(ready)
        if ready and int(dut.result_valid_o.value):
            STATUSES[(int(dut.result_o.value) >> RESULT_STATUS_LSB) & 7] += 1
        await FallingEdge(dut.clk_i)

    for _ in range(rng.randint(4, 8)):
        # One prepare per session, into a free bank
        while not int(dut.idle_free_o.value):
            await cycle()
        spares = spares_word(rng.randrange(4), rng.choice([0, 1, 2, 2]), rng.choice([0, 1, 2, 2]))
        await cycle(spares=spares)
        await cycle()
        await cycle()

        # Reports with gaps, then the marker
        aborted = rng.random() < 0.1
        report = reporter(rng, watch)
        for _ in range(rng.randint(0, 12)):
            if rng.random() < 0.7:
                await cycle(report(0))
            else:
                await cycle()
        if aborted:
            await cycle(fail_word(0, eos=1, abort=1))
        elif rng.random() < 0.5:
            await cycle(report(1))
        else:
            await cycle(fail_word(0, eos=1))

    for _ in range(400):
        await cycle()


# -----------------------------------------------------------------------------
# Collection banks
# -----------------------------------------------------------------------------
async def collect(dut, rng):
    """Sessions back to back through both banks, with reports right behind a
    marker, abort markers right after a normal one and random releases."""
    watch = (rng.randrange(ROW_LIMIT), rng.randrange(IO_LIMIT))
    await reset(dut, {
        "fail_i": 0,
        "spares_valid_i": 0,
        "spares_i": 0,
        "bank_release_i": 0,
        "watch_row_i": watch[0],
        "watch_io_i": watch[1],
    })
    release_rate = rng.choice([0.05, 0.3, 0.9])
    report = reporter(rng, watch)

    # Sessions prepared and not yet closed by a marker on fail_i
    arrived = 0
    sessions = rng.randint(6, 14)
    closed = 0
    cycles = 0
    while closed < sessions:
        fail = 0
        spares = None
        pending = int(dut.u_collect.has_pending.value)
        if arrived < 2 and not pending and int(dut.idle_free_o.value) and rng.random() < 0.5:
            spares = spares_word(rng.randrange(4), rng.choice([0, 1, 2, 2]), rng.choice([0, 1, 2, 2]))
        if arrived > 0:
            draw = rng.random()
            if draw < 0.08:
                fail = fail_word(0, eos=1, abort=int(rng.random() < 0.3))
            elif draw < 0.12:
                fail = report(1)
            elif draw < 0.75:
                fail = report(0)
        if (fail >> 1) & 1:
            # A marker on fail_i holds idle_free_o low
            spares = None
            arrived -= 1
            closed += 1
        if spares is not None:
            arrived += 1
        dut.fail_i.value = fail
        dut.spares_valid_i.value = int(spares is not None)
        dut.spares_i.value = 0 if spares is None else spares
        dut.bank_release_i.value = int(
            bool(int(dut.bank_valid_o.value)) and rng.random() < release_rate)
        await FallingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 20000, "sessions did not close"

    # Drain the frozen banks
    dut.fail_i.value = 0
    dut.spares_valid_i.value = 0
    for _ in range(40):
        dut.bank_release_i.value = int(dut.bank_valid_o.value)
        await FallingEdge(dut.clk_i)
    dut.bank_release_i.value = 0


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_streams(dut):
    """Runs the wrapper's own stream and reads its check counters."""
    rng = random.Random(cocotb.RANDOM_SEED)
    if hasattr(dut, "req_o"):
        runner = march_order
    elif hasattr(dut, "bank_release_i"):
        runner = collect
    else:
        runner = signature
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for _ in range(8 if runner is march_order else 20):
        await runner(dut, rng)
    if runner is signature:
        dut._log.info("results taken: %s", ", ".join(
            f"{name} {count}" for name, count in zip(STATUS_NAMES, STATUSES) if count))
    checks = int(dut.checks_o.value)
    errors = int(dut.errors_o.value)
    dut._log.info("checks %d, failed checks %d", checks, errors)
    assert checks > 0, "no check was exercised"
    assert errors == 0, f"{errors} concurrent checks failed"

# =============================================================================
# test_march_unit.py
# Directed tests of the March engine's operation stream
# =============================================================================
"""Expected streams follow the interface specification, sections 4.1 and 5."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
ELEM_W = 22
NUM_ELEMS = 16
TAG_GROUP = 16

UP, DOWN = 0, 1
ROW_FAST, COL_FAST, COMPLEMENT, RESERVED = 0, 1, 2, 3

# (write, inverse) of each operation name
OPS = {"w0": (1, 0), "w1": (1, 1), "r0": (0, 0), "r1": (0, 1)}

MARCH_C_MINUS = [
    (UP, COL_FAST, ["w0"]),
    (UP, COL_FAST, ["r0", "w1"]),
    (UP, COL_FAST, ["r1", "w0"]),
    (DOWN, COL_FAST, ["r0", "w1"]),
    (DOWN, COL_FAST, ["r1", "w0"]),
    (UP, COL_FAST, ["r0"]),
]


def elem_word(direction, order, ops):
    word = direction | (order << 1) | ((len(ops) - 1) << 3)
    for k, name in enumerate(ops):
        write, inverse = OPS[name]
        word |= (write | (inverse << 1)) << (6 + 2 * k)
    return word


def prog_word(program):
    value = 0
    for index, elem in enumerate(program):
        value |= elem_word(*elem) << (ELEM_W * index)
    return value


def decode_req(value):
    return {
        "active": (value >> 23) & 1,
        "group": (value >> 18) & 0x1F,
        "valid": (value >> 17) & 1,
        "write": (value >> 16) & 1,
        "addr": (value >> 5) & 0x7FF,
        "bg": (value >> 3) & 3,
        "inverse": (value >> 2) & 1,
        "eos": (value >> 1) & 1,
        "abort": value & 1,
    }


# -----------------------------------------------------------------------------
# Expected stream, interface specification section 5.1
# -----------------------------------------------------------------------------
def words_of(group):
    return 2048 if group == TAG_GROUP else 1024


def address_order(words, order, direction):
    rows = words // 4
    if order == ROW_FAST:
        seq = [(i % rows) * 4 + i // rows for i in range(words)]
    elif order == COMPLEMENT:
        seq = [i // 2 if i % 2 == 0 else (words - 1) - i // 2 for i in range(words)]
    else:
        seq = list(range(words))
    return seq[::-1] if direction == DOWN else seq


def expected_ops(program, bg_mask, group):
    words = words_of(group)
    stream = []
    for bg in range(4):
        if not (bg_mask >> bg) & 1:
            continue
        for direction, order, ops in program:
            for addr in address_order(words, order, direction):
                for name in ops:
                    write, inverse = OPS[name]
                    stream.append((write, addr, bg, inverse))
    return stream


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Engine:
    """Drives the engine at falling edges and records one sample a cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.trace = []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.start_valid_i.value = 0
        dut.start_group_i.value = 0
        dut.abort_i.value = 0
        dut.prog_i.value = prog_word(MARCH_C_MINUS)
        dut.last_elem_i.value = len(MARCH_C_MINUS) - 1
        dut.bg_mask_i.value = 1
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def load(self, program, bg_mask):
        self.dut.prog_i.value = prog_word(program)
        self.dut.last_elem_i.value = len(program) - 1
        self.dut.bg_mask_i.value = bg_mask

    async def step(self, start=None, abort=0):
        """One cycle: inputs held from this falling edge to the next rising edge."""
        dut = self.dut
        dut.start_valid_i.value = 0 if start is None else 1
        dut.start_group_i.value = 0 if start is None else start
        dut.abort_i.value = abort
        accepted = start is not None and int(dut.start_ready_o.value) == 1
        sample = decode_req(int(dut.req_o.value))
        sample["busy"] = int(dut.busy_o.value)
        sample["ready"] = int(dut.start_ready_o.value)
        sample["cycle"] = self.cycle
        self.trace.append(sample)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return accepted

    async def start(self, group, max_wait=4):
        for _ in range(max_wait):
            if await self.step(start=group):
                return self.cycle - 1
        raise AssertionError(f"start of group {group} not accepted")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_marker(self, limit):
        for _ in range(limit):
            await self.step()
            if self.trace[-1]["eos"]:
                return self.trace[-1]["cycle"]
        raise AssertionError("no marker")


def check_session(trace, first, program, bg_mask, group):
    """Check the stream from cycle first against the specification."""
    expect = expected_ops(program, bg_mask, group)
    for k, (write, addr, bg, inverse) in enumerate(expect):
        s = trace[first + k]
        last = k == len(expect) - 1
        got = (s["active"], s["group"], s["valid"], s["write"], s["addr"], s["bg"],
               s["inverse"], s["eos"], s["abort"])
        want = (1, group, 1, write, addr, bg, inverse, int(last), 0)
        assert got == want, f"op {k} cycle {s['cycle']}: got {got}, want {want}"
        assert s["busy"] == 1, f"busy low during op {k}"
    return first + len(expect) - 1


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_march_c_minus_data(dut):
    """Reset program on a data group: 10 x 1,024 operations, one a cycle."""
    eng = Engine(dut)
    await eng.reset()
    await eng.idle(2)
    assert all(s["active"] == 0 and s["busy"] == 0 for s in eng.trace)
    accept = await eng.start(3)
    last = await eng.run_until_marker(11000)
    first = accept + 1
    assert not eng.trace[accept]["valid"]
    end = check_session(eng.trace, first, MARCH_C_MINUS, 1, 3)
    assert end == last
    assert last - first + 1 == 10 * 1024
    await eng.idle(3)
    after = eng.trace[last + 1:]
    assert all(s["active"] == 0 and s["valid"] == 0 and s["busy"] == 0 for s in after)
    dut._log.info("start accepted in cycle %d, first operation in cycle %d", accept, first)


@cocotb.test()
async def test_orders_tag_backgrounds(dut):
    """Tag group: every order both ways and two backgrounds."""
    program = [
        (UP, ROW_FAST, ["w0"]),
        (DOWN, ROW_FAST, ["r0"]),
        (UP, COMPLEMENT, ["w1"]),
        (DOWN, COMPLEMENT, ["r1"]),
        (DOWN, RESERVED, ["w0"]),
        (DOWN, COL_FAST, ["r0"]),
    ]
    eng = Engine(dut)
    await eng.reset()
    eng.load(program, 0b1010)
    await eng.idle(1)
    accept = await eng.start(TAG_GROUP)
    last = await eng.run_until_marker(30000)
    end = check_session(eng.trace, accept + 1, program, 0b1010, TAG_GROUP)
    assert end == last


@cocotb.test()
async def test_eight_ops_data(dut):
    """Eight operations a word, then a single-operation element, two backgrounds."""
    program = [
        (UP, ROW_FAST, ["w1", "r1", "w0", "r0", "r0", "w1", "r1", "r1"]),
        (DOWN, COMPLEMENT, ["r1"]),
    ]
    eng = Engine(dut)
    await eng.reset()
    eng.load(program, 0b0101)
    await eng.idle(1)
    accept = await eng.start(0)
    last = await eng.run_until_marker(20000)
    end = check_session(eng.trace, accept + 1, program, 0b0101, 0)
    assert end == last


@cocotb.test()
async def test_back_to_back(dut):
    """Starts taken during a session begin right after its last operation."""
    program = [(UP, COL_FAST, ["w0"])]
    eng = Engine(dut)
    await eng.reset()
    eng.load(program, 1)
    await eng.idle(1)
    accept_a = await eng.start(2)
    await eng.idle(10)
    accept_b = await eng.start(TAG_GROUP)
    assert eng.trace[accept_b]["ready"] == 1
    # Only one start can be pending
    await eng.idle(5)
    assert eng.trace[-1]["ready"] == 0
    last_a = await eng.run_until_marker(2000)
    # C is offered in the cycle that shows B's last operation
    for _ in range(2040):
        await eng.step()
    first_b = last_a + 1
    last_b = first_b + 2048 - 1
    while eng.cycle < last_b:
        await eng.step()
    accept_c = await eng.start(5)
    assert accept_c == last_b
    # D is offered in the cycle before C's last operation
    last_c = last_b + 1024
    while eng.cycle < last_c - 1:
        await eng.step()
    accept_d = await eng.start(TAG_GROUP)
    assert accept_d == last_c - 1
    assert await eng.run_until_marker(3) == last_c
    last_d = await eng.run_until_marker(3000)
    await eng.idle(2)

    check_session(eng.trace, accept_a + 1, program, 1, 2)
    assert last_a == accept_a + 1024
    check_session(eng.trace, first_b, program, 1, TAG_GROUP)
    check_session(eng.trace, last_b + 1, program, 1, 5)
    check_session(eng.trace, last_c + 1, program, 1, TAG_GROUP)
    assert last_d == last_c + 2048
    assert eng.trace[last_d + 1]["active"] == 0
    assert eng.trace[last_d + 1]["busy"] == 0


@cocotb.test()
async def test_abort(dut):
    """Abort: marker with the abort flag next cycle, pending start dropped."""
    program = [(UP, COL_FAST, ["w0", "r0"])]
    eng = Engine(dut)
    await eng.reset()
    eng.load(program, 1)
    await eng.idle(1)

    # Abort while idle changes nothing
    await eng.step(abort=1)
    await eng.idle(2)
    assert all(s["active"] == 0 and s["busy"] == 0 for s in eng.trace)

    accept = await eng.start(7)
    await eng.idle(20)
    await eng.start(9)
    await eng.idle(5)
    abort_cycle = eng.cycle
    await eng.step(abort=1)
    await eng.idle(4)
    t = eng.trace
    assert t[abort_cycle]["valid"] == 1
    issued = abort_cycle - accept
    expect = expected_ops(program, 1, 7)[:issued]
    for k, (write, addr, bg, inverse) in enumerate(expect):
        s = t[accept + 1 + k]
        assert (s["valid"], s["write"], s["addr"], s["eos"]) == (1, write, addr, 0)
    marker = t[abort_cycle + 1]
    assert (marker["active"], marker["group"], marker["valid"], marker["eos"],
            marker["abort"], marker["write"], marker["addr"]) == (1, 7, 0, 1, 1, 0, 0)
    for s in t[abort_cycle + 2:]:
        assert s["active"] == 0 and s["valid"] == 0 and s["eos"] == 0, s
        assert s["busy"] == 0 and s["ready"] == 1

    # A new start after the abort runs normally
    accept = await eng.start(1)
    await eng.idle(3)
    assert eng.trace[accept + 1]["valid"] == 1 and eng.trace[accept + 1]["group"] == 1


def marker_of(sample):
    return (sample["active"], sample["group"], sample["valid"], sample["eos"], sample["abort"])


@cocotb.test()
async def test_abort_corners(dut):
    """Abort in the start cycle and around a session's last operation."""
    program = [(UP, COL_FAST, ["r0"])]
    eng = Engine(dut)
    await eng.reset()
    eng.load(program, 1)
    await eng.idle(1)

    # Start and abort in one cycle: the new session is aborted at once
    cycle = eng.cycle
    assert await eng.step(start=4, abort=1)
    await eng.idle(2)
    assert marker_of(eng.trace[cycle + 1]) == (1, 4, 0, 1, 1)
    assert eng.trace[cycle + 2]["active"] == 0 and eng.trace[cycle + 2]["busy"] == 0

    # Abort while the running session's last operation is the next one: B dropped
    accept = await eng.start(1)
    await eng.start(2)
    last_a = accept + 1024
    while eng.cycle < last_a - 1:
        await eng.step()
    await eng.step(abort=1)
    await eng.idle(3)
    assert eng.trace[last_a - 1]["valid"] == 1 and eng.trace[last_a - 1]["eos"] == 0
    assert marker_of(eng.trace[last_a]) == (1, 1, 0, 1, 1)
    assert eng.trace[last_a + 1]["active"] == 0 and eng.trace[last_a + 1]["busy"] == 0

    # Abort in the cycle of A's last operation: A ends normally, B is aborted
    accept = await eng.start(1)
    await eng.start(2)
    last_a = accept + 1024
    while eng.cycle < last_a:
        await eng.step()
    await eng.step(abort=1)
    await eng.idle(3)
    assert marker_of(eng.trace[last_a]) == (1, 1, 1, 1, 0)
    assert marker_of(eng.trace[last_a + 1]) == (1, 2, 0, 1, 1)
    assert eng.trace[last_a + 2]["active"] == 0 and eng.trace[last_a + 2]["busy"] == 0

    # Abort in the cycle of the last operation with nothing pending: no effect
    accept = await eng.start(3)
    last_a = accept + 1024
    while eng.cycle < last_a:
        await eng.step()
    await eng.step(abort=1)
    await eng.idle(3)
    assert marker_of(eng.trace[last_a]) == (1, 3, 1, 1, 0)
    for s in eng.trace[last_a + 1:]:
        assert s["active"] == 0 and s["eos"] == 0 and s["busy"] == 0


@cocotb.test()
async def test_empty_background_mask(dut):
    """No background selected: ops = 0, the session is its marker alone."""
    eng = Engine(dut)
    await eng.reset()
    eng.load(MARCH_C_MINUS, 0)
    await eng.idle(1)
    accept = await eng.start(6)
    await eng.start(7)
    await eng.idle(3)
    assert marker_of(eng.trace[accept + 1]) == (1, 6, 0, 1, 0)
    assert marker_of(eng.trace[accept + 2]) == (1, 7, 0, 1, 0)
    assert eng.trace[accept + 3]["active"] == 0 and eng.trace[accept + 3]["busy"] == 0

# =============================================================================
# test_collar_unit.py
# Directed tests of one collar against a macro model
# =============================================================================
"""Expected reports follow the interface specification, sections 4.1 to 4.3."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

TAG_GROUP = 16


# -----------------------------------------------------------------------------
# Field packing, interface specification sections 4.1 and 4.2
# -----------------------------------------------------------------------------
def pack_req(active=0, group=0, valid=0, write=0, addr=0, bg=0, inverse=0, eos=0, abort=0):
    return ((active << 23) | (group << 18) | (valid << 17) | (write << 16) | (addr << 5)
            | (bg << 3) | (inverse << 2) | (eos << 1) | abort)


def pack_fail(valid=0, row=0, count=0, io=(), eos=0, abort=0):
    value = (valid << 46) | (row << 37) | (count << 34) | (eos << 1) | abort
    for k, bit in enumerate(io):
        value |= bit << (2 + 8 * k)
    return value


def data_bit(bg, addr, inverse):
    row, mux = addr >> 2, addr & 3
    bit = [0, (row ^ mux) & 1, row & 1, mux & 1][bg]
    return bit ^ inverse


def expected_report(op, read_word, bits):
    """Report of one selected request: (active, group, valid, write, addr, bg, inv, eos, abort)."""
    _, _, valid, write, addr, bg, inverse, eos, abort = op
    if not valid or write:
        return pack_fail(eos=eos, abort=abort)
    expect = ((1 << bits) - 1) if data_bit(bg, addr, inverse) else 0
    failing = [i for i in range(bits) if ((read_word ^ expect) >> i) & 1]
    if not failing:
        return pack_fail(eos=eos, abort=abort)
    return pack_fail(1, addr >> 2, min(len(failing), 5), failing[:4], eos, abort)


# -----------------------------------------------------------------------------
# Harness with the macro model
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.group = int(dut.cfg_group_o.value)
        self.depth = int(dut.cfg_depth_o.value)
        self.read_lat = int(dut.cfg_read_lat_o.value)
        self.read_lat_max = int(dut.cfg_read_lat_max_o.value)
        self.latency = 2 * self.depth + self.read_lat_max + 3
        self.words = 2048 if self.group == TAG_GROUP else 1024
        self.bits = 72 if self.group == TAG_GROUP else 144
        self.mask = (1 << self.bits) - 1
        self.mem = {}
        self.stuck = {}
        self.reads = []
        self.cycle = 0
        self.trace = []
        self.rng = random.Random(7)

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.test_req_i.value = 0
        dut.func_ce_i.value = 0
        dut.func_we_i.value = 0
        dut.func_addr_i.value = 0
        dut.func_wdata_i.value = 0
        dut.mem_rdata_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def read_word(self, addr):
        word = self.mem.get(addr, 0)
        mask, value = self.stuck.get(addr, (0, 0))
        return (word & ~mask) | (value & mask)

    async def step(self, req=(0,) * 9, func=None):
        """Drive one cycle, let the macro answer, and record every port."""
        dut = self.dut
        dut.test_req_i.value = pack_req(*req)
        ce, we, addr, wdata = func if func else (0, 0, 0, 0)
        dut.func_ce_i.value = ce
        dut.func_we_i.value = we
        dut.func_addr_i.value = addr
        dut.func_wdata_i.value = wdata
        await Timer(500, unit="ps")

        mem = (int(dut.mem_ce_o.value), int(dut.mem_we_o.value), int(dut.mem_addr_o.value),
               int(dut.mem_wdata_o.value))
        # read data of this cycle: the read issued ReadLat cycles ago, else noise
        due = [r for r in self.reads if r[0] == self.cycle]
        rdata = due[0][1] if due else self.rng.getrandbits(self.bits)
        self.reads = [r for r in self.reads if r[0] > self.cycle]
        dut.mem_rdata_i.value = rdata
        if mem[0] and mem[1]:
            self.mem[mem[2]] = mem[3]
        elif mem[0]:
            self.reads.append((self.cycle + self.read_lat, self.read_word(mem[2])))
        await Timer(1, unit="ps")

        self.trace.append({
            "cycle": self.cycle,
            "req": req,
            "mem": mem,
            "rdata": rdata,
            "fail": int(dut.fail_o.value),
            "hold": int(dut.func_hold_o.value),
            "func_rdata": int(dut.func_rdata_o.value),
        })
        await FallingEdge(dut.clk_i)
        self.cycle += 1

    def selected(self, req):
        return req[0] == 1 and req[1] == self.group


def session_ops(bench, bg, addrs):
    """Write then read every address: w(inverse) then r(inverse) then r(not inverse)."""
    g = bench.group
    ops = []
    for a in addrs:
        ops.append((1, g, 1, 1, a, bg, 1, 0, 0))
    for a in addrs:
        ops.append((1, g, 1, 0, a, bg, 1, 0, 0))
        ops.append((1, g, 1, 0, a, bg, 0, 0, 0))
    last = ops[-1]
    ops[-1] = last[:7] + (1, 0)
    return ops


def check_reports(bench, start):
    """Every cycle's report equals the one the request L cycles earlier predicts.

    Test operations reach the macro in request order, so a shadow of the array
    written in that order gives the word each read returns.
    """
    trace = bench.trace
    L = bench.latency
    shadow = {}
    issued = []
    checked = 0
    for s in trace[start:]:
        c = s["cycle"]
        if c + L >= len(trace):
            break
        req = s["req"]
        got = trace[c + L]["fail"]
        want = 0
        if bench.selected(req):
            _, _, valid, write, addr, bg, inverse, _, _ = req
            read_word = None
            if valid and write:
                shadow[addr] = bench.mask if data_bit(bg, addr, inverse) else 0
                issued.append((1, addr, shadow[addr]))
            elif valid:
                mask, value = bench.stuck.get(addr, (0, 0))
                read_word = (shadow.get(addr, 0) & ~mask) | (value & mask)
                issued.append((0, addr, None))
            want = expected_report(req, read_word, bench.bits)
        assert got == want, f"request cycle {c}: report {got:#x}, want {want:#x}"
        checked += 1

    # the macro saw exactly the test operations, in order
    seen = [(m[1], m[2], m[3] if m[1] else None)
            for m in (t["mem"] for t in trace[start:]) if m[0]]
    assert seen[:len(issued)] == issued
    return checked


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reports(dut):
    """Faulty words give exact reports L cycles after their reads."""
    bench = Bench(dut)
    await bench.reset()
    dut._log.info("group %d depth %d read latency %d of %d: L = %d", bench.group,
                  bench.depth, bench.read_lat, bench.read_lat_max, bench.latency)
    rng = random.Random(11)
    addrs = [0, 1, 2, 3, 5, bench.words - 1, bench.words - 4] + rng.sample(range(bench.words), 40)
    # stuck bits of 1, 2, 4, 5, 6 and every I/O, some agreeing with the data
    for k, a in enumerate(addrs[:24]):
        n = [1, 2, 3, 4, 5, 6, 9, bench.bits][k % 8]
        mask = 0
        for bit in rng.sample(range(bench.bits), n):
            mask |= 1 << bit
        bench.stuck[a] = (mask, rng.getrandbits(bench.bits))
    bench.stuck[addrs[0]] = (1 << (bench.bits - 1), 0)
    start = bench.cycle
    for bg in range(4):
        for op in session_ops(bench, bg, addrs):
            await bench.step(op)
    for _ in range(bench.latency + 4):
        await bench.step()
    checked = check_reports(bench, start)
    assert checked >= 4 * 3 * len(addrs)
    fails = sum(1 for s in bench.trace if (s["fail"] >> 46) & 1)
    assert fails > 50, "too few failing reads to be a check"
    dut._log.info("%d reports checked, %d failing", checked, fails)


@cocotb.test()
async def test_other_group(dut):
    """Requests of another group give no report and leave the macro to the function."""
    bench = Bench(dut)
    await bench.reset()
    other = 0 if bench.group != 0 else 1
    rng = random.Random(3)
    start = bench.cycle
    for k in range(200):
        a = rng.randrange(bench.words)
        req = (1, other, 1, k % 2, a, k % 4, 0, int(k == 199), 0)
        func = (1, rng.getrandbits(1), rng.randrange(bench.words), rng.getrandbits(bench.bits))
        await bench.step(req, func)
        s = bench.trace[-1]
        assert s["hold"] == 0
        assert s["mem"] == func, f"cycle {s['cycle']}: macro port {s['mem']} not {func}"
        assert s["func_rdata"] == s["rdata"]
    for _ in range(bench.latency + 2):
        await bench.step(func=(0, 0, 0, 0))
    assert all(s["fail"] == 0 for s in bench.trace[start:])


@cocotb.test()
async def test_hold_window(dut):
    """Hold from the cycle after the first active request to the marker's return."""
    bench = Bench(dut)
    await bench.reset()
    g = bench.group
    L = bench.latency
    func = (1, 0, 5, 0)
    for _ in range(3):
        await bench.step(func=func)
    first = bench.cycle
    for k in range(20):
        await bench.step((1, g, 1, 0, k, 0, 0, int(k == 19), 0), func)
    last = bench.cycle - 1
    for _ in range(L + 3):
        await bench.step(func=func)
    t = bench.trace
    for s in t:
        c = s["cycle"]
        want = 1 if first + 1 <= c <= last + L else 0
        assert s["hold"] == want, f"cycle {c}: hold {s['hold']}, want {want}"
        if not want:
            assert s["mem"][0:3] == func[0:3]
        elif s["mem"][0]:
            assert s["mem"][1] == 0 and s["mem"][2] < 20, "functional access reached the macro"
    assert (t[last + L]["fail"] >> 1) & 1 == 1
    assert sum((s["fail"] >> 1) & 1 for s in t) == 1


@cocotb.test()
async def test_abort_marker(dut):
    """A lone abort marker returns after L cycles, and holds the macro until then."""
    bench = Bench(dut)
    await bench.reset()
    g = bench.group
    L = bench.latency
    await bench.step()
    c = bench.cycle
    await bench.step((1, g, 0, 0, 0, 0, 0, 1, 1))
    for _ in range(L + 3):
        await bench.step()
    t = bench.trace
    for s in t:
        want = pack_fail(eos=1, abort=1) if s["cycle"] == c + L else 0
        assert s["fail"] == want, f"cycle {s['cycle']}: report {s['fail']:#x}"
        assert s["hold"] == (1 if c + 1 <= s["cycle"] <= c + L else 0)
        assert s["mem"][0] == 0

# =============================================================================
# test_top_tap.py
# Test access port tests on the slice harness
# =============================================================================

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

from model import repair_model as rm
from model.march_model import FAULT_STUCK1, Fault, parse_program
from slice_env import CLK_PERIOD_PS, SliceEnv
from tap_states import NEXT, covering_walk
from tap_status_poll import IrqWatch, StatusPoller, StatusTimeline, model_delays

# TCK is twelve core cycles, so the two clocks keep one phase for the whole run
TCK_PERIOD_PS = 12 * CLK_PERIOD_PS

# bgw_top's IdCode, which the harness leaves at its default
IDCODE = 0x0000_0001

IR_IDCODE = 0x1
IR_REG = 0x8
IR_STATUS = 0x9
IR_BYPASS = 0xF
IR_CAPTURE = 0b0101

SHORT = parse_program("""
    up col w0
    up col r0 w1
    up col r1
""")

# -----------------------------------------------------------------------------
# TAP access
# -----------------------------------------------------------------------------
class Tracker:
    """Follows the controller state from TMS at each rising TCK edge."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.state = "TLR"
        self.events = []
        self.event = Event()
        cocotb.start_soon(self._run())

    def reset(self):
        self.state = "TLR"

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.tck_i)
            if not int(dut.trst_ni.value):
                self.state = "TLR"
                continue
            self.state = NEXT[self.state][int(dut.tms_i.value)]
            if self.state in ("UPD_DR", "CAP_DR", "UPD_IR"):
                self.events.append((self.state, self.clock.cycle))
                self.event.set()

    async def wait_for(self, state):
        count = len(self.events)
        while True:
            self.event.clear()
            for name, cycle in self.events[count:]:
                if name == state:
                    return cycle
            count = len(self.events)
            await self.event.wait()


class Tap:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        bus = JTAGBus(self.dut, signals={"tck": "tck_i", "tms": "tms_i",
                                         "tdi": "tdi_i", "tdo": "tdo_o"})
        self.jtag = JTAGDriver(bus, period=TCK_PERIOD_PS, unit="ps", logging_enabled=False)
        device = JTAGDevice(name="bgw", idcode=IDCODE, ir_len=4)
        device.add_jtag_reg("IDCODE", 32, IR_IDCODE)
        device.add_jtag_reg("REG_ACCESS", 48, IR_REG)
        device.add_jtag_reg("STATUS", 8, IR_STATUS)
        self.jtag.add_device(device)
        self.jtag.explict_ir = True
        self.tracker = Tracker(self.dut, env.mon)

    def free_run(self):
        """Keep TCK running between scans, with the controller in Run-Test/Idle.

        The driver leaves TMS high at the end of a scan, ready for Select-DR,
        so TMS is lowered here before the clock runs on.
        """
        self.jtag.tx_fsm.state = "RUN_TEST_IDLE"
        self.dut.tms_i.value = 0
        self.jtag.clock_gated = True

    async def init(self):
        """TAP reset by trst_ni, then five TMS ones from Test-Logic-Reset."""
        await self.trst(cycles=3)

    async def trst(self, cycles=3):
        dut = self.dut
        self.jtag.clock_gated = True
        await FallingEdge(dut.tck_i)
        dut.trst_ni.value = 0
        dut.tms_i.value = 1
        self.tracker.reset()
        for _ in range(cycles):
            await FallingEdge(dut.tck_i)
        dut.trst_ni.value = 1
        await self.resync()

    async def resync(self, ones=6):
        """TMS high for a few cycles so that both sides sit in Test-Logic-Reset."""
        self.jtag.tx_fsm.reset_state()
        self.jtag.rx_fsm.reset_state()
        await self.jtag.reset_fsm(ones)
        self.tracker.reset()
        self.jtag.clock_gated = True

    # -------------------------------------------------------------------------
    # Scans through the driver
    # -------------------------------------------------------------------------
    async def scan(self, name, value):
        await self.jtag.write(name, value)
        self.free_run()
        return self.jtag.ret_val

    async def reg_scan(self, addr=0, wdata=0, write=0, issue=0):
        value = (wdata & 0xFFFFFFFF) | ((addr & 0x3FFF) << 32) | (write << 46) | (issue << 47)
        out = await self.scan("REG_ACCESS", value)
        return out & 0xFFFFFFFF, (out >> 32) & 1, (out >> 33) & 1

    async def result(self, polls=50):
        """Poll until done; returns (rdata, err)."""
        for _ in range(polls):
            rdata, done, err = await self.reg_scan()
            if done:
                return rdata, err
        raise AssertionError(f"register access not done after {polls} scans")

    async def write(self, addr, data):
        await self.reg_scan(addr, data, write=1, issue=1)
        _, err = await self.result()
        return err

    async def read(self, addr):
        await self.reg_scan(addr, issue=1)
        return await self.result()

    async def status(self):
        return await self.scan("STATUS", 0) & 0xFF

    # -------------------------------------------------------------------------
    # Bit-level steps
    # -------------------------------------------------------------------------
    async def step(self, tms, tdi=0):
        """One TCK cycle: TMS and TDI set after a falling edge, TDO read at the rise.

        Returns (tdo, tdo_en) as seen just before the rising edge.
        """
        dut = self.dut
        await FallingEdge(dut.tck_i)
        dut.tms_i.value = tms
        dut.tdi_i.value = tdi
        await RisingEdge(dut.tck_i)
        tdo = dut.tdo_o.value
        tdo_en = dut.tdo_en_o.value
        tdo = int(tdo) if tdo.is_resolvable else None
        tdo_en = int(tdo_en) if tdo_en.is_resolvable else None
        return tdo, tdo_en

    def parked(self):
        """Tell the driver that the controller is in Run-Test/Idle again."""
        self.free_run()

    async def shift(self, length, value=0):
        """Shift ``length`` bits from Shift-xR, leaving in Exit1-xR; returns TDO bits."""
        out = 0
        for i in range(length):
            tdo, _ = await self.step(1 if i == length - 1 else 0, (value >> i) & 1)
            out |= (tdo or 0) << i
        return out

    async def manual_dr(self, length, values, start="RTI"):
        """DR scans without an IR scan, chained Update-DR to Select-DR.

        Starts in Run-Test/Idle or Test-Logic-Reset and ends in Run-Test/Idle.
        Returns the captured values.
        """
        lead = {"RTI": (1, 0, 0), "TLR": (0, 1, 0, 0)}[start]
        for tms in lead:
            await self.step(tms)
        captured = []
        for index, value in enumerate(values):
            captured.append(await self.shift(length, value))
            await self.step(1)
            if index == len(values) - 1:
                await self.step(0)
            else:
                for tms in (1, 0, 0):
                    await self.step(tms)
        self.parked()
        return captured


def reg_value(addr=0, wdata=0, write=0, issue=0):
    return (wdata & 0xFFFFFFFF) | ((addr & 0x3FFF) << 32) | (write << 46) | (issue << 47)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.env = SliceEnv(dut)
        self.tap = None

    async def start(self, store=None, faults=None):
        env = self.env
        await env.start()
        await env.clear_macros()
        store = store or rm.FuseStore()
        for word in range(rm.FUSE_WORDS):
            await env.fuse_write(word, store.words[word])
            await env.fuse_refuse(word, 0)
        if faults:
            await env.inject_all(faults)
        self.tap = Tap(env)
        await env.reset(tap=False)
        await env.cycles(4)
        await self.tap.init()
        return self.tap

    async def apb_at(self, write, addr, data=0):
        """APB transfer with its setup phase in the cycle after the next rising edge.

        Returns (pslverr, prdata, access cycle).
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = write
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = 0xF
        await FallingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        access = self.env.mon.cycle
        # The transfer ends at the first rising edge that sees pready, so the
        # response is sampled at that edge and the access phase ends there.
        for _ in range(10_000):
            await RisingEdge(dut.clk_i)
            if int(dut.apb_pready.value):
                break
        err = int(dut.apb_pslverr.value)
        rdata = dut.apb_prdata.value
        rdata = rdata.to_unsigned() if rdata.is_resolvable else None
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return err, rdata, access


def report(problems, limit=25):
    assert not problems, f"{len(problems)} problems:\n  " + "\n  ".join(problems[:limit])

def part(name, limit_us):
    """Register a test of one part; +tap_part=NAME runs only that part's tests.

    limit_us is the test's watchdog in simulated time, about twice what the
    test takes on the design, so that a design that stops answering fails the
    test instead of polling on.
    """
    chosen = cocotb.plusargs.get("tap_part")

    def decorate(function):
        if chosen is None or chosen == name:
            return cocotb.test(timeout_time=limit_us, timeout_unit="us")(function)
        return function

    return decorate



def stuck(row, io):
    return Fault(FAULT_STUCK1, row, 4 * io)


# -----------------------------------------------------------------------------
# Identification and bypass
# -----------------------------------------------------------------------------
@part("main", limit_us=50)
async def test_idcode_bypass_capture(dut):
    """IDCODE after reset, the IR capture value, BYPASS and unused codes."""
    bench = Bench(dut)
    tap = await bench.start()
    problems = []

    # a DR scan straight after reset reads IDCODE
    value, = await tap.manual_dr(32, [0], start="TLR")
    if value != IDCODE:
        problems.append(f"IDCODE after reset 0x{value:08x}, expected 0x{IDCODE:08x}")

    # IR capture: 0101 comes out first, then the bits shifted in
    for tms in (1, 1, 0, 0):
        await tap.step(tms)
    shifted_in = [1, 1, 1, 1, 0, 0, 0, 1]
    out = []
    for i, tdi in enumerate(shifted_in):
        tdo, _ = await tap.step(1 if i == len(shifted_in) - 1 else 0, tdi)
        out.append(tdo)
    for tms in (1, 0):
        await tap.step(tms)
    tap.parked()
    captured = sum((b or 0) << i for i, b in enumerate(out[:4]))
    if captured != IR_CAPTURE:
        problems.append(f"IR capture {captured:04b}, expected {IR_CAPTURE:04b}")
    if out[4:] != shifted_in[:4]:
        problems.append(f"IR shift path returned {out[4:]}, expected {shifted_in[:4]}")

    # the instruction now held is 1000 (the last four bits in), REG_ACCESS
    out, = await tap.manual_dr(48, [0])
    if (out >> 32) & 1 != 1 or out >> 34:
        problems.append(f"DR capture 0x{out:012x} after shifting 1000 into IR is not "
                        "REG_ACCESS's capture with done")

    # BYPASS and codes without a register of their own are one bit, capturing 0
    for code in (IR_BYPASS, 0x0, 0x2, 0x7, 0xA, 0xE):
        name = "BYPASS" if code == IR_BYPASS else f"CODE{code:X}"
        if code != IR_BYPASS:
            tap.jtag.active_device.add_jtag_reg(name, 1, code)
        await tap.scan(name, 0)
        # a one-bit register returns the pattern one cycle late behind a captured 0
        pattern = 0b01001101
        out, = await tap.manual_dr(8, [pattern])
        if out != (pattern << 1) & 0xFF:
            problems.append(f"IR {code:04b}: DR returned 0b{out:08b} for 0b{pattern:08b}, "
                            "expected one-bit bypass capturing 0")

    # IDCODE again by instruction, and after five TMS ones
    value = await tap.scan("IDCODE", 0)
    if value & 0xFFFFFFFF != IDCODE:
        problems.append(f"IDCODE by instruction 0x{value:08x}")
    await tap.scan("BYPASS", 0)
    for _ in range(5):
        await tap.step(1)
    value, = await tap.manual_dr(32, [0], start="TLR")
    if value != IDCODE:
        problems.append(f"IDCODE after five TMS ones 0x{value:08x}")
    report(problems)


# -----------------------------------------------------------------------------
# Controller states
# -----------------------------------------------------------------------------
@part("main", limit_us=50)
async def test_state_walk(dut):
    """Every state and transition, with TDO enabled only in the two shift states."""
    bench = Bench(dut)
    tap = await bench.start()
    problems = []

    # from Test-Logic-Reset, tdi held at 1 so that every IR update selects BYPASS
    walk, _ = covering_walk("TLR")
    state = "TLR"
    visited = {"TLR"}
    for i, tms in enumerate(walk):
        _, tdo_en = await tap.step(tms, 1)
        shifting = state in ("SHIFT_DR", "SHIFT_IR")
        if tdo_en != int(shifting):
            problems.append(f"step {i} in {state}: tdo_en_o {tdo_en}, expected {int(shifting)}")
        state = NEXT[state][tms]
        visited.add(state)
    if len(visited) != 16:
        problems.append(f"walk visited {len(visited)} states")
    for _ in range(5):
        await tap.step(1)

    # shifts split by Pause-DR and Pause-IR keep their bits
    path_ir = [0, 1, 1, 0, 0]
    for tms in path_ir:
        await tap.step(tms)
    code = IR_IDCODE
    out = []
    for i in range(4):
        tdo, _ = await tap.step(1 if i in (1, 3) else 0, (code >> i) & 1)
        out.append(tdo)
        if i == 1:
            for tms in (0, 0, 1, 0):
                _, tdo_en = await tap.step(tms)
                if tdo_en:
                    problems.append("tdo_en_o high in Pause-IR or Exit2-IR")
    await tap.step(1)
    if sum((b or 0) << i for i, b in enumerate(out)) != IR_CAPTURE:
        problems.append(f"IR capture through Pause-IR {out}")
    for tms in (1, 0, 0):
        await tap.step(tms)
    bits = []
    for i in range(32):
        tdo, _ = await tap.step(1 if i in (9, 31) else 0)
        bits.append(tdo)
        if i == 9:
            for tms in (0, 0, 0, 1, 0):
                await tap.step(tms)
    for tms in (1, 0):
        await tap.step(tms)
    tap.parked()
    value = sum((b or 0) << i for i, b in enumerate(bits))
    if value != IDCODE:
        problems.append(f"IDCODE through Pause-DR 0x{value:08x}")

    # Capture-IR, Exit1-IR, Update-IR without a shift loads the capture value (bypass)
    for tms in (1, 1, 0, 1, 1, 0):
        await tap.step(tms)
    for tms in (1, 0, 0):
        await tap.step(tms)
    out = []
    for i, tdi in enumerate([1, 1, 0]):
        tdo, _ = await tap.step(1 if i == 2 else 0, tdi)
        out.append(tdo)
    for tms in (1, 0):
        await tap.step(tms)
    tap.parked()
    if out != [0, 1, 1]:
        problems.append(f"after an unshifted IR update DR returned {out}, "
                        "expected bypass [0, 1, 1]")
    report(problems)


# -----------------------------------------------------------------------------
# Tester flow through the TAP alone
# -----------------------------------------------------------------------------
@part("main", limit_us=500)
async def test_tester_flow(dut):
    """Program, run with repair, read results, program fuses and reload, all by TAP."""
    group = 4
    faults = {33: [stuck(12, 1), stuck(12, 2)], 36: [stuck(3, 50), stuck(9, 50)]}
    bench = Bench(dut)
    tap = await bench.start(faults=faults)
    env = bench.env
    regs = env.regs
    problems = []
    image = rm.RepairImage()
    store = rm.FuseStore()

    async def wait_idle(limit=400):
        for _ in range(limit):
            status = await tap.status()
            if not status & 1:
                return status
        raise AssertionError("BUSY never cleared in the TAP status register")

    async def check(name, err):
        if err:
            problems.append(f"{name}: TAP access ended with error")

    await check("FUSE_LOAD", await tap.write(regs.CMD_OFFSET, regs.CMD_FUSE_LOAD))
    image.fuse_load(store)
    status = await wait_idle()
    for index, element in enumerate(SHORT):
        await check(f"ELEM{index}", await tap.write(regs.ELEM_OFFSET(index), element.to_word()))
    await check("PROG_LEN", await tap.write(regs.PROG_LEN_OFFSET, len(SHORT) - 1))
    await check("BG_MASK", await tap.write(regs.BG_MASK_OFFSET, 1))
    await check("GROUP_MASK", await tap.write(regs.GROUP_MASK_OFFSET, 1 << group))
    await check("CTRL", await tap.write(regs.CTRL_OFFSET, regs.CTRL_REPAIR_EN))
    for index, element in enumerate(SHORT):
        rdata, err = await tap.read(regs.ELEM_OFFSET(index))
        if err or rdata != element.to_word():
            problems.append(f"ELEM{index} read back 0x{rdata:08x} err {err}")
    await check("RUN", await tap.write(regs.CMD_OFFSET, regs.CMD_RUN))
    status = await wait_idle(2000)
    want_status = 0b0000_1110
    if status != want_status:
        problems.append(f"TAP status after the run 0b{status:08b}, expected 0b{want_status:08b}")
    image.apply(33, rows=[12])
    image.apply(36, ios=[50])
    for macro in range(group * 8, group * 8 + 8):
        image.macros[macro].outcome = rm.RES_NO_FAULT

    async def read_windows(label, fused_outcome):
        wanted = [(m, k) for m in (33, 36) for k in range(8)]
        wanted += [(m, 0) for m in range(group * 8, group * 8 + 8) if m not in (33, 36)]
        results = []
        for macro, word in wanted:
            _, done, _ = await tap.reg_scan(regs.WIN_OFFSET(macro, word), issue=1)
            if not done:
                problems.append(f"{label}: capture before window read of {macro} not done")
            rdata, err = await tap.result()
            results.append((macro, word, rdata, err))
        for macro, word, rdata, err in results:
            want = image.window(macro, word)
            outcome = (rdata >> 24) & 7
            allowed = fused_outcome(macro)
            if err or (rdata & ~(7 << 24)) != (want & ~(7 << 24)) or outcome not in allowed:
                problems.append(f"{label}: window {macro}.{word} 0x{rdata:08x} err {err}, "
                                f"expected 0x{want & ~(7 << 24):08x} with outcome {allowed}")

    await read_windows("after run", lambda m: {1, 2} if m in (33, 36) else {1})
    summary, err = await tap.read(regs.SUMMARY_OFFSET)
    if err or summary & 0x7 != 0x3:
        problems.append(f"SUMMARY by TAP 0x{summary:08x} err {err}")

    await check("FUSE_PROGRAM", await tap.write(regs.CMD_OFFSET, regs.CMD_FUSE_PROGRAM))
    expected = rm.fuse_program(image, store)
    assert expected.error == rm.ERR_NONE and len(expected.entries) == 2
    status = await wait_idle()
    if status & 0x10:
        problems.append(f"TAP status after programming 0b{status:08b}")
    got = [await env.fuse_read(w) for w in range(rm.FUSE_WORDS)]
    for w in range(rm.FUSE_WORDS):
        if got[w] != store.words[w]:
            problems.append(f"fuse word {w}: 0x{got[w]:08x}, expected 0x{store.words[w]:08x}")

    await check("FUSE_LOAD", await tap.write(regs.CMD_OFFSET, regs.CMD_FUSE_LOAD))
    image.fuse_load(store)
    status = await wait_idle()
    error, err = await tap.read(regs.ERROR_OFFSET)
    if err or error:
        problems.append(f"ERROR after reload 0x{error:08x} err {err}")
    await read_windows("after reload", lambda m: {0})
    report(problems)


# -----------------------------------------------------------------------------
# APB and TAP on one register
# -----------------------------------------------------------------------------
async def meet(bench, tap_write, tap_addr, tap_data, apb_write, apb_addr, apb_data, offset):
    """TAP access and an APB access ``offset`` core cycles after its Update-DR.

    Returns (tap rdata, tap err, apb err, apb rdata, apb access cycle, update cycle).
    """
    tap = bench.tap
    value = reg_value(tap_addr, tap_data, write=tap_write, issue=1)
    scan = cocotb.start_soon(tap.scan("REG_ACCESS", value))
    update = await tap.tracker.wait_for("UPD_DR")
    if offset:
        await ClockCycles(bench.dut.clk_i, offset)
    apb_err, apb_rdata, access = await bench.apb_at(apb_write, apb_addr, apb_data)
    await scan
    tap_rdata, tap_err = await tap.result()
    return tap_rdata, tap_err, apb_err, apb_rdata, access, update


@part("reset", limit_us=400)
async def test_apb_tap_same_register(dut):
    """APB and TAP on one register around the same cycle, each with its own response."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []
    tap_value, apb_value = 0x0AAAA, 0x15555
    finals = []
    for offset in range(0, 28, 2):
        await env.write("GROUP_MASK", 0x1FFFF)
        _, tap_err, apb_err, _, access, update = await meet(
            bench, 1, regs.GROUP_MASK_OFFSET, tap_value, 1, regs.GROUP_MASK_OFFSET, apb_value,
            offset)
        final = await env.read("GROUP_MASK")
        if tap_err or apb_err:
            problems.append(f"offset {offset}: TAP err {tap_err}, PSLVERR {apb_err}")
        if final not in (tap_value, apb_value):
            problems.append(f"offset {offset}: GROUP_MASK 0x{final:05x} is neither write")
        finals.append((offset, access - update, final))
    dut._log.info("APB offset, access minus update, GROUP_MASK: %s",
                  [(o, d, hex(f)) for o, d, f in finals])
    order = ["T" if f == tap_value else "A" for _, _, f in finals]
    text = "".join(order)
    if "AT" in text or "A" not in text or "T" not in text:
        problems.append(f"last writer by APB offset {text}: expected TAP last for early APB "
                        f"accesses and APB last for late ones ({finals})")

    # a read by each port meets a write by the other
    reads = []
    for offset in range(0, 28, 2):
        await env.write("GROUP_MASK", 0x1FFFF)
        _, tap_err, apb_err, apb_rdata, access, update = await meet(
            bench, 1, regs.GROUP_MASK_OFFSET, tap_value, 0, regs.GROUP_MASK_OFFSET, 0, offset)
        if tap_err or apb_err or apb_rdata not in (0x1FFFF, tap_value):
            problems.append(f"APB read at offset {offset}: 0x{apb_rdata or 0:05x} "
                            f"PSLVERR {apb_err}, TAP err {tap_err}")
        reads.append("T" if apb_rdata == tap_value else "O")
    text = "".join(reads)
    if "TO" in text:
        problems.append(f"APB read saw the TAP write and later missed it: {text}")

    # two commands: exactly one is taken, the other refused as busy
    switch = next((i for i, o in enumerate(order) if o == "A"), len(order))
    for offset in sorted({max(0, 2 * switch - 2), 2 * switch, 2 * switch + 2}):
        _, tap_err, apb_err, _, _, _ = await meet(
            bench, 1, regs.CMD_OFFSET, regs.CMD_FUSE_LOAD, 1, regs.CMD_OFFSET,
            regs.CMD_FUSE_LOAD, offset)
        status = await env.status()
        if tap_err + apb_err != 1:
            problems.append(f"two FUSE_LOAD commands at offset {offset}: TAP err {tap_err}, "
                            f"PSLVERR {apb_err}, expected exactly one refused "
                            f"(STATUS 0x{status:08x} after both)")
        await env.command(regs.CMD_ABORT)
        await env.wait_idle()
    report(problems)


# -----------------------------------------------------------------------------
# Core reset and TAP accesses
# -----------------------------------------------------------------------------
@part("reset", limit_us=600)
async def test_dr8_core_reset_release(dut):
    """TAP writes just before and after the core reset's release have one outcome."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []

    # capture-to-update distance of a REG_ACCESS scan, in core cycles
    scan = cocotb.start_soon(tap.scan("REG_ACCESS", 0))
    capture = await tap.tracker.wait_for("CAP_DR")
    update = await tap.tracker.wait_for("UPD_DR")
    await scan
    distance = update - capture

    outcomes = []
    for shift in (-60, -12, -2, 0, 2, 6, 12, 24, 36, 48, 60, 96):
        value = 0x100 | (shift & 0xFF)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        scan = cocotb.start_soon(tap.scan("REG_ACCESS",
                                          reg_value(regs.GROUP_MASK_OFFSET, value, 1, 1)))
        capture = await tap.tracker.wait_for("CAP_DR")
        waiter = cocotb.start_soon(tap.tracker.wait_for("UPD_DR"))
        release_at = capture + distance - shift
        while env.mon.cycle < release_at:
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        release = env.mon.cycle
        update = await waiter
        await scan
        _, err = await tap.result()
        await env.cycles(8)
        final = await env.read("GROUP_MASK")
        seen = update - release
        outcomes.append((shift, seen, err, final))
        if err and final != 0x1FFFF:
            problems.append(f"update {seen} cycles after release: error, "
                            f"yet GROUP_MASK 0x{final:05x}")
        if not err and final != value:
            problems.append(f"update {seen} cycles after release: ok, yet GROUP_MASK 0x{final:05x}")
        # The request is raised on the rising TCK edge that leaves Update-DR,
        # one TCK period after the state is entered.
        raised = seen + TCK_PERIOD_PS // CLK_PERIOD_PS
        if raised <= 0 and not err:
            problems.append(f"request raised {-raised} cycles before release completed "
                            "without error")
        if seen >= 12 and err:
            problems.append(f"update {seen} cycles after release ended with error")
    dut._log.info("update-minus-release, err: %s", [(o[1], o[2]) for o in outcomes])

    # the design review case: a command written right after the release
    for shift in (-2, 0, 2, 4, 6, 12):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        scan = cocotb.start_soon(tap.scan("REG_ACCESS",
                                          reg_value(regs.CMD_OFFSET, regs.CMD_FUSE_LOAD, 1, 1)))
        capture = await tap.tracker.wait_for("CAP_DR")
        waiter = cocotb.start_soon(tap.tracker.wait_for("UPD_DR"))
        while env.mon.cycle < capture + distance - shift:
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        release = env.mon.cycle
        update = await waiter
        await scan
        _, err = await tap.result()
        status = await env.status()
        started = bool(status & (regs.STATUS_BUSY | regs.STATUS_DONE))
        if err == started:
            problems.append(f"CMD write {update - release} cycles after release: TAP err {err}, "
                            f"command started {started} (STATUS 0x{status:08x})")
        if started:
            await env.command(regs.CMD_ABORT)
            await env.wait_idle()
    report(problems)


@part("reset", limit_us=100)
async def test_done_rule_and_pending_reset(dut):
    """An access pending in a core reset ends in error; an update without done is ignored."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    _, done, _ = await tap.reg_scan(regs.GROUP_MASK_OFFSET, 0x00AAA, write=1, issue=1)
    if not done:
        problems.append("capture before the first access did not show done")
    _, done, _ = await tap.reg_scan(regs.GROUP_MASK_OFFSET, 0x00555, write=1, issue=1)
    if done:
        problems.append("access pending in a core reset read as done")
    _, done, _ = await tap.reg_scan()
    if done:
        problems.append("access pending in a core reset read as done on a later scan")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    rdata, err = await tap.result()
    if not err:
        problems.append("access pending in a core reset completed without error")
    await env.cycles(8)
    final = await env.read("GROUP_MASK")
    if final != 0x1FFFF:
        problems.append(f"GROUP_MASK 0x{final:05x}: the pending or the ignored write landed")

    # after done, an issue lands, and a scan without issue does nothing
    err = await tap.write(regs.GROUP_MASK_OFFSET, 0x00F0F)
    await tap.reg_scan(regs.GROUP_MASK_OFFSET, 0x000FF, write=1, issue=0)
    await env.cycles(100)
    final = await env.read("GROUP_MASK")
    if err or final != 0x00F0F:
        problems.append(f"write after done: err {err}, GROUP_MASK 0x{final:05x}")

    # chained scans, Update-DR to Select-DR: the second lands only if its capture saw done
    seen_done = set()
    for attempt in range(3):
        first, second = 0x00100 + attempt, 0x00200 + attempt
        captures = await tap.manual_dr(48, [
            reg_value(regs.GROUP_MASK_OFFSET, first, 1, 1),
            reg_value(regs.GROUP_MASK_OFFSET, second, 1, 1),
        ])
        done = (captures[1] >> 32) & 1
        seen_done.add(done)
        await tap.result()
        await env.cycles(50)
        final = await env.read("GROUP_MASK")
        if final != (second if done else first):
            problems.append(f"chained scans, capture done {done}: GROUP_MASK 0x{final:05x}")
    dut._log.info("capture of a chained scan saw done in %s", sorted(seen_done))
    report(problems)


# -----------------------------------------------------------------------------
# Design review DR-9
# -----------------------------------------------------------------------------
@part("main", limit_us=250)
async def test_dr9_window_reads(dut):
    """Interleaved APB and TAP window reads of different macros keep their macros."""
    store = rm.store_from_entries([
        rm.encode_entry(rm.KIND_ROW, 12, 101), rm.encode_entry(rm.KIND_IO, 12, 17),
        rm.encode_entry(rm.KIND_ROW, 130, 402), rm.encode_entry(rm.KIND_IO, 130, 66),
        rm.encode_entry(rm.KIND_ROW, 130, 403),
    ])
    image = rm.RepairImage()
    image.fuse_load(store)
    bench = Bench(dut)
    tap = await bench.start(store=store)
    env = bench.env
    regs = env.regs
    problems = []
    await env.fuse_load()
    for offset in range(0, 24, 3):
        for word in (0, 1, 4):
            tap_rdata, tap_err, apb_err, apb_rdata, _, _ = await meet(
                bench, 0, regs.WIN_OFFSET(130, word), 0, 0, regs.WIN_OFFSET(12, word), 0, offset)
            if tap_err or tap_rdata != image.window(130, word):
                problems.append(f"offset {offset}: TAP window 130.{word} 0x{tap_rdata:08x}, "
                                f"expected 0x{image.window(130, word):08x}")
            if apb_err or apb_rdata != image.window(12, word):
                problems.append(f"offset {offset}: APB window 12.{word} 0x{apb_rdata or 0:08x}, "
                                f"expected 0x{image.window(12, word):08x}")
    report(problems)


# -----------------------------------------------------------------------------
# Resets of one domain
# -----------------------------------------------------------------------------
@part("reset", limit_us=150)
async def test_tap_reset_alone(dut):
    """A TAP reset in mid-access and in mid-session leaves the core running."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []

    # mid-access: the write handed to the core lands, the read's response is dropped
    scan = cocotb.start_soon(
        tap.scan("REG_ACCESS", reg_value(regs.GROUP_MASK_OFFSET, 0x00C3C, 1, 1)))
    await tap.tracker.wait_for("UPD_DR")
    await scan
    await RisingEdge(dut.tck_i)
    await tap.trst(cycles=2)
    await env.cycles(20)
    final = await env.read("GROUP_MASK")
    if final != 0x00C3C:
        problems.append(f"write handed to the core before a TAP reset: GROUP_MASK 0x{final:05x}")
    scan = cocotb.start_soon(tap.scan("REG_ACCESS", reg_value(regs.ID_OFFSET, issue=1)))
    await tap.tracker.wait_for("UPD_DR")
    await scan
    await RisingEdge(dut.tck_i)
    await tap.trst(cycles=2)

    # after the reset the instruction is IDCODE, and the dropped response never shows
    value, = await tap.manual_dr(32, [0], start="TLR")
    if value != IDCODE:
        problems.append(f"IDCODE after a TAP reset 0x{value:08x}")
    rdata, done, err = await tap.reg_scan()
    for _ in range(20):
        if done:
            break
        rdata, done, err = await tap.reg_scan()
    if not done or rdata == regs.ID_VALUE or err:
        problems.append(f"after a TAP reset in mid-read: rdata 0x{rdata:08x} done {done} err {err}")

    # mid-session: the run goes on and finishes
    await env.fuse_load()
    await env.program(SHORT)
    await env.run(1 << 3, repair=False, wait=False)
    await env.cycles(1000)
    status = await env.status()
    if not status & regs.STATUS_BUSY:
        problems.append(f"run not busy before the TAP reset (0x{status:08x})")
    await tap.trst(cycles=4)
    status = await env.wait_idle()
    if not status & regs.STATUS_DONE or status & (regs.STATUS_ABORTED | regs.STATUS_ERROR):
        problems.append(f"run across a TAP reset ended with STATUS 0x{status:08x}")
    cycles = await env.read("CYCLES")
    want = 4 * 1024 + env.latency
    if cycles != want:
        problems.append(f"CYCLES {cycles} across a TAP reset, expected {want}")

    # an access in the first cycle after the TAP reset ends
    await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 0
    dut.tms_i.value = 1
    tap.tracker.reset()
    await FallingEdge(dut.tck_i)
    await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 1
    # the reset ends two rising edges after the pin, and the scan starts at the next one
    await tap.step(1)
    await tap.step(1)
    value, = await tap.manual_dr(32, [0], start="TLR")
    tap.jtag.tx_fsm.reset_state()
    tap.jtag.tx_fsm.state = "RUN_TEST_IDLE"
    if value != IDCODE:
        problems.append(f"IDCODE in the first cycle after a TAP reset 0x{value:08x}")
    err = await tap.write(regs.GROUP_MASK_OFFSET, 0x00123)
    final = await env.read("GROUP_MASK")
    if err or final != 0x00123:
        problems.append(f"write after a TAP reset: err {err}, GROUP_MASK 0x{final:05x}")
    report(problems)


async def issue_with_trst(dut, tap, addr, data, delta_ps):
    """A TAP write issued by a bit-level DR scan, with trst_ni asserted ``delta_ps`` from the
    first rising edge of clk_i after the issuing TCK edge; returns that delta's core edge time."""
    await tap.scan("REG_ACCESS", reg_value(addr, 0, 1, 0))
    last_core = [None]

    async def core_rises():
        while True:
            await RisingEdge(dut.clk_i)
            last_core[0] = round(get_sim_time("ps"))

    watch = cocotb.start_soon(core_rises())
    for tms in (1, 0, 0):
        await tap.step(tms)
    await tap.shift(48, reg_value(addr, data, 1, 1))
    await tap.step(1)
    # Update-DR: the next TCK rise issues the access
    await FallingEdge(dut.tck_i)
    dut.tms_i.value = 0
    issue = round(get_sim_time("ps")) + TCK_PERIOD_PS // 2
    behind = (issue - last_core[0]) % CLK_PERIOD_PS
    core_edge = issue + (CLK_PERIOD_PS - behind)
    watch.kill()

    async def assert_trst():
        await Timer(core_edge + delta_ps - round(get_sim_time("ps")), unit="ps")
        dut.trst_ni.value = 0
        dut.tms_i.value = 1

    task = cocotb.start_soon(assert_trst())
    await RisingEdge(dut.tck_i)
    await task
    tap.tracker.reset()
    for _ in range(2):
        await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 1
    await tap.resync()
    return core_edge


@part("reset", limit_us=60)
async def test_tap_reset_after_issue(dut):
    """A TAP reset before the first core edge after the issuing TCK edge drops the access, one
    after it leaves the access to be performed; the result scan shows done, no error, either way."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []
    for delta, performed, value in ((-1, False, 0x00A5A), (1, True, 0x005A5)):
        await env.write("GROUP_MASK", 0)
        await issue_with_trst(dut, tap, regs.GROUP_MASK_OFFSET, value, delta)
        await env.cycles(40)
        final = await env.read("GROUP_MASK")
        if (final == value) != performed:
            problems.append(f"TAP reset {delta:+d} ps from the core edge after the issue: "
                            f"GROUP_MASK 0x{final:05x}, performed expected {performed}")
        rdata, done, err = await tap.reg_scan()
        if (rdata, done, err) != (0, 1, 0):
            problems.append(f"TAP reset {delta:+d} ps: result scan rdata 0x{rdata:08x} done {done} "
                            f"err {err}")
    report(problems)


@part("reset", limit_us=50)
async def test_access_result_after_tap_reset(dut):
    """REG_ACCESS captures done, no error and zero read data after a TAP reset."""
    bench = Bench(dut)
    tap = await bench.start()
    regs = bench.env.regs
    problems = []

    # no access since the reset
    rdata, done, err = await tap.reg_scan()
    if (rdata, done, err) != (0, 1, 0):
        problems.append(f"first scan after reset: rdata 0x{rdata:08x} done {done} err {err}")

    # a completed read is kept until the next TAP reset clears it
    rdata, err = await tap.read(regs.ID_OFFSET)
    if rdata != regs.ID_VALUE or err:
        problems.append(f"read of ID: rdata 0x{rdata:08x} err {err}")
    await tap.trst(cycles=3)
    rdata, done, err = await tap.reg_scan()
    if (rdata, done, err) != (0, 1, 0):
        problems.append(f"first scan after a TAP reset that followed a read: rdata 0x{rdata:08x} "
                        f"done {done} err {err}")
    report(problems)


@part("reset", limit_us=150)
async def test_core_reset_alone(dut):
    """A core reset in mid-session with TAP traffic leaves the TAP working."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []
    await env.fuse_load()
    await env.program(SHORT)
    await env.run(1 << 2, repair=True, wait=False)

    # TAP reads of STATUS keep going while the core resets
    errors = []
    reset_done = Event()

    async def core_reset():
        await env.cycles(1500)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await env.cycles(40)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        # an APB access in the first cycle after the reset ends
        data, err = await env.apb_read(regs.ID_OFFSET)
        if err or data != regs.ID_VALUE:
            problems.append(f"first APB access after core reset: 0x{data or 0:08x} err {err}")
        reset_done.set()

    cocotb.start_soon(core_reset())
    for _ in range(12):
        rdata, err = await tap.read(regs.STATUS_OFFSET)
        errors.append((err, rdata))
        if reset_done.is_set():
            break
    await reset_done.wait()

    # the instruction survived: a DR scan without IR shift is still REG_ACCESS
    value, = await tap.manual_dr(48, [0])
    if (value >> 32) & 1 != 1 or value >> 34:
        problems.append(f"DR scan after core reset 0x{value:012x} is not REG_ACCESS's capture")
    rdata, err = await tap.read(regs.STATUS_OFFSET)
    if err or rdata & (regs.STATUS_BUSY | regs.STATUS_IMAGE_VALID):
        problems.append(f"STATUS by TAP after core reset 0x{rdata:08x} err {err}")
    status = await tap.status()
    if status & 0b1001:
        problems.append(f"TAP status register after core reset 0b{status:08b}")
    err = await tap.write(regs.GROUP_MASK_OFFSET, 0x00321)
    final = await env.read("GROUP_MASK")
    if err or final != 0x00321:
        problems.append(f"TAP write after core reset: err {err}, GROUP_MASK 0x{final:05x}")
    dut._log.info("STATUS reads around the core reset: %s", errors)
    report(problems)


# -----------------------------------------------------------------------------
# Status word across the clock crossing
# -----------------------------------------------------------------------------
STATUS_PROGRAM = parse_program("""
    up col w0
""")

# Status words of the interface specification: BUSY, DONE, PASS and IMAGE_VALID
# from bit 0 up
WORD_LOADED = 0b0000_1010
WORD_RUNNING = 0b0000_1001
WORD_PASSED = 0b0000_1110
WORD_RESET = 0


@part("status", limit_us=300)
async def test_status_word_at_run_end(dut):
    """STATUS polled through the TAP while runs start and end, across a TAP reset and a core
    reset: every capture is a word that the status held within the capture's age window."""
    bench = Bench(dut)
    tap = await bench.start()
    env = bench.env
    regs = env.regs
    problems = []
    clk_ps = CLK_PERIOD_PS

    def now():
        return round(get_sim_time("ps"))

    await env.fuse_load()
    await env.program(STATUS_PROGRAM)
    await env.write("GROUP_MASK", 1)
    await env.write("CTRL", 0)
    await env.write("IRQ_STATUS", 0xFFFFFFFF)
    await env.write("IRQ_ENABLE", regs.IRQ_DONE)
    status = await env.status()
    assert status & 0x3F == WORD_LOADED, f"STATUS 0x{status:08x} after FUSE_LOAD"
    timeline = StatusTimeline(WORD_LOADED, TCK_PERIOD_PS, clk_ps)
    irq = IrqWatch(dut)

    await tap.scan("STATUS", 0)
    tap.free_run()
    poller = StatusPoller(dut, 8)
    poller.start()

    # Runs whose ends step across the capture period, so that some end falls
    # on each phase of the TCK edges
    period_cycles = 12 * TCK_PERIOD_PS // clk_ps
    for index in range(36):
        await poller.next_capture()
        await ClockCycles(dut.clk_i, 1 + (4 * index) % period_cycles)
        before = now()
        err, _, _ = await bench.apb_at(1, regs.CMD_OFFSET, regs.CMD_RUN)
        assert not err, f"run {index}: RUN refused"
        timeline.change(before, now(), WORD_RUNNING)
        rise = await irq.next_rise(index, 20_000)
        timeline.change(rise - 2 * clk_ps, rise, WORD_PASSED)
        await ClockCycles(dut.clk_i, 2 * period_cycles)
        await env.write("IRQ_STATUS", regs.IRQ_DONE)

    # A TAP reset alone, then STATUS captured at the earliest edge after it,
    # which must show the word the core holds
    await poller.stop()
    dut._log.info("runs: %s", timeline.summary(poller.captures))
    problems += timeline.check(poller.captures, "runs", 8)
    await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 0
    dut.tms_i.value = 1
    tap.tracker.reset()
    for _ in range(3):
        await FallingEdge(dut.tck_i)
    dut.trst_ni.value = 1
    # The reset ends at the second rising edge after the pin. The shortest path
    # to a STATUS capture follows, whose capture edge is the 13th after it.
    await tap.step(1)
    for tms in (0, 1, 1, 0, 0):
        await tap.step(tms)
    await tap.shift(4, IR_STATUS)
    await tap.step(1)
    poller = StatusPoller(dut, 8)
    poller.start()
    await poller.next_capture()
    await poller.next_capture()

    # A core reset alone in mid-polling, with the pin low for several TCK periods
    # The status clears just after edge r, the second or third rising edge
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    fall = now()
    timeline.change(fall, fall + 4 * clk_ps, WORD_RESET)
    await ClockCycles(dut.clk_i, 3 * period_cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2 * period_cycles)
    await poller.stop()
    tap.free_run()
    problems += timeline.check(poller.captures, "TAP reset and core reset", 8)

    first = poller.captures[0][1]
    if first != WORD_PASSED:
        problems.append(f"first capture after the TAP reset 0b{first:08b}, "
                        f"expected 0b{WORD_PASSED:08b}")
    if poller.captures[-1][1] != WORD_RESET:
        problems.append(f"last capture after the core reset 0b{poller.captures[-1][1]:08b}")
    delays = model_delays(dut.u_top.u_tap)
    dut._log.info("synchronizer model held back %d bits of the TAP's synchronizers", delays)
    assert delays, "no bit held back: the synchronizer model is not in place"
    report(problems)

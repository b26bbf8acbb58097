# =============================================================================
# test_regs_unit.py
# Directed register file, scheduler and boot cases
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Register map and fields of the interface specification
# -----------------------------------------------------------------------------
ID = 0x0000
CTRL = 0x0004
CMD = 0x0008
STATUS = 0x000C
ERROR = 0x0010
GROUP_MASK = 0x0014
BG_MASK = 0x0018
PROG_LEN = 0x001C
CYCLES = 0x0020
IRQ_STATUS = 0x0024
IRQ_ENABLE = 0x0028
SUMMARY = 0x002C


def elem_addr(index):
    return 0x0100 + 4 * index


def win_addr(macro, word):
    return 0x2000 + 32 * macro + 4 * word


CMD_RUN, CMD_LOAD, CMD_PROGRAM, CMD_ABORT = 1, 2, 3, 4

ST_BUSY, ST_DONE, ST_PASS, ST_IMAGE, ST_ERROR, ST_BOOT, ST_ABORTED = (
    1 << 0, 1 << 1, 1 << 2, 1 << 3, 1 << 4, 1 << 5, 1 << 6)

IRQ_DONE, IRQ_ERROR, IRQ_IRREPARABLE = 1, 2, 4
ERR_IMAGE_VALID = 2
ERR_CHAIN = 6

# Repair commands of the unit protocol
REP_LOAD, REP_PREPARE, REP_MERGE, REP_PROGRAM, REP_ABORT = range(5)
REP_NAMES = {REP_LOAD: "load", REP_PREPARE: "prepare", REP_MERGE: "merge",
             REP_PROGRAM: "program", REP_ABORT: "abort"}

# Element words of March C- from the reset program table
MARCH_C_MINUS = [0x102, 0xC0A, 0x60A, 0xC0B, 0x60B, 0x002]

# One element of one read, column fast
ONE_READ = 0x002

# Fail report latency of the testbench return path, and of the collection model
RETURN_LAT = 8
COLLECT_LAT = 3
DATA_WORDS = 1024
TAG_WORDS = 2048


def group_words(group):
    return TAG_WORDS if group == 16 else DATA_WORDS


# -----------------------------------------------------------------------------
# Test request fields
# -----------------------------------------------------------------------------
def req_fields(word):
    return {
        "active": (word >> 23) & 1,
        "group": (word >> 18) & 0x1F,
        "valid": (word >> 17) & 1,
        "eos": (word >> 1) & 1,
        "abort": word & 1,
    }


def rep_status(err=0, code=0, entry=0, new_spares=0, irreparable=0, any_fault=0):
    return ((err << 15) | (code << 11) | (entry << 3) | (new_spares << 2)
            | (irreparable << 1) | any_fault)


# -----------------------------------------------------------------------------
# Environment: collection banks, analyzers and repair unit
# -----------------------------------------------------------------------------
class Env:
    """Models the units around the register file from their protocols."""

    def __init__(self, dut, merge_status=None, win_delay=5, image_valid=True,
                 load_status=0, program_status=0, merge_delay=0, prepare_status=None):
        self.dut = dut
        self.merge_delay = merge_delay
        self.load_status = load_status
        self.program_status = program_status
        self.merge_status = merge_status or (lambda group, count, apply: {})
        self.prepare_status = prepare_status or (lambda group, count: {})
        self.win_delay = win_delay
        self.errors = []
        self.reset()
        self.image_valid = 1 if image_valid else 0

    def reset(self):
        """State of the modeled units after a core reset."""
        self.cmds = []
        self.sessions = []
        self.first_ops = []
        self.op_counts = []
        self.markers = []
        self.closes = []
        self.abort_takes = []
        self.aborts = 0
        self.cycle = 0
        self.in_session = False
        self.merge_count = {}
        self.prepare_count = {}
        self.image_valid = 0
        # Collection banks: state and group
        self.banks = [["free", None], ["free", None]]
        self.frozen = []
        self.aborted_groups = []
        self.result = None
        self.loading = None
        # Repair unit
        self.rep_busy = None
        self.rep_wait = 0
        self.rep_pending_status = 0
        self.done_next = False
        # Window
        self.win_timer = None
        self.win_seen = []

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    # Collection bank protocol
    def prepare(self, group):
        pending = [b for b in self.banks if b[0] == "pending"]
        if pending:
            pending[0][1] = group
        else:
            free = [b for b in self.banks if b[0] == "free"]
            if not free:
                self.error("prepare without a free bank")
                return
            free[0][0] = "pending"
            free[0][1] = group
        if not any(b[0] == "open" for b in self.banks):
            for b in self.banks:
                if b[0] == "pending":
                    b[0] = "open"

    def marker(self, aborted):
        opened = [b for b in self.banks if b[0] == "open"]
        if not opened:
            self.error("marker without an open bank")
            return
        bank = opened[0]
        if aborted:
            self.aborted_groups.append(bank[1])
            bank[0] = "free"
        else:
            bank[0] = "frozen"
            self.frozen.append(bank)
        for b in self.banks:
            if b[0] == "pending":
                b[0] = "open"

    def idle_free(self):
        return int(any(b[0] in ("free", "pending") for b in self.banks))

    def analyzer_step(self):
        if self.loading is not None:
            self.loading[1] -= 1
            if self.loading[1] == 0:
                bank = self.loading[0]
                self.result = bank[1]
                bank[0] = "free"
                bank[1] = None
                self.loading = None
        elif self.result is None and self.frozen:
            self.loading = [self.frozen.pop(0), 4]

    async def run(self):
        dut = self.dut
        dut.rep_cmd_ready_i.value = 0
        dut.rep_done_i.value = 0
        dut.rep_status_i.value = 0
        dut.win_ack_i.value = 0
        dut.win_rdata_i.value = 0
        dut.idle_free_i.value = 1
        dut.image_valid_i.value = self.image_valid
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            # Outputs for this cycle
            dut.idle_free_i.value = self.idle_free()
            dut.image_valid_i.value = self.image_valid
            dut.rep_cmd_ready_i.value = int(self.rep_busy is None)
            if self.done_next:
                dut.rep_done_i.value = 1
                dut.rep_status_i.value = self.rep_pending_status
                self.done_next = False
            else:
                dut.rep_done_i.value = 0
                dut.rep_status_i.value = 0
            if self.win_timer == 0:
                dut.win_ack_i.value = 1
                macro = int(dut.win_macro_o.value)
                word = int(dut.win_word_o.value)
                dut.win_rdata_i.value = (macro << 8) | word | 0x00010000
                self.win_timer = None
            else:
                dut.win_ack_i.value = 0
            await ReadOnly()
            self.sample()

    def sample(self):
        dut = self.dut
        # Engine observation
        req = req_fields(int(dut.test_req_o.value))
        if req["valid"] and not self.in_session:
            self.first_ops.append((self.cycle, req["group"]))
            self.op_counts.append(0)
        if req["valid"]:
            self.op_counts[-1] += 1
        if req["eos"]:
            self.in_session = False
        elif req["valid"]:
            self.in_session = True
        if req["eos"]:
            self.markers.append((self.cycle, req["group"], req["abort"]))
        if int(dut.start_valid_o.value) and int(dut.start_ready_o.value):
            self.sessions.append((self.cycle, int(dut.start_group_o.value)))
        if int(dut.abort_o.value):
            self.aborts += 1
        if int(dut.u_regs.u_sched.cmd_abort_i.value):
            self.abort_takes.append(self.cycle)
        # Collection
        if int(dut.eos_o.value):
            self.closes.append(self.cycle)
            self.marker(int(dut.eos_abort_o.value))
        self.analyzer_step()
        # Repair commands
        if self.rep_busy is None and int(dut.rep_cmd_valid_o.value):
            cmd = int(dut.rep_cmd_o.value)
            group = int(dut.rep_group_o.value)
            apply = int(dut.rep_apply_o.value)
            self.cmds.append((REP_NAMES[cmd], group, apply))
            self.rep_busy = (cmd, group, apply)
            self.rep_wait = {REP_LOAD: 20, REP_PROGRAM: 12, REP_PREPARE: 3,
                             REP_MERGE: 2 + self.merge_delay, REP_ABORT: 2}[cmd]
            if cmd == REP_ABORT:
                if group not in self.aborted_groups:
                    self.error(f"abort of group {group} without an aborted bank")
                else:
                    self.aborted_groups.remove(group)
        elif self.rep_busy is not None:
            cmd, group, apply = self.rep_busy
            if cmd == REP_MERGE and self.rep_wait == 2:
                # Merge waits for the analysis result of its group
                if self.result is None:
                    return self.window_step()
                if self.result != group:
                    self.error(f"merge of group {group} got the result of {self.result}")
                self.result = None
            self.rep_wait -= 1
            if self.rep_wait == 0:
                status = 0
                if cmd == REP_PREPARE:
                    count = self.prepare_count.get(group, 0)
                    self.prepare_count[group] = count + 1
                    fields = self.prepare_status(group, count)
                    # A failed chain update ends the preparation before any
                    # bank is opened
                    if not fields.get("err"):
                        self.prepare(group)
                    status = rep_status(**fields)
                elif cmd == REP_LOAD:
                    self.image_valid = 1
                    status = self.load_status
                elif cmd == REP_PROGRAM:
                    status = self.program_status
                elif cmd == REP_MERGE:
                    count = self.merge_count.get(group, 0)
                    self.merge_count[group] = count + 1
                    status = rep_status(**self.merge_status(group, count, apply))
                self.rep_pending_status = status
                self.done_next = True
                self.rep_busy = None
        self.window_step()

    def window_step(self):
        dut = self.dut
        if int(dut.win_req_o.value) and self.win_timer is None and not int(dut.win_ack_i.value):
            self.win_seen.append((int(dut.win_macro_o.value), int(dut.win_word_o.value)))
            self.win_timer = self.win_delay
        elif self.win_timer is not None and self.win_timer > 0:
            self.win_timer -= 1


# -----------------------------------------------------------------------------
# Port drivers
# -----------------------------------------------------------------------------
class Apb:
    def __init__(self, dut):
        self.dut = dut

    async def access(self, addr, wdata=None, strb=0xF):
        """Setup and access phase; returns read data, error and wait states."""
        dut = self.dut
        write = wdata is not None
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = wdata if write else 0
        dut.pstrb_i.value = strb if write else 0
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.pready_o.value):
                rdata = int(dut.prdata_o.value)
                err = int(dut.pslverr_o.value)
                break
            await RisingEdge(dut.clk_i)
            waits += 1
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        return rdata, err, waits

    async def read(self, addr):
        rdata, err, _ = await self.access(addr)
        assert err == 0, f"read of {addr:#06x} failed"
        return rdata

    async def write(self, addr, data):
        _, err, _ = await self.access(addr, data)
        assert err == 0, f"write of {addr:#06x} failed"


class Tap:
    def __init__(self, dut):
        self.dut = dut

    async def access(self, addr, wdata=None):
        dut = self.dut
        dut.tap_valid_i.value = 1
        dut.tap_write_i.value = int(wdata is not None)
        dut.tap_addr_i.value = addr
        dut.tap_wdata_i.value = wdata if wdata is not None else 0
        while True:
            await ReadOnly()
            if int(dut.tap_ready_o.value):
                rdata = int(dut.tap_rdata_o.value)
                err = int(dut.tap_err_o.value)
                break
            await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        dut.tap_valid_i.value = 0
        return rdata, err


async def setup(dut, boot=False, **env_args):
    dut.rst_ni.value = 0
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.paddr_i.value = 0
    dut.pwdata_i.value = 0
    dut.pstrb_i.value = 0
    dut.tap_valid_i.value = 0
    dut.tap_write_i.value = 0
    dut.tap_addr_i.value = 0
    dut.tap_wdata_i.value = 0
    dut.boot_en_i.value = int(boot)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    env = Env(dut, **env_args)
    cocotb.start_soon(env.run())
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    return env


async def release(dut):
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def wait_idle(dut, apb, limit):
    for _ in range(limit):
        status = await apb.read(STATUS)
        if not status & ST_BUSY:
            return status
        for _ in range(50):
            await RisingEdge(dut.clk_i)
    raise AssertionError("block stayed busy")


def check_env(env):
    assert not env.errors, "\n".join(env.errors[:10])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, reserved bits read zero."""
    env = await setup(dut, image_valid=False)
    await release(dut)
    apb = Apb(dut)
    assert await apb.read(ID) == 0x42475701
    assert await apb.read(CTRL) == 0x1
    assert await apb.read(CMD) == 0
    assert await apb.read(STATUS) == 0
    assert await apb.read(ERROR) == 0
    assert await apb.read(GROUP_MASK) == 0x1FFFF
    assert await apb.read(BG_MASK) == 0x1
    assert await apb.read(PROG_LEN) == 0x5
    assert await apb.read(CYCLES) == 0
    assert await apb.read(IRQ_STATUS) == 0
    assert await apb.read(IRQ_ENABLE) == 0
    assert await apb.read(SUMMARY) == 0
    for index, word in enumerate(MARCH_C_MINUS):
        assert await apb.read(elem_addr(index)) == word, f"ELEM {index}"
    await apb.write(GROUP_MASK, 0xFFFFFFFF)
    assert await apb.read(GROUP_MASK) == 0x1FFFF
    await apb.write(elem_addr(7), 0xFFFFFFFF)
    assert await apb.read(elem_addr(7)) == 0x00FFFF3F
    await apb.write(CTRL, 0xFFFFFFFE)
    assert await apb.read(CTRL) == 0
    _, _, waits = await apb.access(STATUS)
    assert waits == 1, f"ordinary read with {waits} wait states, expected one"
    _, _, waits = await apb.access(GROUP_MASK, 0x3)
    assert waits == 1, f"ordinary write with {waits} wait states, expected one"
    check_env(env)


@cocotb.test()
async def test_access_errors(dut):
    """Every PSLVERR case of the command rules changes nothing."""
    env = await setup(dut, image_valid=False)
    await release(dut)
    apb = Apb(dut)
    cases = [
        (0x0030, None), (0x00FC, None), (0x0140, None), (0x1FFC, None),
        (0x0006, None), (ID, 1), (STATUS, 1), (ERROR, 1), (CYCLES, 1),
        (SUMMARY, 1), (win_addr(3, 0), 1), (win_addr(136, 0), None),
        (CMD, 0), (CMD, 5), (CMD, 0x101),
    ]
    for addr, data in cases:
        rdata, err, _ = await apb.access(addr, data)
        assert err == 1, f"{addr:#06x} {data} not refused"
        assert rdata == 0
    _, err, _ = await apb.access(BG_MASK, 0x3, strb=0x1)
    assert err == 1
    assert await apb.read(BG_MASK) == 0x1
    assert await apb.read(ERROR) == 0
    assert await apb.read(IRQ_STATUS) == 0

    # Run and programming refused while the image is not valid
    await apb.write(IRQ_ENABLE, IRQ_ERROR)
    assert int(dut.irq_o.value) == 0
    for code in (CMD_RUN, CMD_PROGRAM):
        _, err, _ = await apb.access(CMD, code)
        assert err == 1
        assert await apb.read(ERROR) & 0xF == ERR_IMAGE_VALID
        status = await apb.read(STATUS)
        assert status & ST_ERROR and not status & ST_BUSY
        assert await apb.read(IRQ_STATUS) == IRQ_ERROR
        await ReadOnly()
        assert int(dut.irq_o.value) == 1
        await RisingEdge(dut.clk_i)
        await apb.write(IRQ_STATUS, IRQ_ERROR)
        assert await apb.read(IRQ_STATUS) == 0
        await ReadOnly()
        assert int(dut.irq_o.value) == 0
        await RisingEdge(dut.clk_i)
    # Abort while idle has no effect
    await apb.write(CMD, CMD_ABORT)
    assert await apb.read(STATUS) & (ST_BUSY | ST_ABORTED | ST_DONE) == 0
    assert env.cmds == []
    check_env(env)


@cocotb.test()
async def test_window_reads(dut):
    """Window reads wait for the repair unit; APB and TAP use their own macro."""
    env = await setup(dut, win_delay=6)
    await release(dut)
    apb = Apb(dut)
    tap = Tap(dut)
    rdata, err, waits = await apb.access(win_addr(5, 3))
    assert err == 0 and rdata == 0x00010503
    assert 1 <= waits <= 15, f"{waits} wait states"
    rdata, err, waits = await apb.access(win_addr(135, 7))
    assert err == 0 and rdata == 0x00018707
    assert waits <= 15

    # Interleaved APB and TAP reads of different macros
    results = {}

    async def tap_reads():
        for macro in (130, 131, 132):
            results[("tap", macro)] = await tap.access(win_addr(macro, 2))

    task = cocotb.start_soon(tap_reads())
    for macro in (12, 13, 14):
        rdata, err, waits = await apb.access(win_addr(macro, 1))
        results[("apb", macro)] = (rdata, err)
        assert waits <= 29
    await task
    for macro in (12, 13, 14):
        assert results[("apb", macro)] == ((macro << 8) | 1 | 0x10000, 0)
    for macro in (130, 131, 132):
        assert results[("tap", macro)] == ((macro << 8) | 2 | 0x10000, 0)
    _, err = await tap.access(win_addr(140, 0))
    assert err == 1
    _, err = await tap.access(win_addr(1, 0), 5)
    assert err == 1
    check_env(env)


@cocotb.test()
async def test_apb_tap_meet(dut):
    """An APB and a TAP write in the same cycle: APB first, TAP lands last."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    tap = Tap(dut)
    await RisingEdge(dut.clk_i)
    # The TAP request rises with the APB access phase
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = GROUP_MASK
    dut.pwdata_i.value = 0x00AA
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    dut.tap_valid_i.value = 1
    dut.tap_write_i.value = 1
    dut.tap_addr_i.value = GROUP_MASK
    dut.tap_wdata_i.value = 0x0055
    # The APB write is performed in the first cycle of its access phase
    await ReadOnly()
    assert int(dut.pready_o.value) == 0 and int(dut.pslverr_o.value) == 0
    assert int(dut.tap_ready_o.value) == 0
    await RisingEdge(dut.clk_i)
    # APB completes while the TAP write is performed, answered in the next cycle
    await ReadOnly()
    assert int(dut.pready_o.value) == 1 and int(dut.pslverr_o.value) == 0
    assert int(dut.tap_ready_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    await ReadOnly()
    assert int(dut.pready_o.value) == 0
    assert int(dut.tap_ready_o.value) == 1 and int(dut.tap_err_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.tap_valid_i.value = 0
    assert await apb.read(GROUP_MASK) == 0x0055
    rdata, err = await tap.access(GROUP_MASK)
    assert (rdata, err) == (0x0055, 0)
    _, err = await tap.access(0x0044)
    assert err == 1
    check_env(env)


async def program_one_read(apb):
    await apb.write(elem_addr(0), ONE_READ)
    await apb.write(PROG_LEN, 0)


@cocotb.test()
async def test_run_cycles(dut):
    """A run over two groups back to back, with the cycle count."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(GROUP_MASK, (1 << 3) | (1 << 16))
    await apb.write(IRQ_ENABLE, IRQ_DONE)
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 200)
    assert status & ST_DONE and status & ST_PASS and not status & ST_ERROR
    assert (status >> 8) & 0x1F == 16
    assert [g for _, g in env.sessions] == [3, 16]
    prepares = [c for c in env.cmds if c[0] == "prepare"]
    merges = [c for c in env.cmds if c[0] == "merge"]
    assert [c[1] for c in prepares] == [3, 16]
    assert merges == [("merge", 3, 1), ("merge", 16, 1)]
    # Back to back: the second session starts right after the first one ends
    assert env.first_ops[1][0] == env.markers[0][0] + 1
    assert await apb.read(CYCLES) == TAG_WORDS + RETURN_LAT
    assert await apb.read(IRQ_STATUS) & IRQ_DONE
    assert int(dut.irq_o.value) == 1
    assert await apb.read(SUMMARY) == 0
    check_env(env)


@cocotb.test()
async def test_run_retest(dut):
    """New spares queue a retest that runs before the next unprepared group."""
    def merge_status(group, count, apply):
        if group == 2 and count < 2:
            return {"new_spares": 1, "any_fault": 1}
        if group == 7:
            return {"irreparable": 1, "any_fault": 1}
        return {}

    env = await setup(dut, merge_status=merge_status)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(GROUP_MASK, (1 << 2) | (1 << 5) | (1 << 7) | (1 << 9))
    await apb.write(IRQ_ENABLE, IRQ_IRREPARABLE)
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 400)
    assert status & ST_DONE and not status & ST_PASS
    groups = [g for _, g in env.sessions]
    # Group 5 was prepared while group 2 ran, so each retest of 2 follows one session
    assert groups == [2, 5, 2, 7, 2, 9], groups
    summary = await apb.read(SUMMARY)
    assert summary & 0x7 == 0x7
    assert (summary >> 8) & 0xFF == 2
    assert await apb.read(IRQ_STATUS) & IRQ_IRREPARABLE
    # Repairs are applied while repair is enabled
    assert all(c[2] == 1 for c in env.cmds if c[0] == "merge")
    check_env(env)

    # With repair disabled nothing is applied and nothing is retested
    env.sessions.clear()
    env.cmds.clear()
    env.merge_count.clear()
    await apb.write(CTRL, 0)
    await apb.write(CMD, CMD_RUN)
    await wait_idle(dut, apb, 400)
    assert [g for _, g in env.sessions] == [2, 5, 7, 9]
    assert all(c[2] == 0 for c in env.cmds if c[0] == "merge")
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 0
    check_env(env)


@cocotb.test()
async def test_prepare_chain_error(dut):
    """A preparation whose chain update fails leaves its group out of the run."""
    failing = {(5, 0), (3, 1), (11, 0)}

    def prepare_status(group, count):
        if (group, count) in failing:
            return {"err": 1, "code": ERR_CHAIN}
        return {}

    def merge_status(group, count, apply):
        if group in (2, 3) and count == 0:
            return {"new_spares": 1, "any_fault": 1}
        return {}

    env = await setup(dut, merge_status=merge_status, prepare_status=prepare_status)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(IRQ_ENABLE, IRQ_DONE | IRQ_ERROR)

    # Group 5 fails while group 2 runs; group 9 and the retest of 2 still run
    await apb.write(GROUP_MASK, (1 << 2) | (1 << 5) | (1 << 9))
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 400)
    assert status & (ST_DONE | ST_ERROR | ST_PASS) == ST_DONE | ST_ERROR
    assert await apb.read(ERROR) == ERR_CHAIN
    assert await apb.read(IRQ_STATUS) == IRQ_DONE | IRQ_ERROR
    assert [g for _, g in env.sessions] == [2, 9, 2], env.sessions
    assert [g for _, g in env.first_ops] == [2, 9, 2], env.first_ops
    assert [c[1] for c in env.cmds if c[0] == "prepare"] == [2, 5, 9, 2], env.cmds
    assert [c[1] for c in env.cmds if c[0] == "merge"] == [2, 9, 2], env.cmds
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1
    assert (status >> 8) & 0x1F == 2
    check_env(env)
    await apb.write(IRQ_STATUS, IRQ_DONE | IRQ_ERROR)

    # The retest of group 3 fails its preparation, so no retest is started
    env.cmds.clear()
    env.sessions.clear()
    await apb.write(GROUP_MASK, (1 << 3) | (1 << 4))
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 400)
    assert status & (ST_DONE | ST_ERROR | ST_PASS) == ST_DONE | ST_ERROR
    assert await apb.read(ERROR) == ERR_CHAIN
    assert [g for _, g in env.sessions] == [3, 4], env.sessions
    assert [c[1] for c in env.cmds if c[0] == "prepare"] == [3, 4, 3], env.cmds
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 0
    check_env(env)
    await apb.write(IRQ_STATUS, IRQ_DONE | IRQ_ERROR)

    # The only group of the run fails
    env.cmds.clear()
    env.sessions.clear()
    await apb.write(GROUP_MASK, 1 << 11)
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_DONE | ST_ERROR | ST_PASS) == ST_DONE | ST_ERROR
    assert await apb.read(IRQ_STATUS) == IRQ_DONE | IRQ_ERROR
    assert env.cmds == [("prepare", 11, 0)] and env.sessions == []
    check_env(env)


@cocotb.test()
@cocotb.parametrize(delay=[0, 1, 2, 3, 100])
async def test_abort_prepare_chain_error(dut, delay):
    """ABORT around a preparation that fails while another group runs."""
    def prepare_status(group, count):
        if group == 5:
            return {"err": 1, "code": ERR_CHAIN}
        return {}

    env = await setup(dut, prepare_status=prepare_status)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(GROUP_MASK, (1 << 2) | (1 << 5))
    await apb.write(CMD, CMD_RUN)
    for _ in range(4000):
        if ("prepare", 5, 0) in env.cmds:
            break
        await RisingEdge(dut.clk_i)
    for _ in range(delay):
        await RisingEdge(dut.clk_i)
    await apb.write(CMD, CMD_ABORT)
    status = await wait_idle(dut, apb, 100)
    assert status & (ST_ABORTED | ST_DONE | ST_ERROR | ST_PASS) == (
        ST_ABORTED | ST_DONE | ST_ERROR)
    assert await apb.read(ERROR) == ERR_CHAIN
    assert await apb.read(IRQ_STATUS) == IRQ_DONE | IRQ_ERROR
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    assert env.cmds == [("prepare", 2, 0), ("prepare", 5, 0), ("abort", 2, 0)], env.cmds
    assert [m[1:] for m in env.markers] == [(2, 1)], env.markers
    assert all(b[0] == "free" for b in env.banks), env.banks
    check_env(env)


@cocotb.test()
async def test_busy_rules(dut):
    """Commands and protected writes while busy are refused; abort is taken."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await apb.write(GROUP_MASK, 0x3)
    await apb.write(CMD, CMD_RUN)
    assert await apb.read(STATUS) & ST_BUSY
    for addr, data in ((CMD, CMD_RUN), (CMD, CMD_LOAD), (CMD, CMD_PROGRAM),
                       (CTRL, 0), (GROUP_MASK, 1), (BG_MASK, 2), (PROG_LEN, 1),
                       (elem_addr(0), 0)):
        _, err, _ = await apb.access(addr, data)
        assert err == 1, f"{addr:#06x} accepted while busy"
    assert await apb.read(GROUP_MASK) == 0x3
    assert await apb.read(elem_addr(0)) == MARCH_C_MINUS[0]
    assert await apb.read(ERROR) == 0
    await apb.write(IRQ_ENABLE, 0x7)
    await apb.write(CMD, CMD_ABORT)
    status = await wait_idle(dut, apb, 400)
    assert status & ST_ABORTED and status & ST_DONE and not status & ST_PASS
    check_env(env)


async def run_abort(dut, delay):
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(GROUP_MASK, 0x1F0)
    await apb.write(CMD, CMD_RUN)
    for _ in range(delay):
        await RisingEdge(dut.clk_i)
    await apb.write(CMD, CMD_ABORT)
    status = await wait_idle(dut, apb, 400)
    assert status & ST_ABORTED and status & ST_DONE
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    # Every prepared bank was closed and every aborted group recorded
    assert all(b[0] == "free" for b in env.banks), env.banks
    assert not env.aborted_groups, env.aborted_groups
    assert env.aborts >= 1
    dut._log.info("sessions %s", env.sessions)
    dut._log.info("markers %s", env.markers)
    dut._log.info("commands %s", env.cmds)
    return env, apb


@cocotb.test()
async def test_abort_mid_session(dut):
    """Abort while the first group runs and the second waits in the engine."""
    env, apb = await run_abort(dut, 300)
    names = [c[0] for c in env.cmds]
    assert "abort" in names
    # No repair is applied after the abort
    merges = [c for c in env.cmds if c[0] == "merge"]
    assert all(c[2] == 0 for c in merges)
    started = [g for _, g in env.sessions]
    assert started[0] == 4
    assert 8 not in started
    # The dropped start of group 5 is aborted in the cycle the engine takes it,
    # so it issues no operation and its abort marker closes its bank
    assert started[-1] == 5
    assert all(g != 5 for _, g in env.first_ops), env.first_ops
    assert env.markers[-1] == (env.sessions[-1][0] + 1, 5, 1), env.markers
    check_env(env)


async def run_group2_spares(dut, mask, **env_args):
    """RUN of ``mask`` with one read, where group 2 gets new spares at its first merge."""
    def merge_status(group, count, apply):
        if group == 2 and count == 0:
            return {"new_spares": 1, "any_fault": 1}
        return {}

    env = await setup(dut, merge_status=merge_status, **env_args)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)
    await apb.write(GROUP_MASK, mask)
    await apb.write(CMD, CMD_RUN)
    return env, apb


async def abort_owed_retest(dut, second_abort):
    """Groups 2 and 5; ABORT while the repair unit holds group 2's applying merge.

    ``second_abort`` places a further ABORT: None, "settle" (right after the
    first), "returned" (once the abort marker has closed its bank, before the
    retest starts) or "retest" (while the retest runs).
    """
    env, apb = await run_group2_spares(dut, 0x24, merge_delay=40)
    for _ in range(4000):
        if ("merge", 2, 1) in env.cmds:
            break
        await RisingEdge(dut.clk_i)
    assert ("merge", 2, 1) in env.cmds, env.cmds
    taken = env.cmds.index(("merge", 2, 1))
    await apb.write(CMD, CMD_ABORT)
    if second_abort == "returned":
        closes = len(env.closes)
        for _ in range(4000):
            if len(env.closes) > closes:
                break
            await RisingEdge(dut.clk_i)
        assert len(env.first_ops) == 2
    elif second_abort == "retest":
        for _ in range(4000):
            if len(env.first_ops) >= 3:
                break
            await RisingEdge(dut.clk_i)
        for _ in range(100):
            await RisingEdge(dut.clk_i)
    if second_abort:
        await apb.write(CMD, CMD_ABORT)
        assert len(env.abort_takes) == 2, env.abort_takes
    status = await wait_idle(dut, apb, 400)
    assert status & ST_ABORTED and status & ST_DONE and not status & ST_PASS
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    dut._log.info("commands %s", env.cmds)
    dut._log.info("first operations %s", env.first_ops)
    dut._log.info("markers %s", env.markers)
    assert all(b[0] == "free" for b in env.banks), env.banks
    assert not env.aborted_groups, env.aborted_groups
    check_env(env)
    return env, apb, env.cmds[taken + 1:]


@cocotb.test()
async def test_abort_merge_taken(dut):
    """A merge taken before ABORT that applied spares is still retested."""
    env, apb, after = await abort_owed_retest(dut, second_abort=False)
    # Group 5 is aborted, then group 2 is retested and merged with no new spares
    assert after == [("abort", 5, 0), ("prepare", 2, 0), ("merge", 2, 0)], after
    assert [g for _, g in env.first_ops] == [2, 5, 2], env.first_ops
    assert env.markers[-1][1:] == (2, 0), env.markers
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1


@cocotb.test()
@cocotb.parametrize(second_abort=["settle", "returned", "retest"])
async def test_abort_during_owed_retest(dut, second_abort):
    """A second ABORT has no effect, also while the owed retest is prepared or runs."""
    env, apb, after = await abort_owed_retest(dut, second_abort=second_abort)
    taken = env.abort_takes[1]
    retest_first_op = env.first_ops[2][0]
    abort_marker = [m for m in env.markers if m[2]]
    assert len(abort_marker) == 1, env.markers
    abort_close = abort_marker[0][0] + RETURN_LAT + COLLECT_LAT
    if second_abort == "settle":
        assert taken < abort_close, (taken, abort_close)
    elif second_abort == "returned":
        assert abort_close < taken < retest_first_op, (abort_close, taken, retest_first_op)
    elif second_abort == "retest":
        assert retest_first_op < taken < env.markers[-1][0], (taken, env.markers)
    assert after == [("abort", 5, 0), ("prepare", 2, 0), ("merge", 2, 0)], after
    assert env.markers[-1][1:] == (2, 0), env.markers
    assert env.op_counts[2] == DATA_WORDS
    assert env.aborts == 1
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1


async def run_retests(dut, mask, until):
    """Group 2 gets new spares at its first merge; ABORT once ``until(env)`` holds."""
    env, apb = await run_group2_spares(dut, mask)
    for _ in range(10000):
        if until(env):
            break
        await RisingEdge(dut.clk_i)
    assert until(env), (env.sessions, env.first_ops)
    before = len(env.cmds)
    await apb.write(CMD, CMD_ABORT)
    assert len(env.abort_takes) == 1
    status = await wait_idle(dut, apb, 400)
    assert status & (ST_ABORTED | ST_DONE | ST_PASS) == ST_ABORTED | ST_DONE
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    dut._log.info("abort taken %s", env.abort_takes)
    dut._log.info("sessions %s", env.sessions)
    dut._log.info("first operations %s", env.first_ops)
    dut._log.info("markers %s", env.markers)
    dut._log.info("commands %s", env.cmds)
    assert all(b[0] == "free" for b in env.banks), env.banks
    assert not env.aborted_groups, env.aborted_groups
    check_env(env)
    return env, apb, env.cmds[before:]


def retest_running(env):
    """The retest of group 2 has run for 100 cycles."""
    return (len(env.first_ops) == 3 and env.first_ops[2][1] == 2
            and len(env.markers) == 2 and env.cycle > env.first_ops[2][0] + 100)


@cocotb.test()
async def test_abort_running_retest(dut):
    """ABORT while a retest runs lets it run to its end; nothing is aborted."""
    env, apb, after = await run_retests(dut, (1 << 2) | (1 << 9), retest_running)
    assert env.abort_takes[0] > env.first_ops[2][0] + 100
    assert [g for _, g in env.sessions] == [2, 9, 2]
    assert env.aborts == 0
    assert [m[1:] for m in env.markers] == [(2, 0), (9, 0), (2, 0)], env.markers
    assert env.op_counts[2] == DATA_WORDS
    assert after == [("merge", 2, 0)], after
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1
    assert (await apb.read(STATUS) >> 8) & 0x1F == 2


@cocotb.test()
async def test_abort_behind_retest(dut):
    """A session taken behind a running retest is aborted as it follows it."""
    def until(env):
        return retest_running(env) and len(env.sessions) == 4

    env, apb, after = await run_retests(dut, (1 << 2) | (1 << 9) | (1 << 12), until)
    assert [g for _, g in env.sessions] == [2, 9, 2, 12]
    assert [g for _, g in env.first_ops] == [2, 9, 2], env.first_ops
    assert env.op_counts[2] == DATA_WORDS
    retest_end = env.markers[2]
    assert retest_end[1:] == (2, 0), env.markers
    assert env.markers[3] == (retest_end[0] + 1, 12, 1), env.markers
    assert len(env.markers) == 4
    assert env.aborts == 1
    assert sorted(after) == [("abort", 12, 0), ("merge", 2, 0)], after
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1


@cocotb.test()
@cocotb.parametrize(delay=[0, 2, 4, 6, 8, 200])
async def test_abort_before_retest(dut, delay):
    """ABORT while a session runs and its following retest is being prepared or waits.

    The running session is stopped, and the retest is started once the abort
    marker has returned and runs in full, counted once.
    """
    seen = {}

    def until(env):
        if len([c for c in env.cmds if c[0] == "prepare"]) < 3:
            return False
        seen.setdefault("cycle", env.cycle)
        return env.cycle >= seen["cycle"] + delay

    env, apb, after = await run_retests(dut, (1 << 2) | (1 << 9), until)
    dut._log.info("retest started before the abort: %s", len(env.sessions) >= 3
                  and env.sessions[2][0] <= env.abort_takes[0])
    assert [g for _, g in env.first_ops] == [2, 9, 2], env.first_ops
    assert [m[1:] for m in env.markers] == [(2, 0), (9, 1), (2, 0)], env.markers
    assert env.first_ops[1][0] < env.abort_takes[0] < env.markers[1][0]
    # The retest starts after the abort marker has closed its bank
    abort_close = env.markers[1][0] + RETURN_LAT + COLLECT_LAT
    assert abort_close in env.closes
    assert env.first_ops[2][0] > abort_close
    assert env.op_counts[2] == DATA_WORDS
    assert env.aborts == 1
    assert [c for c in env.cmds if c[0] != "prepare"][-2:] == [("abort", 9, 0), ("merge", 2, 0)]
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1


@cocotb.test()
@cocotb.parametrize(lead=[-2, -1, 0, 1])
async def test_abort_apply_edge(dut, lead):
    """ABORT performed ``lead`` cycles from the cycle the markers close the session."""
    env, apb = await run_group2_spares(dut, 1 << 2)
    while not env.markers:
        await RisingEdge(dut.clk_i)
    close = env.markers[0][0] + RETURN_LAT + COLLECT_LAT
    target = close + lead
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if env.cycle >= target - 2:
            break
    assert env.cycle == target - 2

    # Setup phase, then the access phase in which the write is performed
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = CMD
    dut.pwdata_i.value = CMD_ABORT
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 1 and int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0

    status = await wait_idle(dut, apb, 400)
    assert status & ST_ABORTED and status & ST_DONE and not status & ST_PASS
    dut._log.info("close %s, abort taken %s, commands %s", env.closes, env.abort_takes, env.cmds)
    assert env.closes[0] == close and env.abort_takes == [target]
    # Spares are applied, and then retested, only when the abort comes at or
    # after the cycle the markers close the session
    if lead >= 0:
        want = [("prepare", 2, 0), ("merge", 2, 1), ("prepare", 2, 0), ("merge", 2, 0)]
    else:
        want = [("prepare", 2, 0), ("merge", 2, 0)]
    assert env.cmds == want, env.cmds
    check_env(env)


@cocotb.test()
async def test_abort_after_marker(dut):
    """Abort just after a session ended, with the next one running."""
    env, apb = await run_abort(dut, 1024 + 40)
    aborted = [c[1] for c in env.cmds if c[0] == "abort"]
    merged = [c for c in env.cmds if c[0] == "merge"]
    assert ("merge", 4, 1) in merged or ("merge", 4, 0) in merged
    assert aborted and 4 not in aborted
    check_env(env)


@cocotb.test()
async def test_cycles_march_c(dut):
    """March C- on a data group: 10 x 1,024 operations plus the return latency."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await apb.write(GROUP_MASK, 1 << 6)
    await apb.write(CMD, CMD_RUN)
    await wait_idle(dut, apb, 400)
    assert await apb.read(CYCLES) == 10 * DATA_WORDS + RETURN_LAT
    check_env(env)


@cocotb.test()
async def test_cycles_marker_only(dut):
    """Sessions without operations count the return latency alone."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await program_one_read(apb)

    # Nothing ran since reset
    await apb.write(BG_MASK, 0)
    await apb.write(GROUP_MASK, 1 << 5)
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 100)
    assert status & ST_DONE and status & ST_PASS
    assert await apb.read(CYCLES) == RETURN_LAT
    assert (status >> 8) & 0x1F == 0
    assert env.first_ops == []
    assert [m[1:] for m in env.markers] == [(5, 0)]

    # After a session with operations
    await apb.write(BG_MASK, 1)
    await apb.write(GROUP_MASK, 1 << 3)
    await apb.write(CMD, CMD_RUN)
    await wait_idle(dut, apb, 200)
    assert await apb.read(CYCLES) == DATA_WORDS + RETURN_LAT
    for _ in range(300):
        await RisingEdge(dut.clk_i)

    # Two in one run; the group of the last first operation stays
    await apb.write(BG_MASK, 0)
    await apb.write(GROUP_MASK, (1 << 7) | (1 << 9))
    await apb.write(CMD, CMD_RUN)
    status = await wait_idle(dut, apb, 100)
    assert status & ST_DONE and status & ST_PASS
    assert await apb.read(CYCLES) == RETURN_LAT
    assert (status >> 8) & 0x1F == 3
    assert [g for _, g in env.first_ops] == [3]
    assert [m[1:] for m in env.markers] == [(5, 0), (3, 0), (7, 0), (9, 0)]
    check_env(env)


@cocotb.test()
async def test_boot(dut):
    """Boot: busy from the first cycle, load, then all 17 groups with repair."""
    def merge_status(group, count, apply):
        if group == 11 and count == 0:
            return {"new_spares": 1, "any_fault": 1}
        return {}

    env = await setup(dut, boot=True, merge_status=merge_status, image_valid=False)
    # Setup phase during reset, access phase in the first cycle after it
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = elem_addr(0)
    dut.pwdata_i.value = 0
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "transfer completed in reset"
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.penable_i.value = 1
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "no wait state"
    # The setup phase fell in the reset, so the access takes one more wait state
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "one wait state after a setup phase in reset"
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 1
    assert int(dut.pslverr_o.value) == 1, "program write accepted in the boot's first cycle"
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    apb = Apb(dut)
    assert await apb.read(elem_addr(0)) == MARCH_C_MINUS[0]
    assert await apb.read(STATUS) & ST_BUSY
    await ReadOnly()
    assert int(dut.bisr_done_o.value) == 0
    await RisingEdge(dut.clk_i)
    for _ in range(400):
        if int(dut.bisr_done_o.value):
            break
        for _ in range(1000):
            await RisingEdge(dut.clk_i)
    assert int(dut.bisr_done_o.value) == 1
    assert int(dut.bisr_pass_o.value) == 1
    status = await apb.read(STATUS)
    assert status & (ST_BOOT | ST_DONE | ST_PASS | ST_IMAGE) == (
        ST_BOOT | ST_DONE | ST_PASS | ST_IMAGE)
    assert not status & ST_BUSY
    assert await apb.read(IRQ_STATUS) & IRQ_DONE
    assert env.cmds[0] == ("load", 0, 0)
    prepares = [c[1] for c in env.cmds if c[0] == "prepare"]
    assert prepares[:13] == list(range(13))
    assert sorted(prepares) == sorted(list(range(17)) + [11])
    assert all(c[2] == 1 for c in env.cmds if c[0] == "merge")
    assert (await apb.read(SUMMARY) >> 8) & 0xFF == 1
    tap_status = int(dut.tap_status_o.value)
    assert tap_status == 0b11101110, f"{tap_status:#010b}"
    check_env(env)


@cocotb.test()
async def test_boot_prepare_chain_error(dut):
    """A boot whose preparation of group 4 fails ends without pass."""
    def prepare_status(group, count):
        if group == 4:
            return {"err": 1, "code": ERR_CHAIN}
        return {}

    env = await setup(dut, boot=True, prepare_status=prepare_status, image_valid=False)
    await release(dut)
    for _ in range(400):
        if int(dut.bisr_done_o.value):
            break
        for _ in range(1000):
            await RisingEdge(dut.clk_i)
    assert int(dut.bisr_done_o.value) == 1
    assert int(dut.bisr_pass_o.value) == 0
    apb = Apb(dut)
    status = await apb.read(STATUS)
    assert status & (ST_BUSY | ST_DONE | ST_PASS | ST_ERROR | ST_BOOT) == (
        ST_DONE | ST_ERROR | ST_BOOT)
    assert await apb.read(ERROR) == ERR_CHAIN
    assert await apb.read(IRQ_STATUS) == IRQ_DONE | IRQ_ERROR
    assert [g for _, g in env.sessions] == [g for g in range(17) if g != 4]
    assert 4 not in [c[1] for c in env.cmds if c[0] == "merge"]
    check_env(env)


@cocotb.test()
async def test_fuse_commands(dut):
    """Load and programming report the repair unit's error and finish."""
    env = await setup(dut, image_valid=False,
                      load_status=rep_status(err=1, code=3, entry=17),
                      program_status=rep_status(err=1, code=4))
    await release(dut)
    apb = Apb(dut)
    await apb.write(IRQ_ENABLE, IRQ_ERROR)
    await apb.write(CMD, CMD_LOAD)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_DONE | ST_ERROR | ST_IMAGE) == ST_DONE | ST_ERROR | ST_IMAGE
    assert await apb.read(ERROR) == (17 << 8) | 3
    assert await apb.read(IRQ_STATUS) == IRQ_DONE | IRQ_ERROR
    await ReadOnly()
    assert int(dut.irq_o.value) == 1
    await RisingEdge(dut.clk_i)
    await apb.write(IRQ_STATUS, IRQ_DONE | IRQ_ERROR)
    await apb.write(CMD, CMD_PROGRAM)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_DONE | ST_ERROR) == ST_DONE | ST_ERROR
    assert await apb.read(ERROR) == 4
    await apb.write(IRQ_STATUS, IRQ_DONE | IRQ_ERROR)
    # A clean load clears the error when it is accepted
    env.load_status = 0
    await apb.write(CMD, CMD_LOAD)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_DONE | ST_ERROR) == ST_DONE
    assert await apb.read(ERROR) == 0
    assert await apb.read(IRQ_STATUS) == IRQ_DONE
    assert [c[0] for c in env.cmds] == ["load", "program", "load"]
    check_env(env)


@cocotb.test()
async def test_tap_commands(dut):
    """The TAP starts a run and sees the same status and error rules."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    tap = Tap(dut)
    await program_one_read(apb)
    _, err = await tap.access(GROUP_MASK, 1 << 4)
    assert err == 0
    _, err = await tap.access(CMD, CMD_RUN)
    assert err == 0
    rdata, err = await tap.access(STATUS)
    assert err == 0 and rdata & ST_BUSY
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    assert int(dut.tap_status_o.value) & 1 == 1
    _, err = await tap.access(CMD, CMD_LOAD)
    assert err == 1
    _, err = await tap.access(elem_addr(0), 0)
    assert err == 1
    await wait_idle(dut, apb, 100)
    rdata, err = await tap.access(STATUS)
    assert err == 0 and rdata & (ST_BUSY | ST_DONE | ST_PASS) == ST_DONE | ST_PASS
    assert (rdata >> 8) & 0x1F == 4
    assert [g for _, g in env.sessions] == [4]
    check_env(env)


@cocotb.test()
async def test_reset_mid_run(dut):
    """A core reset ends the run; no transfer completes in reset."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await apb.write(GROUP_MASK, 0x3)
    await apb.write(CTRL, 0)
    await apb.write(CMD, CMD_RUN)
    for _ in range(500):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env.reset()
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.paddr_i.value = STATUS
    dut.pwrite_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for _ in range(3):
        await ReadOnly()
        assert int(dut.pready_o.value) == 0
        assert int(dut.start_valid_o.value) == 0
        assert int(dut.rep_cmd_valid_o.value) == 0
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "no wait state"
    # The setup phase fell in the reset, so the access takes one more wait state
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "one wait state after a setup phase in reset"
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 1 and int(dut.prdata_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    assert await apb.read(CTRL) == 1
    assert await apb.read(GROUP_MASK) == 0x1FFFF
    _, err, _ = await apb.access(CMD, CMD_RUN)
    assert err == 1
    assert await apb.read(ERROR) == ERR_IMAGE_VALID
    for _ in range(50):
        await RisingEdge(dut.clk_i)
    assert env.cmds == [] and env.sessions == []
    check_env(env)


@cocotb.test()
async def test_irq_set_wins(dut):
    """An event and a clearing write in the same cycle leave the bit set."""
    env = await setup(dut)
    await release(dut)
    apb = Apb(dut)
    await apb.write(CMD, CMD_LOAD)
    # The repair model answers a load 21 cycles after the cycle it takes it
    while True:
        await ReadOnly()
        if int(dut.rep_cmd_valid_o.value):
            break
        await RisingEdge(dut.clk_i)
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = IRQ_STATUS
    dut.pwdata_i.value = IRQ_DONE
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await ReadOnly()
    assert int(dut.rep_done_i.value) == 1, "clear not in the cycle of the event"
    assert int(dut.pready_o.value) == 0, "no wait state"
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 1 and int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    assert await apb.read(IRQ_STATUS) == IRQ_DONE
    await apb.write(IRQ_STATUS, IRQ_DONE)
    assert await apb.read(IRQ_STATUS) == 0
    check_env(env)


@cocotb.test()
async def test_abort_during_load(dut):
    """An abort during a fuse load waits for the load and reports ABORTED."""
    env = await setup(dut, image_valid=False)
    await release(dut)
    apb = Apb(dut)
    await apb.write(CMD, CMD_LOAD)
    await apb.write(CMD, CMD_ABORT)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_ABORTED | ST_DONE) == ST_ABORTED | ST_DONE
    assert [c[0] for c in env.cmds] == ["load"]
    assert env.aborts == 0
    check_env(env)


@cocotb.test()
async def test_boot_abort_first_cycle(dut):
    """An abort in the boot's first cycle ends the boot with no pass."""
    env = await setup(dut, boot=True, image_valid=False)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = CMD
    dut.pwdata_i.value = CMD_ABORT
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.penable_i.value = 1
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "no wait state"
    # The setup phase fell in the reset, so the access takes one more wait state
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 0, "one wait state after a setup phase in reset"
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.pready_o.value) == 1 and int(dut.pslverr_o.value) == 0
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    apb = Apb(dut)
    status = await wait_idle(dut, apb, 20)
    assert status & (ST_ABORTED | ST_DONE | ST_BOOT | ST_PASS) == ST_ABORTED | ST_DONE | ST_BOOT
    await ReadOnly()
    assert int(dut.bisr_done_o.value) == 1 and int(dut.bisr_pass_o.value) == 0
    assert env.cmds == []
    check_env(env)

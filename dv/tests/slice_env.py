# =============================================================================
# slice_env.py
# Shared cocotb environment of the slice harness
# =============================================================================
"""Shared cocotb environment of the ``tb_slice`` harness.

Usage::

    env = SliceEnv(dut)
    await env.start()                 # clock, APB host, monitor; resets held
    await env.reset()                 # core and TAP reset, boot_en_i low
    await env.fuse_load()             # blank store -> valid image
    await env.inject(8 * 3 + 2, 0, Fault(FAULT_STUCK1, row, col))
    await env.program(MARCH_C_MINUS, bg_mask=1)
    await env.run(group_mask=1 << 3, repair=False)
    session = env.mon.sessions(since=mark)[-1]

A test that can reuse the state left by the test before calls
``await env.start(keep_state=True)`` and then ``await env.ensure_ready()``,
which resets and loads only when the block is busy or has no valid image.

Register names and fields come from ``sw/bgw_regs.h``: ``env.regs.X`` is the
value of ``BGW_X`` (for example ``env.regs.STATUS_OFFSET``), and the
function-like macros are ``env.regs.ELEM_OFFSET(e)`` and
``env.regs.WIN_OFFSET(m, k)``.

Timing convention: cycle ``t`` is the clock cycle in which the harness's
free-running counter ``cycle_o`` reads ``t``. The monitor log holds the
request and report values of each cycle (sampled at the rising edge that
ends it), and an APB transfer is recorded with the cycle of its last access
phase cycle, the one whose closing edge samples ``pready``.

Harness ports used here (see ``dv/tb/tb_slice.sv``): the APB bus with prefix
``apb``, ``fuse_bd_*`` (fuse backdoor), ``fault_*`` and ``mem_clear_i``
(macro faults and array clear), ``chain_flip_i`` (inverts a group's chain
return), ``probe_macro_i`` with ``probe_rep_reg_o`` and
``probe_rep_active_o`` (repair registers), and the probes ``test_req_o``,
``fail_o``, ``func_hold_o``, ``rep_*_o`` and ``fuse_*_o``.
"""

import os
import re
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from model.march_model import (
    FAULT_NONE, MARCH_C_MINUS, FailReport, Fault, MacroModel, decode_repair, geometry,
    latency, session_ops,
)

CLK_PERIOD_PS = 1666
FUSE_WORDS = 128
FAULT_ENTRIES = 64
TCK_PERIOD_PS = 20000

# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------
_DEFINE = re.compile(r"^\s*#define\s+BGW_(\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$")


class Regs:
    """Names of ``sw/bgw_regs.h`` without the ``BGW_`` prefix.

    Plain macros become integers and function-like macros become Python
    functions, so ``Regs().ELEM_OFFSET(3) == 0x10C``.
    """

    def __init__(self, path=None):
        if path is None:
            root = os.environ.get("BGW_ROOT", str(Path(__file__).resolve().parents[2]))
            path = Path(root) / "sw" / "bgw_regs.h"
        scope = {}
        for line in Path(path).read_text().splitlines():
            match = _DEFINE.match(line)
            if not match or match.group(1) == "REGS_H":
                continue
            name, args, body = match.group(1), match.group(3), match.group(4)
            body = re.sub(r"\(\s*uint32_t\s*\)", "", body)
            body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
            body = re.sub(r"\bBGW_(\w+)", r"\1", body)
            if args is not None:
                value = eval(f"lambda {args}: {body}", {}, scope)  # noqa: S307
            else:
                value = eval(body, {}, scope)  # noqa: S307
            scope[name] = value
            setattr(self, name, value)
        self.names = scope

    def offset(self, name):
        """Offset of a register given by name, such as ``"CYCLES"``."""
        return self.names[f"{name}_OFFSET"]


# -----------------------------------------------------------------------------
# Test request and fail report fields
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Req:
    """One cycle of ``test_req_o`` (section 4.1 of the interface spec)."""

    cycle: int
    active: int
    group: int
    valid: int
    write: int
    addr: int
    bg: int
    inverse: int
    eos: int
    abort: int

    @classmethod
    def unpack(cls, cycle, raw):
        return cls(cycle, (raw >> 23) & 1, (raw >> 18) & 0x1F, (raw >> 17) & 1,
                   (raw >> 16) & 1, (raw >> 5) & 0x7FF, (raw >> 3) & 3,
                   (raw >> 2) & 1, (raw >> 1) & 1, raw & 1)


@dataclass
class Session:
    """A session seen on ``test_req_o``.

    ``ops`` holds one :class:`Req` per cycle from the first operation to the
    marker; ``gaps`` lists the cycles inside that span with no operation;
    ``marker`` is the request that carried the marker (None while open).
    """

    group: int
    first_cycle: int
    ops: list = field(default_factory=list)
    gaps: list = field(default_factory=list)
    marker: Req = None

    @property
    def aborted(self):
        return self.marker is not None and self.marker.abort == 1

    @property
    def last_cycle(self):
        return self.marker.cycle if self.marker else None


@dataclass(frozen=True)
class ApbDone:
    """A completed APB transfer: the cycle of its last access-phase cycle."""

    cycle: int
    write: int
    addr: int
    wdata: int
    err: int
    rdata: int


@dataclass(frozen=True)
class Report:
    cycle: int
    slot: int
    report: FailReport


class TestPathMonitor:
    """Requests and fail reports of every cycle, from the harness's log.

    The harness writes each cycle with a non-zero ``test_req_o`` or a
    non-zero slot report to ``slice_monitor.log`` in the simulation folder,
    so no Python runs per cycle. The lists below are brought up to date
    whenever they are read.

    ``reqs``: every cycle with a non-zero request, as :class:`Req`.
    ``reports``: every non-zero slot report, as :class:`Report`.
    ``unknown``: cycles in which either probe held X or Z.
    ``apb``: every APB transfer made through :class:`SliceEnv`, as
    :class:`ApbDone`.
    ``holds``: every change of ``func_hold_o``.
    ``cycle``: the number of the present cycle (the harness's ``cycle_o``).
    """

    def __init__(self, dut, path="slice_monitor.log"):
        self.dut = dut
        self.path = path
        self._reqs = []
        self._reports = []
        self._unknown = []
        self._holds = []
        self.apb = []
        self._file = None
        self._rest = ""

    def start(self):
        """Open the log and skip what earlier tests left in it."""
        if self._file is None:
            self._file = open(self.path)  # noqa: SIM115
            last_hold = None
            for line in self._file:
                if line.startswith("H ") and line.endswith("\n"):
                    last_hold = line
            if last_hold:
                self._rest = last_hold

    def clear(self):
        """Forget everything recorded so far."""
        self.sync()
        self._reqs = []
        self._reports = []
        self._unknown = []

    def sync(self):
        """Read the lines the harness has written since the last call."""
        if self._file is None:
            return
        text = self._rest + self._file.read()
        lines = text.split("\n")
        self._rest = lines.pop()
        mask = (1 << 47) - 1
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            cycle = int(fields[1])
            if fields[0] == "R":
                self._reqs.append(Req.unpack(cycle, int(fields[2], 16)))
            elif fields[0] == "F":
                word = int(fields[3], 16) & mask
                self._reports.append(Report(cycle, int(fields[2]), FailReport.unpack(word)))
            elif fields[0] == "H":
                value = int(fields[2], 16) if all(c in "0123456789abcdefABCDEF" for c in fields[2]) else None
                self._holds.append((cycle, value))
            else:
                self._unknown.append(cycle)

    @property
    def reqs(self):
        self.sync()
        return self._reqs

    @property
    def reports(self):
        self.sync()
        return self._reports

    @property
    def unknown(self):
        self.sync()
        return self._unknown

    @property
    def cycle(self):
        return int(self.dut.cycle_o.value)

    @property
    def holds(self):
        """Changes of ``func_hold_o`` as (cycle, 136-bit value, None for X)."""
        self.sync()
        return self._holds

    def hold_intervals(self, macro, first, last):
        """Cycles in [first, last] split into (start, end, level) runs of one macro's hold."""
        level = None
        for cycle, value in self.holds:
            if cycle > first:
                break
            level = None if value is None else (value >> macro) & 1
        runs = []
        start = first
        for cycle, value in self.holds:
            if cycle <= first or cycle > last:
                continue
            new = None if value is None else (value >> macro) & 1
            if new != level:
                runs.append((start, cycle - 1, level))
                start, level = cycle, new
        runs.append((start, last, level))
        return runs

    def sessions(self, since=0):
        """Sessions whose first operation (or abort marker) is at or after ``since``."""
        result = []
        current = None
        for req in self.reqs:
            if req.cycle < since:
                continue
            if req.valid:
                if current is None or current.group != req.group or current.marker is not None:
                    current = Session(req.group, req.cycle)
                    result.append(current)
                elif req.cycle != current.ops[-1].cycle + 1:
                    current.gaps.extend(range(current.ops[-1].cycle + 1, req.cycle))
                current.ops.append(req)
                if req.eos:
                    current.marker = req
            elif req.eos:
                if current is None or current.marker is not None or current.group != req.group:
                    current = Session(req.group, req.cycle)
                    result.append(current)
                current.marker = req
        return result

    def reports_between(self, first, last, slot=None):
        """Reports with ``first <= cycle <= last``, optionally of one slot."""
        return [r for r in self.reports
                if first <= r.cycle <= last and (slot is None or r.slot == slot)]

    def markers_returned(self, since=0):
        """Cycles at or after ``since`` with a marker on any slot, and the slots."""
        cycles = {}
        for r in self.reports:
            if r.cycle >= since and r.report.eos:
                cycles.setdefault(r.cycle, []).append(r.slot)
        return cycles


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class SliceEnv:
    """Clock, resets, APB, fault injection, fuse backdoor and monitors.

    Attributes after :meth:`start`: ``regs`` (:class:`Regs`), ``mon``
    (:class:`TestPathMonitor`), ``apb`` (the cocotbext-apb host),
    ``depth``, ``read_lat_max`` and ``latency`` (``L`` of the slice).

    Methods, all coroutines unless noted:

    * start, reset, core_reset, ensure_ready, cycles
    * apb_write, apb_read (return PSLVERR), write, read (check PSLVERR),
      status, command, wait_idle, fuse_load, program, run, wait_for_op
    * clear_macros, inject, inject_all, load_faults, cell (plain function)
    * repair_state, fuse_write, fuse_refuse, fuse_read, fuse_clear
    * win_read, win, macro_model, check_session_reports (plain function)
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.regs = Regs()
        self.seed = seed
        self.mon = TestPathMonitor(dut)
        self.apb = None
        self.depth = None
        self.read_lat_max = None
        self.latency = None
        self._started = False
        self._fault_top = None

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, tck=False, keep_state=False):
        """Start ``clk_i`` (and ``tck_i`` when ``tck`` is set), the APB host and monitors.

        Inputs are driven to their idle values. Both resets are asserted,
        unless ``keep_state`` is set, which leaves the resets and
        ``boot_en_i`` as an earlier test left them, so the block's state
        carries over (see :meth:`ensure_ready`).
        """
        dut = self.dut
        if not keep_state or str(dut.rst_ni.value) not in ("0", "1"):
            dut.rst_ni.value = 0
            dut.trst_ni.value = 0
            dut.boot_en_i.value = 0
        dut.tms_i.value = 0
        dut.tdi_i.value = 0
        dut.tck_i.value = 0
        for name in ("fuse_bd_we_i", "fuse_bd_addr_i", "fuse_bd_data_i",
                     "fuse_bd_refuse_we_i", "fuse_bd_refuse_i", "fault_we_i",
                     "fault_macro_i", "fault_index_i", "fault_kind_i", "fault_row_i",
                     "fault_col_i", "fault_arow_i", "fault_acol_i", "fault_param_i",
                     "mem_clear_i", "chain_flip_i", "probe_macro_i", "apb_psel",
                     "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                     "apb_pstrb", "apb_pprot"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLK_PERIOD_PS, unit="ps").start())
        if tck:
            cocotb.start_soon(Clock(dut.tck_i, TCK_PERIOD_PS, unit="ps").start())
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.depth = int(dut.cfg_depth_o.value)
        self.read_lat_max = int(dut.cfg_read_lat_max_o.value)
        self.latency = latency(self.depth, self.read_lat_max)
        bus = ApbBus.from_prefix(dut, "apb")
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=200000, seednum=self.seed)
        # The host must not raise on PSLVERR: _transfer records it.
        self.apb.pslverr_present = False
        self.apb.log.setLevel("WARNING")
        self.mon.start()
        self._started = True

    async def ensure_ready(self):
        """Reuse the state of an earlier test when it is idle with a valid image.

        Otherwise reset the block and load a blank fuse store. Either way the
        macros are cleared and the reset program is written back. Call after
        ``start(keep_state=True)``. Returns True when a reset was done.
        """
        r = self.regs
        fresh = str(self.dut.rst_ni.value) != "1"
        if not fresh:
            data, err = await self.apb_read(r.STATUS_OFFSET)
            fresh = err != 0 or data is None or bool(data & r.STATUS_BUSY) \
                or not data & r.STATUS_IMAGE_VALID
        await self.clear_macros()
        if fresh:
            await self.fuse_clear()
            await self.reset()
            status = await self.fuse_load()
            assert status & r.STATUS_IMAGE_VALID, f"image not valid after load, STATUS 0x{status:x}"
        else:
            words = [await self.read(r.ELEM_OFFSET(k)) for k in range(len(MARCH_C_MINUS))]
            words += [await self.read(r.PROG_LEN_OFFSET), await self.read(r.BG_MASK_OFFSET)]
            if words != [e.to_word() for e in MARCH_C_MINUS] + [len(MARCH_C_MINUS) - 1, 1]:
                await self.program(MARCH_C_MINUS, 1)
            await self.write(r.IRQ_STATUS_OFFSET, 0xFFFFFFFF)
        return fresh

    async def reset(self, boot_en=0, cycles=5, tap=True):
        """Hold ``rst_ni`` (and ``trst_ni``) low from a falling edge for ``cycles`` rising edges.

        The core reset takes effect at the second of those edges, so
        ``cycles`` must be at least 3. ``rst_ni`` is released just after a
        rising edge with ``boot_en_i`` at ``boot_en``; the call returns one
        cycle later, before the block's internal reset has ended (two cycles
        after the pin).
        """
        assert cycles >= 3, f"rst_ni low for {cycles} edges, the core needs 3"
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        if tap:
            dut.trst_ni.value = 0
        dut.boot_en_i.value = boot_en
        await ClockCycles(dut.clk_i, cycles)
        await Timer(100, unit="ps")
        dut.rst_ni.value = 1
        if tap:
            dut.trst_ni.value = 1
        await RisingEdge(dut.clk_i)

    async def core_reset(self, cycles=3, boot_en=0):
        """Core reset alone, ``rst_ni`` falling at a mid-cycle point."""
        await self.reset(boot_en=boot_en, cycles=cycles, tap=False)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    async def _transfer(self, write, offset, data=0, strb=0xF):
        dut = self.dut
        if write:
            self.apb.write_nowait(offset, data & 0xFFFFFFFF, strb=strb)
        else:
            self.apb.read_nowait(offset)
        while True:
            await FallingEdge(dut.clk_i)
            if (str(dut.apb_psel.value) == "1" and str(dut.apb_penable.value) == "1"
                    and str(dut.apb_pready.value) == "1"):
                break
        err = dut.apb_pslverr.value
        err = int(err) if err.is_resolvable else -1
        rdata = dut.apb_prdata.value
        rdata = rdata.to_unsigned() if rdata.is_resolvable else None
        done = ApbDone(self.mon.cycle, int(write), offset, data if write else 0, err, rdata)
        self.mon.apb.append(done)
        await self.apb.wait()
        self.apb.queue_rx.clear()
        return done

    async def apb_write(self, offset, data, strb=0xF):
        """One APB write; returns the PSLVERR seen (1, 0, or -1 for X)."""
        return (await self._transfer(1, offset, data, strb)).err

    async def apb_read(self, offset):
        """One APB read; returns (data or None for X, PSLVERR)."""
        done = await self._transfer(0, offset)
        return done.rdata, done.err

    async def write(self, offset, data, expect_err=0):
        """APB write by offset (int) or register name; checks PSLVERR."""
        if isinstance(offset, str):
            offset = self.regs.offset(offset)
        err = await self.apb_write(offset, data)
        assert err == expect_err, (
            f"write 0x{offset:04x} := 0x{data:08x}: PSLVERR {err}, expected {expect_err}")

    async def read(self, offset, expect_err=0):
        """APB read by offset (int) or register name; checks PSLVERR."""
        if isinstance(offset, str):
            offset = self.regs.offset(offset)
        data, err = await self.apb_read(offset)
        assert err == expect_err, f"read 0x{offset:04x}: PSLVERR {err}, expected {expect_err}"
        if not expect_err:
            assert data is not None, f"read 0x{offset:04x}: X on prdata"
        return data

    async def status(self):
        return await self.read(self.regs.STATUS_OFFSET)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    async def command(self, code, expect_err=0):
        await self.write(self.regs.CMD_OFFSET, code, expect_err=expect_err)

    async def wait_idle(self, timeout=2_000_000, poll=64):
        """Poll STATUS until BUSY is clear; returns STATUS."""
        waited = 0
        while True:
            status = await self.status()
            if not status & self.regs.STATUS_BUSY:
                return status
            assert waited < timeout, f"BUSY still set after {waited} cycles"
            await ClockCycles(self.dut.clk_i, poll)
            waited += poll

    async def fuse_load(self, timeout=200_000):
        """FUSE_LOAD and wait for it; returns STATUS."""
        await self.command(self.regs.CMD_FUSE_LOAD)
        return await self.wait_idle(timeout)

    async def program(self, elements, bg_mask=1):
        """Write the element registers, PROG_LEN and BG_MASK."""
        for index, element in enumerate(elements):
            await self.write(self.regs.ELEM_OFFSET(index), element.to_word())
        await self.write(self.regs.PROG_LEN_OFFSET, len(elements) - 1)
        await self.write(self.regs.BG_MASK_OFFSET, bg_mask)

    async def run(self, group_mask, repair=False, wait=True, timeout=2_000_000):
        """Set GROUP_MASK and CTRL.REPAIR_EN, write RUN; wait unless told not to."""
        await self.write(self.regs.GROUP_MASK_OFFSET, group_mask)
        await self.write(self.regs.CTRL_OFFSET, self.regs.CTRL_REPAIR_EN if repair else 0)
        await self.command(self.regs.CMD_RUN)
        if wait:
            return await self.wait_idle(timeout)
        return None

    async def wait_for_op(self, group=None, count=1, timeout=200_000, poll=4):
        """Wait until ``count`` operations of ``group`` appeared after the call.

        The log is read every ``poll`` cycles, so the call returns up to
        ``poll`` cycles late; returns the cycle number then.
        """
        since = self.mon.cycle
        seen = 0
        index = len(self.mon.reqs)
        for _ in range(0, timeout, poll):
            await ClockCycles(self.dut.clk_i, poll)
            reqs = self.mon.reqs
            for req in reqs[index:]:
                if req.cycle >= since and req.valid and (group is None or req.group == group):
                    seen += 1
            index = len(reqs)
            if seen >= count:
                return self.mon.cycle
        raise AssertionError(f"no {count} operations of group {group} within {timeout} cycles")

    # -------------------------------------------------------------------------
    # Macro faults
    # -------------------------------------------------------------------------
    async def clear_macros(self):
        """Zero every macro array and empty every fault table."""
        await FallingEdge(self.dut.clk_i)
        self.dut.mem_clear_i.value = 1
        await FallingEdge(self.dut.clk_i)
        self.dut.mem_clear_i.value = 0
        self._fault_top = {}

    async def inject(self, macro, index, fault):
        """Write ``fault`` (a :class:`model.march_model.Fault`) into entry ``index``."""
        assert 0 <= index < FAULT_ENTRIES, f"fault entry {index} outside the table"
        if self._fault_top is not None:
            self._fault_top[macro] = max(self._fault_top.get(macro, 0), index + 1)
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.fault_we_i.value = 1
        dut.fault_macro_i.value = macro
        dut.fault_index_i.value = index
        dut.fault_kind_i.value = fault.kind
        dut.fault_row_i.value = fault.row
        dut.fault_col_i.value = fault.col
        dut.fault_arow_i.value = fault.arow
        dut.fault_acol_i.value = fault.acol
        dut.fault_param_i.value = fault.param
        await FallingEdge(dut.clk_i)
        dut.fault_we_i.value = 0

    async def inject_all(self, faults):
        """Inject a dict macro -> list of faults, entries from 0 up."""
        for macro, entries in faults.items():
            for index, fault in enumerate(entries):
                await self.inject(macro, index, fault)

    async def load_faults(self, macro, faults):
        """Make ``faults`` the whole fault table of a macro.

        Entries beyond the new list are emptied: those written since the
        last :meth:`clear_macros`, or all of them before this environment's
        first clear. Load every fault of a session before it starts.
        """
        assert len(faults) <= FAULT_ENTRIES, f"macro {macro}: {len(faults)} faults"
        if self._fault_top is None:
            top = FAULT_ENTRIES
        else:
            top = self._fault_top.get(macro, 0)
        for index, fault in enumerate(faults):
            await self.inject(macro, index, fault)
        for index in range(len(faults), top):
            await self.inject(macro, index, Fault(FAULT_NONE, 0, 0))

    @staticmethod
    def cell(addr, io):
        """Physical (row, column) of bit ``io`` of word ``addr``, without repair."""
        return addr >> 2, 4 * io + (addr & 3)

    # -------------------------------------------------------------------------
    # Repair registers and fuse backdoor
    # -------------------------------------------------------------------------
    async def repair_state(self, macro):
        """(shift register, active register) of one macro, 76 bits each."""
        self.dut.probe_macro_i.value = macro
        await Timer(1, unit="ps")
        return (self.dut.probe_rep_reg_o.value.to_unsigned(),
                self.dut.probe_rep_active_o.value.to_unsigned())

    async def fuse_write(self, addr, data):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.fuse_bd_we_i.value = 1
        dut.fuse_bd_addr_i.value = addr
        dut.fuse_bd_data_i.value = data
        await FallingEdge(dut.clk_i)
        dut.fuse_bd_we_i.value = 0

    async def fuse_refuse(self, addr, mask):
        """Set the refuse-to-blow mask of one fuse word."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.fuse_bd_refuse_we_i.value = 1
        dut.fuse_bd_addr_i.value = addr
        dut.fuse_bd_refuse_i.value = mask
        await FallingEdge(dut.clk_i)
        dut.fuse_bd_refuse_we_i.value = 0

    async def fuse_read(self, addr):
        self.dut.fuse_bd_addr_i.value = addr
        await Timer(1, unit="ps")
        return self.dut.fuse_bd_rdata_o.value.to_unsigned()

    async def fuse_clear(self):
        """Blank every fuse word and clear every refuse mask."""
        for addr in range(FUSE_WORDS):
            await self.fuse_write(addr, 0)
            await self.fuse_refuse(addr, 0)

    # -------------------------------------------------------------------------
    # Repair window
    # -------------------------------------------------------------------------
    async def win_read(self, macro, word):
        return await self.read(self.regs.WIN_OFFSET(macro, word))

    async def win(self, macro):
        """Decoded window of a macro: dict with rows, ios and outcome.

        ``rows`` and ``ios`` are lists of four (enable, fused, address)
        triples; ``outcome`` is the result code of word 0.
        """
        words = [await self.win_read(macro, k) for k in range(8)]
        r = self.regs

        def slot(w):
            return ((w & r.WIN_EN) != 0, (w & r.WIN_FUSED) != 0, w & r.WIN_ADDR_MASK)

        return {
            "rows": [slot(w) for w in words[:4]],
            "ios": [slot(w) for w in words[4:]],
            "outcome": (words[0] & r.WIN_STATUS_MASK) >> r.WIN_STATUS_SHIFT,
            "outcomes": [(w & r.WIN_STATUS_MASK) >> r.WIN_STATUS_SHIFT for w in words],
        }

    # -------------------------------------------------------------------------
    # Expected reports
    # -------------------------------------------------------------------------
    async def macro_model(self, macro, faults=()):
        """A :class:`MacroModel` of ``macro`` with its present active repair."""
        words, bits, _ = geometry(macro // 8)
        _, active = await self.repair_state(macro)
        return MacroModel(words, bits, faults, active)

    def check_session_reports(self, session, models, program, bg_mask):
        """Compare a finished session's reports with the models.

        ``models`` maps slot -> :class:`MacroModel` (slots left out are
        expected fault-free). Returns a list of mismatch strings; empty when
        every report is where the model puts it, L cycles after its
        operation, and the marker returns on all eight slots.
        """
        words, _, _ = geometry(session.group)
        ops = session_ops(program, bg_mask, words)
        errors = []
        lat = self.latency
        expected = {}
        for slot in range(8):
            model = models.get(slot)
            if model is None:
                continue
            for index, rep in model.run(ops).items():
                expected[(session.first_cycle + index + lat, slot)] = rep
        first = session.first_cycle + lat
        last = session.first_cycle + len(ops) - 1 + lat
        seen = {}
        for r in self.mon.reports_between(first, last):
            seen[(r.cycle, r.slot)] = r.report
        for key in sorted(set(expected) | set(seen)):
            exp = expected.get(key)
            got = seen.get(key)
            got_fail = got.failure_only() if got is not None and got.valid else None
            if got is not None and not got.valid and (got.row or got.count or any(got.ios)):
                errors.append(f"cycle {key[0]} slot {key[1]}: fields without valid {got}")
            if exp != got_fail:
                index = key[0] - lat - session.first_cycle
                op = ops[index] if 0 <= index < len(ops) else None
                errors.append(f"cycle {key[0]} slot {key[1]} op {index} {op}: "
                              f"expected {exp}, seen {got}")
        for slot in range(8):
            got = seen.get((last, slot))
            if got is None or not got.eos or got.abort:
                errors.append(f"slot {slot}: no marker at cycle {last}, seen {got}")
        return errors


def decode_active(reg):
    """Winning (slot, address) rows and I/Os of a repair register."""
    return decode_repair(reg)


__all__ = ["SliceEnv", "Regs", "FAULT_ENTRIES", "TestPathMonitor", "Session", "Req", "Report", "ApbDone",
           "Fault", "FailReport", "decode_active"]

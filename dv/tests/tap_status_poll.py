# =============================================================================
# tap_status_poll.py
# STATUS polling through the TAP and its timeline check
# =============================================================================

import math

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, RisingEdge

# Age bounds of the interface specification, section 8.4. A capture shows the
# status as sampled at a core edge later than OLDEST_CORE core cycles after the
# OLDEST_TCK-th TCK edge before the capture edge, and no later than NEWEST_CORE
# core cycles after the NEWEST_TCK-th.
OLDEST_TCK  = 8
OLDEST_CORE = 2
NEWEST_TCK  = 4
NEWEST_CORE = 4


def now_ps():
    return round(get_sim_time("ps"))


# -----------------------------------------------------------------------------
# Chained STATUS scans
# -----------------------------------------------------------------------------
class StatusPoller:
    """Back-to-back STATUS scans driven bit by bit on a running TCK.

    Starts in Run-Test/Idle with STATUS in the instruction register, chains
    Update-DR to Select-DR, so one capture comes every ``length + 4`` TCK
    cycles, and ends in Run-Test/Idle. Each capture is kept as (time of the
    capture edge in ps, word).
    """

    def __init__(self, dut, length):
        self.dut = dut
        self.length = length
        self.captures = []
        self.captured = Event()
        self._stop = False
        self._task = None

    async def _step(self, tms, tdi=0):
        dut = self.dut
        await FallingEdge(dut.tck_i)
        dut.tms_i.value = tms
        dut.tdi_i.value = tdi
        await RisingEdge(dut.tck_i)
        tdo = dut.tdo_o.value
        return int(tdo) if tdo.is_resolvable else 0

    async def _run(self):
        await self._step(1)
        await self._step(0)
        while True:
            await self._step(0)
            edge = now_ps()
            word = 0
            for bit in range(self.length):
                word |= await self._step(1 if bit == self.length - 1 else 0) << bit
            self.captures.append((edge, word))
            self.captured.set()
            await self._step(1)
            if self._stop:
                await self._step(0)
                return
            await self._step(1)
            await self._step(0)

    def start(self):
        self._stop = False
        self._task = cocotb.start_soon(self._run())

    async def stop(self):
        """Finish the scan in progress and park in Run-Test/Idle."""
        self._stop = True
        await self._task

    async def next_capture(self):
        """Wait for the next capture; returns its edge time."""
        self.captured.clear()
        await self.captured.wait()
        return self.captures[-1][0]


# -----------------------------------------------------------------------------
# Interrupt edges
# -----------------------------------------------------------------------------
class IrqWatch:
    """Times of the rising edges of irq_o, which mark the end of a run."""

    def __init__(self, dut):
        self.dut = dut
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.irq_o)
            self.rises.append(now_ps())

    async def next_rise(self, count, limit_cycles):
        """Time of rise number ``count``, waiting up to ``limit_cycles`` core cycles."""
        for _ in range(limit_cycles):
            if len(self.rises) > count:
                return self.rises[count]
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"irq_o did not rise within {limit_cycles} cycles")


def model_delays(tap):
    """Bits that the synchronizer model held back, over the synchronizers of a bgw_tap."""
    total = 0
    for child in tap:
        if hasattr(child, "late_count"):
            total += int(child.late_count.value)
    return total


# -----------------------------------------------------------------------------
# Values the status may show
# -----------------------------------------------------------------------------
class StatusTimeline:
    """The status values that the test's own stimulus gives, in order.

    Each change is known to take place between two times in ps. A capture
    may show any value whose possible holding time meets the capture's age
    window.
    """

    def __init__(self, value, tck_ps, clk_ps):
        self.tck_ps = tck_ps
        self.clk_ps = clk_ps
        self.changes = [(-math.inf, -math.inf, value)]

    def change(self, earliest, latest, value):
        assert earliest <= latest and earliest >= self.changes[-1][0], "changes out of order"
        self.changes.append((earliest, latest, value))

    def window(self, edge):
        return (edge - OLDEST_TCK * self.tck_ps + OLDEST_CORE * self.clk_ps,
                edge - NEWEST_TCK * self.tck_ps + NEWEST_CORE * self.clk_ps)

    def allowed(self, edge):
        oldest, newest = self.window(edge)
        values = set()
        for index, (earliest, _, value) in enumerate(self.changes):
            ends = self.changes[index + 1][1] if index + 1 < len(self.changes) else math.inf
            if earliest <= newest and ends >= oldest:
                values.add(value)
        return values

    def summary(self, captures):
        """Captures, and those whose window held more than one value."""
        near = sum(1 for edge, _ in captures if len(self.allowed(edge)) > 1)
        return f"{len(captures)} captures, {near} of them near a change"

    def check(self, captures, label, width):
        """Problems of the captures against the timeline, one line each."""
        problems = []
        for edge, word in captures:
            allowed = self.allowed(edge)
            if word not in allowed:
                shown = ", ".join(f"0b{v:0{width}b}" for v in sorted(allowed))
                problems.append(f"{label}: capture at {edge} ps read 0b{word:0{width}b}, "
                                f"the status held only {shown} in its window")
        return problems

# =============================================================================
# errlog_env.py
# Error logger testbench: drivers, slice model, scoreboard
# =============================================================================
"""Cycle ``n`` is the one that the model's edge ``n`` starts. Pins set by a
test apply from the coming cycle, ``env.cycle``."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event as Trigger
from cocotb.triggers import FallingEdge, Timer

from model.errlog_model import (
    COUNTER_NAMES, REG, ErrlogModel, Pins, Report,
)

CLK_PERIOD_PS = 1666
MISMATCH_LIMIT = 20


# -----------------------------------------------------------------------------
# Slice model: one report port
# -----------------------------------------------------------------------------
class Traffic:
    """Reports of one port: hot lines, transients, uncorrectable reports and bursts.

    ``rate`` is the chance of a report in a cycle. A report is on a hot line
    with chance ``hot_share``, uncorrectable with chance ``uc_share``, and
    otherwise a transient on a random line of ``sets``. With ``distinct`` set,
    every report is on a new line.
    """

    def __init__(self, rng, port):
        self.rng = rng
        self.port = port
        self.rate = 0.0
        self.hot = []
        self.hot_share = 0.0
        self.uc_share = 0.0
        self.sets = (0, 2047)
        self.distinct = False
        self.next_line = 0
        self.sent = 0

    def configure(self, **settings):
        for key, value in settings.items():
            if not hasattr(self, key):
                raise AttributeError(key)
            setattr(self, key, value)
        return self

    def stop(self):
        self.rate = 0.0

    def word(self, line, uc=0):
        rng = self.rng
        if self.port == 0:
            macro, word, bit = rng.randrange(128), rng.randrange(1024), rng.randrange(144)
        else:
            macro, word, bit = 128 + rng.randrange(8), rng.randrange(2048), rng.randrange(72)
        return Report(uc, line[0], line[1], macro, word, bit)

    def draw(self):
        rng = self.rng
        if self.rate <= 0.0 or rng.random() >= self.rate:
            return None
        if self.distinct:
            base = self.next_line
            self.next_line = (self.next_line + 1) % (2048 * 16)
            line = ((base + 1024 * self.port) % 2048, base // 2048)
            uc = int(rng.random() < self.uc_share)
        elif self.hot and rng.random() < self.hot_share:
            line = rng.choice(self.hot)
            uc = 0
        else:
            line = (rng.randint(*self.sets), rng.randrange(16))
            uc = int(rng.random() < self.uc_share)
        self.sent += 1
        return self.word(line, uc)


# -----------------------------------------------------------------------------
# Slice model: acknowledges
# -----------------------------------------------------------------------------
class Acker:
    """Acknowledges of eviction requests.

    Each request draws one behaviour: ``prompt`` (after a random delay),
    ``late`` (after its withdrawal), ``wrong`` (a wrong tag, then the right
    one) or ``never``. ``stray`` is the chance of an acknowledge with a random
    tag in a cycle without a request.
    """

    def __init__(self, rng):
        self.rng = rng
        self.weights = {"prompt": 1.0}
        self.delay = (0, 12)
        self.late_delay = (1, 6)
        self.stray = 0.0
        self.enabled = True
        self.plan = []
        self.last = None
        self.late = []
        self.acks = []

    def configure(self, **settings):
        for key, value in settings.items():
            if not hasattr(self, key):
                raise AttributeError(key)
            setattr(self, key, value)
        return self

    def drive(self, cycle, req, tag):
        rng = self.rng
        if req and self.last != tag:
            kinds = list(self.weights)
            kind = rng.choices(kinds, [self.weights[k] for k in kinds])[0]
            self.plan = []
            if kind == "prompt":
                self.plan = [(cycle + rng.randint(*self.delay), tag)]
            elif kind == "wrong":
                wrong = (tag + rng.randint(1, 63)) % 64
                first = cycle + rng.randint(*self.delay)
                self.plan = [(first, wrong), (first + rng.randint(1, 4), tag)]
            elif kind == "late":
                self.late.append(tag)
        if not req and self.last is not None:
            for old in self.late:
                self.plan.append((cycle + rng.randint(*self.late_delay), old))
            self.late = []
        self.last = tag if req else None
        if not self.enabled:
            self.plan = [p for p in self.plan if p[0] > cycle]
            return 0, 0
        for index, (when, ack_tag) in enumerate(self.plan):
            if when <= cycle:
                self.plan.pop(index)
                self.acks.append((cycle, ack_tag))
                return 1, ack_tag
        if not req and self.stray and rng.random() < self.stray:
            ack_tag = rng.randrange(64)
            self.acks.append((cycle, ack_tag))
            return 1, ack_tag
        return 0, 0


# -----------------------------------------------------------------------------
# APB master, one transfer at a time
# -----------------------------------------------------------------------------
class Transfer:
    def __init__(self, write, addr, data, strb, at):
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.at = at
        self.setup_cycle = None
        self.end_cycle = None
        self.rdata = None
        self.err = None
        self.done = Trigger()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class ErrlogEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.counter_w = int(cocotb.plusargs.get("counter_w", 48))
        self.model = ErrlogModel(self.counter_w)
        self.data = Traffic(random.Random(self.rng.random()), 0)
        self.tag = Traffic(random.Random(self.rng.random()), 1)
        self.sources = (self.data, self.tag)
        self.acker = Acker(random.Random(self.rng.random()))
        self.lookup_rng = random.Random(self.rng.random())
        self.lookup_fixed = None
        self.por_ni = 0
        self.rst_ni = 1
        self.release_cycle = None
        self.warm_window = None
        self.forced = {}
        self.queue = []
        self.current = None
        self.phase = None
        self.waiters = []
        self.hooks = []
        self.mismatches = []
        self.checking = False
        self.last_pins = {}
        self.seen = {}

    # -------------------------------------------------------------------------
    # Start, resets
    # -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pprot_i",
                     "data_err_valid_i", "data_err_i", "tag_err_valid_i", "tag_err_i",
                     "retire_ack_i", "retire_ack_tag_i", "lookup_set_i"):
            getattr(dut, name).value = 0
        dut.pstrb_i.value = 0xF
        dut.por_ni.value = 0
        dut.rst_ni.value = 1
        self.handles = {name: getattr(dut, name) for name in (
            "prdata_o", "pready_o", "pslverr_o", "irq_o", "fatal_o", "retire_req_o",
            "retire_set_o", "retire_way_o", "retire_tag_o", "lookup_mask_o")}
        self.wide = {"prdata_o", "retire_set_o", "retire_way_o", "retire_tag_o", "lookup_mask_o"}
        self.inputs = {name: getattr(dut, name) for name in (
            "por_ni", "rst_ni", "psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i",
            "pstrb_i", "data_err_valid_i", "data_err_i", "tag_err_valid_i", "tag_err_i",
            "retire_ack_i", "retire_ack_tag_i", "lookup_set_i")}
        Clock(dut.clk_i, CLK_PERIOD_PS, unit="ps").start(start_high=False)
        self.cycle = 0
        cocotb.start_soon(self._run())
        await self.cycles(3)
        self.checking = True
        await self.power_on_reset(low=3)
        await self.cycles(4)

    async def power_on_reset(self, low=3):
        """``por_ni`` low from the coming cycle for ``low`` cycles.

        Returns in the first cycle in which the ports take a report or a
        transfer, two edges after the sticky state leaves reset at edge R.
        """
        self.por_ni = 0
        await self.cycles(low)
        self.por_ni = 1
        self.release_cycle = self.cycle + 2
        await self.until_cycle(self.release_cycle + 2)
        return self.release_cycle + 2

    async def warm_reset(self, low=3, clear_of_leak=True):
        """``rst_ni`` low from the coming cycle for ``low`` cycles; returns in cycle W1.

        The first edge of the reset is kept off a leak tick, because the
        specification leaves a tick at that edge open.
        """
        if clear_of_leak:
            await self.until(lambda: not self.model.leak_due(4), 64, "a gap between leak ticks")
        fall = self.cycle
        self.warm_window = (fall, fall + low + 3)
        self.rst_ni = 0
        await self.cycles(low)
        self.rst_ni = 1
        w1 = self.cycle + 3
        await self.until_cycle(w1)
        self.warm_window = None
        return fall + 3, w1

    # -------------------------------------------------------------------------
    # Waiting
    # -------------------------------------------------------------------------
    async def cycles(self, count):
        await self.until_cycle(self.cycle + count)

    async def until_cycle(self, cycle):
        if cycle <= self.cycle:
            return
        trigger = Trigger()
        self.waiters.append((cycle, trigger))
        await trigger.wait()
        self.check()

    async def until(self, condition, limit=10_000, text="condition"):
        for _ in range(limit):
            if condition():
                return self.cycle
            await self.cycles(1)
        raise AssertionError(f"{text} not reached in {limit} cycles")

    async def quiesce(self, extra=8, limit=20_000):
        """Stop the reports and wait until the model holds nothing in flight."""
        for source in self.sources:
            source.stop()
        await self.until(lambda: not self.model.busy() and not self.forced_reports(),
                         limit, "quiet logger")
        await self.cycles(extra)

    def forced_reports(self):
        return any(key[1] in ("data", "tag") for key in self.forced)

    # -------------------------------------------------------------------------
    # Directed reports and pins
    # -------------------------------------------------------------------------
    def report_at(self, port, report, cycle=None):
        """Put a report on a port in ``cycle`` (the coming cycle by default)."""
        cycle = self.cycle if cycle is None else cycle
        self.forced[(cycle, "data" if port == 0 else "tag")] = report
        return cycle

    def ack_at(self, tag, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        self.forced[(cycle, "ack")] = tag
        return cycle

    async def report(self, port, report):
        cycle = self.report_at(port, report)
        await self.until_cycle(cycle + 1)
        return cycle

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def post(self, write, name, data=0, strb=0xF, at=None):
        addr = REG[name] if isinstance(name, str) else name
        transfer = Transfer(write, addr, data, strb, at)
        self.queue.append(transfer)
        return transfer

    async def transfer(self, write, name, data=0, strb=0xF, at=None):
        transfer = self.post(write, name, data, strb, at)
        await transfer.done.wait()
        self.check()
        return transfer

    async def write(self, name, data, strb=0xF, expect_err=0):
        transfer = await self.transfer(1, name, data, strb)
        assert transfer.err == expect_err, (
            f"write of {name} gave PSLVERR {transfer.err}, expected {expect_err}")
        return transfer

    async def read(self, name, expect_err=0):
        transfer = await self.transfer(0, name)
        assert transfer.err == expect_err, (
            f"read of {name} gave PSLVERR {transfer.err}, expected {expect_err}")
        return transfer.rdata

    async def read_wide(self, low_name):
        """A 48-bit value read low word first; returns (value, saturated bit)."""
        low = await self.read(low_name)
        high = await self.read(REG[low_name] + 4 if isinstance(low_name, str) else low_name + 4)
        return ((high & 0xFFFF) << 32) | low, high >> 31

    async def counters(self, port):
        prefix = "DATA" if port == 0 else "TAG"
        values = {}
        for name in COUNTER_NAMES:
            values[name] = await self.read_wide(f"{prefix}_{name}_LO")
        return values

    def _apb(self, pready):
        transfer = self.current
        if transfer is not None and self.phase == "access" and pready:
            transfer.rdata = self.seen["prdata_o"]
            transfer.err = self.seen["pslverr_o"]
            transfer.end_cycle = self.cycle
            self.current = None
            transfer.done.set()
            return 1, 1, transfer
        if transfer is not None:
            if self.phase == "setup":
                self.phase = "access"
            return 1, 1 if self.phase == "access" else 0, transfer
        if self.queue and (self.queue[0].at is None or self.queue[0].at <= self.cycle):
            transfer = self.current = self.queue.pop(0)
            transfer.setup_cycle = self.cycle
            self.phase = "setup"
            return 1, 0, transfer
        return 0, 0, None

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def _run(self):
        falling = FallingEdge(self.dut.clk_i)
        while True:
            await falling
            self._cycle()

    def _read_outputs(self):
        seen = {}
        for name, handle in self.handles.items():
            value = handle.value
            if not value.is_resolvable:
                seen[name] = None
            elif name in self.wide:
                seen[name] = value.to_unsigned()
            else:
                seen[name] = int(value)
        self.seen = seen
        return seen

    def _mismatch(self, text):
        if len(self.mismatches) < MISMATCH_LIMIT:
            self.mismatches.append(f"cycle {self.cycle}: {text}")
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    def _compare(self, seen):
        out = self.model.outputs()

        def compare(name, expected, mask=None):
            value = seen[name]
            if value is None:
                self._mismatch(f"{name} is unknown, expected {expected:#x}")
            elif mask is None and value != expected:
                self._mismatch(f"{name} is {value:#x}, expected {expected:#x}")
            elif mask is not None and (value ^ expected) & mask:
                self._mismatch(f"{name} is {value:#x}, expected {expected:#x} under {mask:#x}")

        compare("pready_o", out.pready)
        if out.pready:
            access = self.model.accesses[-1]
            name = f"{'write' if access.write else 'read'} of {access.addr:#05x}"
            compare("pslverr_o", out.pslverr)
            if out.prdata_mask:
                compare("prdata_o", out.prdata, out.prdata_mask)
            if self.mismatches and self.mismatches[-1].startswith(f"cycle {self.cycle}: p"):
                self.mismatches[-1] += f" ({name})"
        if out.irq_known:
            compare("irq_o", out.irq)
        compare("fatal_o", out.fatal)
        compare("retire_req_o", out.retire_req)
        if out.retire_req:
            compare("retire_set_o", out.retire_set)
            compare("retire_way_o", out.retire_way)
            compare("retire_tag_o", out.retire_tag)
        compare("lookup_mask_o", out.lookup_mask)

    def _lookup(self):
        if self.lookup_fixed is not None:
            return self.lookup_fixed
        rng = self.lookup_rng
        draw = rng.random()
        masks = self.model.set_masks
        if masks and draw < 0.6:
            return rng.choice(list(masks))
        if draw < 0.7 and self.model.req:
            return self.model.outputs().retire_set
        return rng.randrange(2048)

    def _cycle(self):
        seen = self._read_outputs()
        if self.checking:
            known = len(self.mismatches)
            self._compare(seen)
            if len(self.mismatches) > known:
                self._wake_all()
        cycle = self.cycle
        for hook in list(self.hooks):
            hook(self, seen)

        pins = Pins(por_ni=self.por_ni, rst_ni=self.rst_ni)
        psel, penable, transfer = self._apb(seen["pready_o"])
        if transfer is not None:
            pins.psel, pins.penable, pins.pwrite = psel, penable, transfer.write
            pins.paddr, pins.pwdata, pins.pstrb = transfer.addr, transfer.data, transfer.strb
        for source, key in ((self.data, "data"), (self.tag, "tag")):
            report = self.forced.pop((cycle, key), None)
            if report is None:
                report = source.draw()
            if report is not None:
                setattr(pins, f"{key}_valid", 1)
                setattr(pins, f"{key}_report", report.pack())
        req = seen["retire_req_o"] == 1
        tag = seen["retire_tag_o"] if req else None
        self.acker.enabled = self.warm_window is None and self.por_ni
        ack, ack_tag = self.acker.drive(cycle, req, tag)
        forced_ack = self.forced.pop((cycle, "ack"), None)
        if forced_ack is not None:
            ack, ack_tag = 1, forced_ack
        pins.ack, pins.ack_tag = ack, ack_tag
        pins.lookup_set = self._lookup()

        values = {
            "por_ni": pins.por_ni, "rst_ni": pins.rst_ni, "psel_i": pins.psel,
            "penable_i": pins.penable, "pwrite_i": pins.pwrite, "paddr_i": pins.paddr,
            "pwdata_i": pins.pwdata, "pstrb_i": pins.pstrb, "data_err_valid_i": pins.data_valid,
            "data_err_i": pins.data_report, "tag_err_valid_i": pins.tag_valid,
            "tag_err_i": pins.tag_report, "retire_ack_i": pins.ack,
            "retire_ack_tag_i": pins.ack_tag, "lookup_set_i": pins.lookup_set,
        }
        for name, value in values.items():
            if self.last_pins.get(name) != value:
                self.inputs[name].value = value
                self.last_pins[name] = value
        self.pins = pins
        self.model.step(pins)
        self.cycle += 1

        ready = [w for w in self.waiters if w[0] <= self.cycle]
        if ready:
            self.waiters = [w for w in self.waiters if w[0] > self.cycle]
            for _, trigger in ready:
                trigger.set()

    def _wake_all(self):
        """Wake every waiting test so that its next check reports the mismatch."""
        for _, trigger in self.waiters:
            trigger.set()
        self.waiters = []
        for transfer in [self.current] + self.queue:
            if transfer is not None:
                transfer.done.set()

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def check(self):
        if self.mismatches:
            raise AssertionError("design differs from the model:\n  " + "\n  ".join(self.mismatches))

    async def audit(self):
        """Read back every register and window; each read is checked against the model."""
        for name in ("ID", "CTRL", "THRESHOLD", "WAY_CAP", "LEAK_PERIOD_LO", "LEAK_PERIOD_HI",
                     "TIMEOUT", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "FATAL", "UNTRACKED",
                     "STALE_ACKS", "LOST_EVENTS", "FIRST_UE0", "FIRST_UE1", "FIRST_CE0",
                     "FIRST_CE1", "LOG_STATUS", "LOG_HEAD0", "LOG_HEAD1", "LOG_HEAD2",
                     "LOG_HEAD3", "LOG_HEAD4", "INJECT0", "INJECT1", "CMD", "CMD_STATUS"):
            await self.read(name)
        await self.read_wide("TIME_LO")
        for port in (0, 1):
            await self.counters(port)
        await self.read_table()
        await self.read_tracker()

    async def read_table(self):
        words = []
        for index in range(64):
            await self.write("TABLE_INDEX", index)
            words.append(await self.read("TABLE_DATA"))
        return words

    async def read_tracker(self):
        words = []
        for index in range(32):
            await self.write("TRACK_INDEX", index)
            words.append(await self.read("TRACK_DATA"))
        return words

    async def conservation(self, port):
        """Counters of a quiet port read from the design; returns (seen, kept, saturated)."""
        values = await self.counters(port)
        seen = values["CORRECTABLE"][0] + values["UNCORRECTABLE"][0]
        kept = values["MERGED"][0] + values["PROCESSED"][0] + values["LOST"][0]
        saturated = any(sat for _, sat in values.values())
        return seen, kept, saturated

    async def pop_all(self):
        """Pop every logged event without reading it."""
        await self.cycles(4)
        for _ in range(await self.read("LOG_STATUS") & 0x7F):
            await self.write("LOG_POP", 1)

    async def drain_log(self, limit=80):
        """Pop and return every logged event as its five head words."""
        events = []
        for _ in range(limit):
            await self.cycles(4)
            status = await self.read("LOG_STATUS")
            if not status & 0x7F:
                break
            words = [await self.read(f"LOG_HEAD{k}") for k in range(5)]
            events.append(words)
            await self.write("LOG_POP", 1)
        return events


def figure(text):
    print(f"figure: {text}", flush=True)


def errlog_test(**kwargs):
    """cocotb test on an environment out of its power-on reset, checked at the end.

    The simulated-time limit is the testbench's watchdog, about 1.2 million cycles.
    """
    kwargs.setdefault("timeout_time", 2000)
    kwargs.setdefault("timeout_unit", "us")

    def wrap(body):
        async def run(dut):
            env = ErrlogEnv(dut)
            await env.start()
            await body(env)
            await Timer(1, unit="ps")
            env.check()

        run.__doc__ = body.__doc__
        run.__module__ = body.__module__
        run.__qualname__ = body.__qualname__
        return cocotb.test(name=body.__name__, **kwargs)(run)

    return wrap

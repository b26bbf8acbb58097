#!/usr/bin/env python3
# =============================================================================
# errlog_model.py
# Cycle model of the error logger
# =============================================================================
"""Outputs and register reads carry a mask of the bits that the specification
fixes in that cycle; the other bits are free.

``python3 errlog_model.py check`` runs the self-checks.
"""

import sys
from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Sizes
# -----------------------------------------------------------------------------
QUEUE_DEPTH = 8
REPEAT_MAX = 15
NUM_TRACK = 32
COUNT_MAX = 15
NUM_RETIRE = 64
LOG_DEPTH = 64
STAGE_DEPTH = 4
TIME_W = 48
SMALL_MAX = (1 << 32) - 1
WORD = 0xFFFF_FFFF

INSERT_LATENCY = 3
UPDATE_DELAY = 3
HEAD_DELAY = 2

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG = {
    "ID": 0x000, "CTRL": 0x004, "THRESHOLD": 0x008, "WAY_CAP": 0x00C,
    "LEAK_PERIOD_LO": 0x010, "LEAK_PERIOD_HI": 0x014, "TIMEOUT": 0x018,
    "STATUS": 0x01C, "IRQ_STATUS": 0x020, "IRQ_ENABLE": 0x024, "FATAL": 0x028,
    "TIME_LO": 0x030, "TIME_HI": 0x034,
    "UNTRACKED": 0x150, "STALE_ACKS": 0x154, "LOST_EVENTS": 0x158,
    "FIRST_UE0": 0x200, "FIRST_UE1": 0x204, "FIRST_CE0": 0x208, "FIRST_CE1": 0x20C,
    "FIRST_CLEAR": 0x210,
    "LOG_STATUS": 0x300, "LOG_HEAD0": 0x304, "LOG_HEAD1": 0x308, "LOG_HEAD2": 0x30C,
    "LOG_HEAD3": 0x310, "LOG_HEAD4": 0x314, "LOG_POP": 0x318,
    "INJECT0": 0x400, "INJECT1": 0x404, "CMD": 0x500, "CMD_STATUS": 0x504,
    "TABLE_INDEX": 0x600, "TABLE_DATA": 0x604, "TRACK_INDEX": 0x608, "TRACK_DATA": 0x60C,
}
COUNTER_BASE = 0x100
COUNTER_NAMES = ["CORRECTABLE", "UNCORRECTABLE", "MERGED", "PROCESSED", "LOST"]
for _port, _prefix in enumerate(("DATA", "TAG")):
    for _k, _name in enumerate(COUNTER_NAMES):
        REG[f"{_prefix}_{_name}_LO"] = COUNTER_BASE + 8 * (5 * _port + _k)
        REG[f"{_prefix}_{_name}_HI"] = COUNTER_BASE + 8 * (5 * _port + _k) + 4

ID_VALUE = 0x4247_4C01
CTRL_RESET = 0x27
CTRL_BITS = 0x37
THRESHOLD_RESET = 4
WAY_CAP_RESET = 2
LEAK_RESET = 600_000_000
TIMEOUT_RESET = 65_536
INJECT0_BITS = 0xC7FF_F0FF
INJECT1_BITS = 0x00FF_07FF
CMD_BITS = 0x07FF_F003

CTRL_DATA_EN, CTRL_TAG_EN, CTRL_RETIRE_UE = 0x1, 0x2, 0x4
CTRL_FATAL_DATA, CTRL_FATAL_TAG = 0x10, 0x20

READ_ONLY = {
    REG[n] for n in ("ID", "STATUS", "TIME_LO", "TIME_HI", "UNTRACKED", "STALE_ACKS",
                     "LOST_EVENTS", "FIRST_UE0", "FIRST_UE1", "FIRST_CE0", "FIRST_CE1",
                     "LOG_STATUS", "LOG_HEAD0", "LOG_HEAD1", "LOG_HEAD2", "LOG_HEAD3",
                     "LOG_HEAD4", "CMD_STATUS", "TABLE_DATA", "TRACK_DATA")
} | set(range(COUNTER_BASE, COUNTER_BASE + 80, 4))
WRITE_ONLY = {REG["FIRST_CLEAR"], REG["LOG_POP"]}
MAPPED = set(REG.values())

# Interrupt causes
IRQ_EVENT, IRQ_DATA_LOST, IRQ_TAG_LOST, IRQ_REFUSED = 0x001, 0x002, 0x004, 0x008
IRQ_TIMEOUT, IRQ_LOG_DROP, IRQ_UNCORR, IRQ_CMD_DONE = 0x010, 0x020, 0x040, 0x080
IRQ_STALE_ACK, IRQ_UNTRACKED, IRQ_SATURATED = 0x100, 0x200, 0x400
IRQ_ALL = 0x7FF

# Enumerations
EV_ERROR, EV_RETIRE, EV_REFUSED, EV_TIMEOUT = 0, 1, 2, 3
REASON_THRESHOLD, REASON_UNCORR, REASON_SOFTWARE = 0, 1, 2
CAUSE_NONE, CAUSE_FULL, CAUSE_WAY_CAP = 0, 1, 2
FREE, COUNTING, PENDING, PARKED = 0, 1, 2, 3
OP_INSERT, OP_INSERT_EVICT, OP_REMOVE = 0, 1, 2
RES_OK, RES_PRESENT, RES_FULL, RES_WAY_CAP, RES_NOT_FOUND = 0, 1, 2, 3, 4
SRC_DATA, SRC_TAG, SRC_INJECT = 0, 1, 2


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Report:
    uncorrectable: int = 0
    set: int = 0
    way: int = 0
    macro: int = 0
    word: int = 0
    bit: int = 0

    def pack(self):
        return ((self.uncorrectable << 42) | (self.set << 31) | (self.way << 27)
                | (self.macro << 19) | (self.word << 8) | self.bit)

    @staticmethod
    def unpack(value):
        return Report((value >> 42) & 1, (value >> 31) & 0x7FF, (value >> 27) & 0xF,
                      (value >> 19) & 0xFF, (value >> 8) & 0x7FF, value & 0xFF)

    @property
    def line(self):
        return (self.set, self.way)


@dataclass
class Item:
    report: Report
    repeat: int = 1
    tag_port: int = 0
    injected: int = 0


@dataclass(frozen=True)
class Event:
    kind: int
    stamp: int
    tag_port: int = 0
    injected: int = 0
    untracked: int = 0
    replaced: int = 0
    reason: int = 0
    cause: int = 0
    index: int = 0
    repeat: int = 0
    report: Report = Report()

    def words(self):
        r = self.report
        head0 = ((1 << 31) | (r.uncorrectable << 20) | (self.repeat << 16) | (self.index << 10)
                 | (self.cause << 8) | (self.reason << 6) | (self.replaced << 5)
                 | (self.untracked << 4) | (self.injected << 3) | (self.tag_port << 2)
                 | self.kind)
        return [head0, (r.set << 16) | (r.way << 12) | r.macro, (r.bit << 16) | r.word,
                self.stamp & WORD, (self.stamp >> 32) & 0xFFFF]


@dataclass
class Counter:
    value: int = 0
    saturated: int = 0


@dataclass
class TrackEntry:
    state: int = FREE
    set: int = 0
    way: int = 0
    count: int = 0

    @property
    def line(self):
        return (self.set, self.way)


@dataclass
class TableEntry:
    valid: int = 0
    set: int = 0
    way: int = 0
    reason: int = 0
    unacked: int = 0

    @property
    def line(self):
        return (self.set, self.way)


@dataclass
class First:
    valid: int = 0
    overflow: int = 0
    tag_port: int = 0
    report: Report = Report()

    def words(self):
        r = self.report
        return ((self.valid << 31) | (self.overflow << 30) | (self.tag_port << 29)
                | (r.set << 16) | (r.way << 12) | r.macro, (r.bit << 16) | r.word)


@dataclass
class Pins:
    por_ni: int = 1
    rst_ni: int = 1
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0xF
    data_valid: int = 0
    data_report: int = 0
    tag_valid: int = 0
    tag_report: int = 0
    ack: int = 0
    ack_tag: int = 0
    lookup_set: int = 0


@dataclass
class Outputs:
    """Outputs of one cycle, with the mask of the bits that are fixed."""

    pready: int = 0
    prdata: int = 0
    prdata_mask: int = 0
    pslverr: int = 0
    irq: int = 0
    irq_known: bool = True
    fatal: int = 0
    retire_req: int = 0
    retire_set: int = 0
    retire_way: int = 0
    retire_tag: int = 0
    lookup_mask: int = 0


@dataclass
class Access:
    """An APB transfer as the model performed it."""

    edge: int
    write: int
    addr: int
    wdata: int
    err: int
    rdata: int = 0
    mask: int = 0
    effects: dict = field(default_factory=dict)


class Port:
    def __init__(self, counter_max):
        self.counter_max = counter_max
        self.in_reg = None
        self.queue = []
        self.counters = {name: Counter() for name in COUNTER_NAMES}

    def add(self, name, amount):
        """Add to a counter; returns True when its SATURATED bit rises."""
        counter = self.counters[name]
        if counter.value + amount > self.counter_max:
            rises = not counter.saturated
            counter.value = self.counter_max
            counter.saturated = 1
            return rises
        counter.value += amount
        return False


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class ErrlogModel:
    def __init__(self, counter_w=48):
        self.counter_w = counter_w
        self.counter_max = (1 << counter_w) - 1
        self.edge = 0
        self.in_por = True
        self.por_sync = 0
        self.accesses = []
        self.lost_reports = [0, 0]
        self.displaced = []
        self.warm_sync = [1, 1]
        self._power_on()

    # -------------------------------------------------------------------------
    # Reset state
    # -------------------------------------------------------------------------
    def _power_on(self):
        self.ports = [Port(self.counter_max), Port(self.counter_max)]
        self.time = 0
        self.rr_last = SRC_INJECT
        self.pipe = []
        self.track = [TrackEntry() for _ in range(NUM_TRACK)]
        self.pending_fifo = []
        self.cand_in_stage = None
        self.cand_offer_edge = None
        self.last_untracked = None
        self.untracked = 0
        self.untracked_irq_due = False
        self.stage = None
        self.table = [TableEntry() for _ in range(NUM_RETIRE)]
        self.set_masks = {}
        self.stale_acks = 0
        self.staging = []
        self.presented = []
        self.deferred = None
        self.log = []
        self.head_from = 0
        self.lost_events = 0
        self.first = {1: First(), 0: First()}
        self.irq_status = 0
        self.irq_free = 0
        self.lookup_q = 0
        self.lookup_mask = 0
        self.warm_q = 0
        self.warm_armed = 0
        self._warm_clear()

    def _warm_clear(self):
        for port in self.ports:
            port.in_reg = None
            port.queue = []
        self.req = 0
        self.req_idx = 0
        self.req_age = 0
        self.owed = []
        self.ctrl = CTRL_RESET
        self.threshold = THRESHOLD_RESET
        self.way_cap = WAY_CAP_RESET
        self.leak_period = LEAK_RESET
        self.leak_count = 0
        self.timeout = TIMEOUT_RESET
        self.inject0 = 0
        self.inject1 = 0
        self.inject_valid = 0
        self.inject_sent = (0, 0)
        self.cmd = 0
        self.cmd_valid = 0
        self.cmd_arrival = None
        self.cmd_busy = 0
        self.cmd_done = 0
        self.cmd_result = 0
        self.cmd_index = 0
        self.table_index = 0
        self.track_index = 0
        self.snapshot = None
        self.irq_enable = 0
        self.irq = 0
        self.irq_known = True
        self.fatal = 0
        self.apb_setup = 0
        self.pready = 0
        self.prdata = 0
        self.prdata_mask = 0
        self.pslverr = 0

    @property
    def warm_active(self):
        return not self.warm_q

    # -------------------------------------------------------------------------
    # Outputs of the present cycle
    # -------------------------------------------------------------------------
    def outputs(self):
        if self.in_por:
            return Outputs()
        out = Outputs(pready=self.pready, prdata=self.prdata, prdata_mask=self.prdata_mask,
                      pslverr=self.pslverr, irq=self.irq, irq_known=self.irq_known,
                      fatal=self.fatal, retire_req=self.req, lookup_mask=self.lookup_mask)
        if self.req:
            entry = self.table[self.req_idx]
            out.retire_set, out.retire_way, out.retire_tag = entry.set, entry.way, self.req_idx
        return out

    # -------------------------------------------------------------------------
    # Views used by tests
    # -------------------------------------------------------------------------
    def counter(self, port, name):
        return self.ports[port].counters[name].value

    def queues_empty(self):
        return all(not p.queue and p.in_reg is None for p in self.ports)

    def table_lines(self):
        return {e.line: i for i, e in enumerate(self.table) if e.valid}

    def tracked(self, line):
        for i, e in enumerate(self.track):
            if e.state != FREE and e.line == line:
                return i
        return None

    def leak_due(self, edges):
        """True when a leak tick falls within the next ``edges`` edges."""
        if self.leak_period == 0:
            return False
        return self.leak_period - 1 - self.leak_count < edges

    def busy(self):
        """True while a report, candidate, command or event is still on its way."""
        return (not self.queues_empty() or self.pipe or self.pending_fifo or self.stage
                or self.cmd_valid or self.inject_valid or self.staging or self.presented
                or self.deferred or self.cand_in_stage is not None)

    # -------------------------------------------------------------------------
    # Register read, as seen in the present cycle
    # -------------------------------------------------------------------------
    def _head_valid(self):
        return bool(self.log) and self.edge >= self.head_from

    def read(self, addr, capture=True):
        """Value and fixed-bit mask of a read performed at the end of this cycle."""
        addr &= 0xFFC
        if addr == REG["ID"]:
            return ID_VALUE, WORD
        if addr == REG["CTRL"]:
            return self.ctrl, WORD
        if addr == REG["THRESHOLD"]:
            return self.threshold, WORD
        if addr == REG["WAY_CAP"]:
            return self.way_cap, WORD
        if addr == REG["LEAK_PERIOD_LO"]:
            return self.leak_period & WORD, WORD
        if addr == REG["LEAK_PERIOD_HI"]:
            return self.leak_period >> 32, WORD
        if addr == REG["TIMEOUT"]:
            return self.timeout, WORD
        if addr == REG["STATUS"]:
            value = (self.fatal | (self.inject_valid << 1) | (self.cmd_busy << 2)
                     | (self.req << 3) | (int(not self.log) << 4))
            return value, WORD
        if addr == REG["IRQ_STATUS"]:
            return self.irq_status, WORD & ~self.irq_free
        if addr == REG["IRQ_ENABLE"]:
            return self.irq_enable, WORD
        if addr == REG["FATAL"]:
            return self.fatal, WORD
        if addr in (REG["TIME_LO"], REG["TIME_HI"]):
            return self._wide(addr, "TIME", self.time, 0)
        if COUNTER_BASE <= addr < COUNTER_BASE + 80:
            index = (addr - COUNTER_BASE) >> 3
            counter = self.ports[index // 5].counters[COUNTER_NAMES[index % 5]]
            return self._wide(addr & ~4, index, counter.value, counter.saturated,
                              high=bool(addr & 4), capture=capture)
        if addr == REG["UNTRACKED"]:
            return self.untracked, WORD
        if addr == REG["STALE_ACKS"]:
            return self.stale_acks, WORD
        if addr == REG["LOST_EVENTS"]:
            return self.lost_events, WORD
        if REG["FIRST_UE0"] <= addr <= REG["FIRST_CE1"]:
            first = self.first[1 if addr < REG["FIRST_CE0"] else 0]
            return first.words()[(addr >> 2) & 1], WORD
        if addr == REG["LOG_STATUS"]:
            return (int(self._head_valid()) << 31) | len(self.log), WORD
        if REG["LOG_HEAD0"] <= addr <= REG["LOG_HEAD4"]:
            if not self._head_valid():
                return 0, WORD
            return self.log[0].words()[(addr - REG["LOG_HEAD0"]) >> 2], WORD
        if addr == REG["INJECT0"]:
            return self.inject0, WORD
        if addr == REG["INJECT1"]:
            return self.inject1, WORD
        if addr == REG["CMD"]:
            return self.cmd, WORD
        if addr == REG["CMD_STATUS"]:
            return (self.cmd_busy | (self.cmd_done << 1) | (self.cmd_result << 4)
                    | (self.cmd_index << 8)), WORD
        if addr == REG["TABLE_INDEX"]:
            return self.table_index, WORD
        if addr == REG["TABLE_DATA"]:
            return self.table_word(self.table_index)
        if addr == REG["TRACK_INDEX"]:
            return self.track_index, WORD
        if addr == REG["TRACK_DATA"]:
            entry = self.track[self.track_index]
            value = (entry.state << 28) | (entry.set << 16) | (entry.way << 12) | entry.count
            return value, WORD
        return 0, WORD

    def table_word(self, index):
        entry = self.table[index]
        owed = int(index in self.owed)
        outstanding = int(self.req and self.req_idx == index)
        value = ((entry.valid << 31) | (owed << 30) | (outstanding << 29) | (entry.unacked << 28)
                 | (entry.set << 16) | (entry.way << 12) | (entry.reason << 8))
        return value, WORD if entry.valid else 0xE000_0000

    def _wide(self, addr, key, value, saturated, high=None, capture=True):
        if high is None:
            high = addr == REG["TIME_HI"]
        high_word = (saturated << 31) | ((value >> 32) & 0xFFFF)
        if not high:
            if capture:
                self.snapshot = (key, high_word)
            return value & WORD, WORD
        if self.snapshot is not None and self.snapshot[0] == key:
            return self.snapshot[1], WORD
        return high_word, WORD

    # -------------------------------------------------------------------------
    # One clock edge
    # -------------------------------------------------------------------------
    def step(self, pins):
        """Take the pins of the present cycle and move to the next cycle."""
        edge = self.edge + 1
        meta, sync = self.warm_sync
        if not pins.por_ni:
            self._power_on()
            self.in_por = True
            self.por_sync = 0
        elif self.in_por:
            released = self.por_sync
            self.por_sync = 1
            if released:
                self.in_por = False
        else:
            warm_q = int(bool(sync and self.warm_armed))
            self._edge(pins, edge, not self.warm_q, not warm_q)
            self.warm_q = warm_q
            self.warm_armed = 1
        # The warm reset's first two stages have no reset and follow rst_ni
        # through the power-on reset as well
        self.warm_sync = [pins.rst_ni, meta]
        self.edge = edge

    def _edge(self, pins, e, warm_now, warm_next):
        # Registers on the warm reset stay cleared at W0 and at W1, the edge
        # that releases them; W0 alone adds the held reports to LOST.
        hold = warm_now or warm_next
        enter = warm_next and not warm_now
        causes = 0
        free_causes = 0
        new_time = (self.time + 1) & ((1 << TIME_W) - 1)

        # UNTRACKED is set one edge after the update that found the report
        # untracked
        if self.untracked_irq_due:
            causes |= IRQ_UNTRACKED
            self.untracked_irq_due = False

        # APB slave
        perform = self.apb_setup and pins.psel and pins.penable and not hold
        setup_next = pins.psel and not self.apb_setup and not self.pready
        access = None
        wr = {}
        if perform:
            access = self._access(pins, e)
            wr = access.effects
        pop = wr.get("pop", 0)
        first_clear = wr.get("first_clear", 0)
        unpark = wr.get("unpark", False)

        owed_before = list(self.owed)
        ctrl = self.ctrl
        cand_offered = self.pending_fifo[0] if self.pending_fifo and self.cand_in_stage is None else None
        offer_edge = self.cand_offer_edge
        cmd_valid, cmd_arrival = self.cmd_valid, self.cmd_arrival
        lookup_mask = self.set_masks.get(self.lookup_q, 0)

        # Pick among the queues and the injection
        valid = [bool(self.ports[0].queue), bool(self.ports[1].queue), bool(self.inject_valid)]
        taken = None
        taken_item = None
        for k in range(1, 4):
            source = (self.rr_last + k) % 3
            if valid[source]:
                taken = source
                break

        # Ingress of both ports
        for index, port in enumerate(self.ports):
            report = port.in_reg
            lost_bit = IRQ_DATA_LOST if index == 0 else IRQ_TAG_LOST
            if report is not None:
                name = "UNCORRECTABLE" if report.uncorrectable else "CORRECTABLE"
                if port.add(name, 1):
                    causes |= IRQ_SATURATED
                if report.uncorrectable:
                    causes |= IRQ_UNCORR
            queue = list(port.queue)
            head_taken = taken == index
            if head_taken:
                taken_item = queue.pop(0)
                if port.add("PROCESSED", 1):
                    causes |= IRQ_SATURATED
                if port.add("MERGED", taken_item.repeat - 1):
                    causes |= IRQ_SATURATED
            if report is not None and not hold:
                newest = port.queue[-1] if port.queue else None
                newest_taken = head_taken and len(port.queue) == 1
                if (newest is not None and not newest_taken
                        and newest.report.line == report.line
                        and newest.report.uncorrectable == report.uncorrectable
                        and newest.repeat < REPEAT_MAX):
                    queue[-1] = Item(newest.report, newest.repeat + 1, index)
                elif len(queue) < QUEUE_DEPTH:
                    queue.append(Item(report, 1, index))
                elif not report.uncorrectable:
                    causes |= lost_bit | self._lose(index, 1)
                else:
                    victims = [k for k, it in enumerate(queue) if not it.report.uncorrectable]
                    if victims:
                        victim = queue.pop(victims[-1])
                        self.displaced.append(victim.repeat)
                        causes |= self._lose(index, victim.repeat)
                        queue.append(Item(report, 1, index))
                    else:
                        causes |= self._lose(index, 1)
                    causes |= lost_bit
            if enter:
                dropped = (1 if report is not None else 0) + sum(it.repeat for it in queue)
                if dropped:
                    causes |= self._lose(index, dropped) | lost_bit
            if hold:
                queue = []
            port.queue = queue

        # First-error registers
        for severity in (1, 0):
            first = self.first[severity]
            if first_clear & (1 if severity else 2):
                first = First()
            offered = [(k, p.in_reg) for k, p in enumerate(self.ports)
                       if p.in_reg is not None and p.in_reg.uncorrectable == severity]
            if offered:
                if first.valid:
                    first = First(1, 1, first.tag_port, first.report)
                else:
                    first = First(1, int(len(offered) > 1), offered[0][0], offered[0][1])
            self.first[severity] = first

        # fatal_o
        raise_fatal = False
        for k, port in enumerate(self.ports):
            enable = CTRL_FATAL_DATA if k == 0 else CTRL_FATAL_TAG
            if port.in_reg is not None and port.in_reg.uncorrectable and self.ctrl & enable:
                raise_fatal = True
        fatal_next = 0 if hold else int((self.fatal and not wr.get("fatal_clear")) or raise_fatal)

        # Tracker: the item taken now, and the one due for its update
        if taken is not None:
            self.rr_last = taken
            if taken == SRC_INJECT:
                word0, word1 = self.inject_sent
                report = Report((word0 >> 31) & 1, (word0 >> 16) & 0x7FF, (word0 >> 12) & 0xF,
                                word0 & 0xFF, word1 & 0x7FF, (word1 >> 16) & 0xFF)
                item = Item(report, 1, (word0 >> 30) & 1, 1)
            else:
                item = taken_item
            self.pipe.append((e + UPDATE_DELAY, item))
        tick = (not hold and not wr.get("leak_restart") and self.leak_period > 0
                and self.leak_count == self.leak_period - 1)
        due = None
        if self.pipe and self.pipe[0][0] == e:
            due = self.pipe.pop(0)[1]
        events = []
        tick_free = self._tick(due) if tick else set()
        if due is not None:
            event, untracked = self._update(due, new_time, tick_free)
            if untracked:
                self.untracked_irq_due = True
            if event is not None:
                events.append(event)

        # Insert stage result
        removed_idx = None
        stage_event = None
        stage = self.stage
        if stage is not None and stage["result"] == e:
            self.stage = None
            stage_event, removed_idx, stage_causes, stage_free = self._result(stage, new_time, hold)
            causes |= stage_causes
            free_causes |= stage_free
            if removed_idx is not None:
                unpark = True
        if unpark:
            for entry in self.track:
                if entry.state == PARKED:
                    entry.state = COUNTING

        # Insert stage take
        if stage is None:
            cand = cand_offered
            if cand is not None and (not cmd_valid or offer_edge <= cmd_arrival):
                self.pending_fifo.pop(0)
                self.cand_in_stage = cand
                self.cand_offer_edge = None
                self.stage = {"kind": "cand", "result": e + INSERT_LATENCY, "entry": cand[0],
                              "reason": cand[1], "line": self.track[cand[0]].line}
            elif cmd_valid:
                self.cmd_valid = 0
                self.cmd_arrival = None
                op = self.cmd & 3
                self.stage = {"kind": "cmd", "result": e + INSERT_LATENCY, "op": op,
                              "line": ((self.cmd >> 16) & 0x7FF, (self.cmd >> 12) & 0xF)}

        # Request machine
        retire_event = None
        stale = pins.ack and not warm_now
        req_next, idx_next, age_next = self.req, self.req_idx, self.req_age
        if self.req:
            acked = pins.ack and pins.ack_tag == self.req_idx
            if acked:
                stale = False
                self._drop_owed(self.req_idx)
                req_next = 0
            elif removed_idx == self.req_idx:
                req_next = 0
            elif self.req_age >= self.timeout:
                self._drop_owed(self.req_idx)
                entry = self.table[self.req_idx]
                entry.unacked = 1
                retire_event = Event(EV_TIMEOUT, new_time, index=self.req_idx,
                                     report=Report(0, entry.set, entry.way))
                causes |= IRQ_TIMEOUT
                req_next = 0
            else:
                age_next = self.req_age + 1
        else:
            still_owed = [k for k in owed_before if k != removed_idx]
            if still_owed:
                req_next, idx_next, age_next = 1, still_owed[0], 1
        if stale:
            self.stale_acks = min(self.stale_acks + 1, SMALL_MAX)
            causes |= IRQ_STALE_ACK
        if hold:
            req_next, age_next = 0, 0
            self.owed = []
        self.req, self.req_idx, self.req_age = req_next, idx_next, age_next
        # The retire unit has one event port, so a withdrawal at a result edge
        # presents its TIMEOUT event a cycle later with a later stamp.
        if self.deferred is not None:
            events.append(self.deferred)
            self.deferred = None
        if stage_event is not None:
            events.append(stage_event)
            if retire_event is not None:
                self.deferred = Event(**{**retire_event.__dict__, "stamp": retire_event.stamp + 1})
        elif retire_event is not None:
            events.append(retire_event)

        # Log: staging queue, write and pop
        staging = list(self.staging)
        written = staging.pop(0) if staging else None
        for event in self.presented:
            if len(staging) < STAGE_DEPTH:
                staging.append(event)
            else:
                self.lost_events = min(self.lost_events + 1, SMALL_MAX)
                causes |= IRQ_LOG_DROP
        was_empty = not self.log
        if pop and self.log:
            self.log.pop(0)
            self.head_from = e + HEAD_DELAY
        if written is not None:
            if len(self.log) + (1 if pop and not was_empty else 0) >= LOG_DEPTH:
                self.lost_events = min(self.lost_events + 1, SMALL_MAX)
                causes |= IRQ_LOG_DROP
            else:
                if not self.log:
                    self.head_from = max(self.head_from, e + HEAD_DELAY)
                self.log.append(written)
                causes |= IRQ_EVENT
        self.staging = staging
        self.presented = events

        # Candidate offered from the next cycle
        if self.pending_fifo and self.cand_in_stage is None and self.cand_offer_edge is None:
            self.cand_offer_edge = e

        # Leak counter
        if hold or wr.get("leak_restart"):
            self.leak_count = 0
        elif tick:
            self.leak_count = 0
        elif self.leak_period > 0:
            self.leak_count += 1

        # Interrupts
        irq_any = (self.irq_status & self.irq_enable & ~self.irq_free) != 0
        irq_maybe = (self.irq_status & self.irq_enable & self.irq_free) != 0
        clear = wr.get("irq_clear", 0)
        self.irq_free = (self.irq_free & ~clear & ~causes) | free_causes
        self.irq_status = (self.irq_status & ~clear) | causes | free_causes
        if hold:
            self.irq, self.irq_known = 0, True
        else:
            self.irq, self.irq_known = int(irq_any), irq_any or not irq_maybe
        self.fatal = fatal_next

        # Lookup
        self.lookup_mask = lookup_mask
        self.lookup_q = pins.lookup_set

        # Register writes, then the warm reset
        if access is not None and not hold:
            self._apply_write(access, e)
        self.time = new_time
        for k, port in enumerate(self.ports):
            valid_pin = pins.data_valid if k == 0 else pins.tag_valid
            enable = CTRL_DATA_EN if k == 0 else CTRL_TAG_EN
            value = pins.data_report if k == 0 else pins.tag_report
            port.in_reg = Report.unpack(value) if (valid_pin and ctrl & enable
                                                    and not hold) else None
        if taken == SRC_INJECT:
            self.inject_valid = 0
        if hold:
            self._warm_clear()
        else:
            self.apb_setup = int(bool(setup_next))
            self.pready = int(bool(perform))
            if access is not None:
                self.prdata, self.prdata_mask, self.pslverr = (access.rdata, access.mask,
                                                               access.err)
                self.accesses.append(access)

    # -------------------------------------------------------------------------
    # Parts of an edge
    # -------------------------------------------------------------------------
    def _lose(self, index, amount):
        self.lost_reports[index] += amount
        return IRQ_SATURATED if self.ports[index].add("LOST", amount) else 0

    def _drop_owed(self, index):
        if index in self.owed:
            self.owed.remove(index)

    def _tick(self, due):
        hit = self.tracked(due.report.line) if due is not None else None
        freed = set()
        for i, entry in enumerate(self.track):
            if entry.state == FREE:
                continue
            entry.count = max(entry.count - 1, 0)
            if entry.count == 0 and entry.state in (COUNTING, PARKED) and i != hit:
                entry.state = FREE
                freed.add(i)
        return freed

    def _update(self, item, stamp, tick_free):
        report = item.report
        uc = report.uncorrectable
        hit = self.tracked(report.line)
        event_args = dict(tag_port=item.tag_port, injected=item.injected, repeat=item.repeat,
                          report=report)
        if hit is not None:
            entry = self.track[hit]
            state = entry.state
            if not uc:
                entry.count = min(COUNT_MAX, entry.count + item.repeat)
            if state == COUNTING:
                self._maybe_pending(hit, uc)
            if uc and state in (COUNTING, PENDING):
                return Event(EV_ERROR, stamp, **event_args), False
            return None, False
        free = [i for i, entry in enumerate(self.track) if entry.state == FREE]
        replaced = 0
        if free:
            index = free[0]
        else:
            counting = [(e.count, i) for i, e in enumerate(self.track) if e.state == COUNTING]
            parked = [(e.count, i) for i, e in enumerate(self.track) if e.state == PARKED]
            if counting:
                index = min(counting)[1]
            elif parked:
                index = min(parked)[1]
            else:
                self.untracked = min(self.untracked + 1, SMALL_MAX)
                if self.last_untracked == report.line:
                    return None, True
                self.last_untracked = report.line
                return Event(EV_ERROR, stamp, untracked=1, **event_args), True
            replaced = 1
        self.track[index] = TrackEntry(COUNTING, report.set, report.way, 0 if uc else item.repeat)
        self._maybe_pending(index, uc)
        return Event(EV_ERROR, stamp, replaced=replaced, **event_args), False

    def _maybe_pending(self, index, uc):
        entry = self.track[index]
        if uc and self.ctrl & CTRL_RETIRE_UE:
            reason = REASON_UNCORR
        elif entry.count >= self.threshold:
            reason = REASON_THRESHOLD
        else:
            return
        entry.state = PENDING
        self.pending_fifo.append((index, reason))

    def _result(self, stage, stamp, hold):
        line = stage["line"]
        lines = self.table_lines()
        causes = 0
        free_causes = 0
        removed = None
        event = None
        result, index = RES_OK, 0
        if stage["kind"] == "cmd" and stage["op"] == OP_REMOVE:
            if line in lines:
                index = removed = lines[line]
                self.table[index] = TableEntry()
                self._drop_owed(index)
                self._refresh_masks()
            else:
                result = RES_NOT_FOUND
        else:
            reason = stage["reason"] if stage["kind"] == "cand" else REASON_SOFTWARE
            ways = sum(1 for s, _ in lines if s == line[0])
            if line in lines:
                result, index = RES_PRESENT, lines[line]
            elif len(lines) >= NUM_RETIRE:
                result = RES_FULL
            elif ways >= self.way_cap:
                result = RES_WAY_CAP
            else:
                index = next(i for i, e in enumerate(self.table) if not e.valid)
                self.table[index] = TableEntry(1, line[0], line[1], reason, 0)
                self._refresh_masks()
                owed = stage["kind"] == "cand" or stage["op"] == OP_INSERT_EVICT
                if owed and not hold:
                    self.owed.append(index)
                event = Event(EV_RETIRE, stamp, reason=reason, index=index,
                              report=Report(0, line[0], line[1]))
            if result in (RES_FULL, RES_WAY_CAP):
                cause = CAUSE_FULL if result == RES_FULL else CAUSE_WAY_CAP
                event = Event(EV_REFUSED, stamp, reason=reason, cause=cause,
                              report=Report(0, line[0], line[1]))
                causes |= IRQ_REFUSED
                index = 0
        if stage["kind"] == "cand":
            entry = self.track[stage["entry"]]
            if result == RES_OK:
                entry.state, entry.count = FREE, 0
            else:
                entry.state = PARKED
            self.cand_in_stage = None
        else:
            if hold:
                free_causes |= IRQ_CMD_DONE
            else:
                causes |= IRQ_CMD_DONE
                self.cmd_busy, self.cmd_done = 0, 1
                self.cmd_result, self.cmd_index = result, index
        return event, removed, causes, free_causes

    def _refresh_masks(self):
        masks = {}
        for entry in self.table:
            if entry.valid:
                masks[entry.set] = masks.get(entry.set, 0) | (1 << entry.way)
        self.set_masks = masks

    def _access(self, pins, e):
        addr = pins.paddr & 0xFFC
        write = pins.pwrite
        data = pins.pwdata & WORD
        access = Access(e, write, addr, data, 0)
        if addr not in MAPPED:
            access.err = 1
            return access
        if not write:
            if addr in WRITE_ONLY:
                access.rdata, access.mask = 0, WORD
            else:
                access.rdata, access.mask = self.read(addr)
            return access
        access.mask = 0
        if pins.pstrb != 0xF or addr in READ_ONLY:
            access.err = 1
            return access
        effects = access.effects
        if addr in (REG["THRESHOLD"], REG["WAY_CAP"]):
            if data & 0xF == 0:
                access.err = 1
            else:
                effects["unpark"] = True
        elif addr == REG["TIMEOUT"] and data == 0:
            access.err = 1
        elif addr == REG["CMD"] and ((data & 3) == 3 or self.cmd_busy):
            access.err = 1
        elif addr == REG["INJECT1"] and self.inject_valid:
            access.err = 1
        elif addr in (REG["LEAK_PERIOD_LO"], REG["LEAK_PERIOD_HI"]):
            effects["leak_restart"] = True
        elif addr == REG["IRQ_STATUS"]:
            effects["irq_clear"] = data & IRQ_ALL
        elif addr == REG["FATAL"]:
            effects["fatal_clear"] = data & 1
        elif addr == REG["FIRST_CLEAR"]:
            effects["first_clear"] = data & 3
        elif addr == REG["LOG_POP"]:
            effects["pop"] = data & 1
        return access

    def _apply_write(self, access, e):
        if not access.write or access.err:
            return
        addr, data = access.addr, access.wdata
        if addr == REG["CTRL"]:
            self.ctrl = data & CTRL_BITS
        elif addr == REG["THRESHOLD"]:
            self.threshold = data & 0xF
        elif addr == REG["WAY_CAP"]:
            self.way_cap = data & 0xF
        elif addr == REG["LEAK_PERIOD_LO"]:
            self.leak_period = (self.leak_period & ~WORD) | data
        elif addr == REG["LEAK_PERIOD_HI"]:
            self.leak_period = (self.leak_period & WORD) | ((data & 0xFFFF) << 32)
        elif addr == REG["TIMEOUT"]:
            self.timeout = data
        elif addr == REG["IRQ_ENABLE"]:
            self.irq_enable = data & IRQ_ALL
        elif addr == REG["INJECT0"]:
            self.inject0 = data & INJECT0_BITS
        elif addr == REG["INJECT1"]:
            self.inject1 = data & INJECT1_BITS
            self.inject_sent = (self.inject0, self.inject1)
            self.inject_valid = 1
        elif addr == REG["CMD"]:
            self.cmd = data & CMD_BITS
            self.cmd_valid = 1
            self.cmd_arrival = e
            self.cmd_busy, self.cmd_done = 1, 0
        elif addr == REG["TABLE_INDEX"]:
            self.table_index = data & 0x3F
        elif addr == REG["TRACK_INDEX"]:
            self.track_index = data & 0x1F



# =============================================================================
# Self-checks on hand-worked cases
# =============================================================================
class _Bench:
    """Pins of a model alone, with a blocking APB master."""

    def __init__(self, counter_w=48):
        self.model = ErrlogModel(counter_w)
        self.pins = Pins(por_ni=0)
        self.step()
        self.pins.por_ni = 1
        self.step(2)
        self.release = self.model.edge
        self.step(2)

    def step(self, count=1, **once):
        for _ in range(count):
            pins = Pins(**{**self.pins.__dict__, **once})
            self.model.step(pins)
            once = {}

    def transfer(self, write, name, data=0, strb=0xF):
        addr = REG[name] if isinstance(name, str) else name
        self.pins.__dict__.update(psel=1, penable=0, pwrite=write, paddr=addr, pwdata=data,
                                  pstrb=strb)
        self.step()
        self.pins.penable = 1
        while True:
            self.step()
            if self.model.pready:
                break
        self.pins.psel = self.pins.penable = 0
        result = (self.model.prdata, self.model.pslverr)
        self.step()
        return result

    def write(self, name, data, strb=0xF):
        return self.transfer(1, name, data, strb)[1]

    def read(self, name):
        return self.transfer(0, name)[0]

    def report(self, port, report, **once):
        key = "data" if port == 0 else "tag"
        self.step(**{f"{key}_valid": 1, f"{key}_report": report.pack()}, **once)


def _expect(condition, text):
    if not condition:
        raise AssertionError(text)


def self_check():
    # Report to tracker update and to request, threshold 1
    bench = _Bench()
    model = bench.model
    _expect(model.time == 2 and model.edge == bench.release + 2 and not model.warm_active,
            "time base and ports two edges after the release")
    bench.write("THRESHOLD", 1)
    bench.step(4)
    start = model.edge
    bench.report(0, Report(0, 5, 3, 7, 100, 9))
    updated = requested = None
    for _ in range(20):
        if updated is None and model.tracked((5, 3)) is not None:
            updated = model.edge - start
        if requested is None and model.req:
            requested = model.edge - start
        bench.step()
    _expect(updated == 6, f"update at edge {updated}")
    _expect(requested == 11, f"request in cycle {requested}")
    _expect(model.outputs().retire_tag == 0 and model.outputs().retire_set == 5, "request line")

    # Event stamp against the time base, head shown from the third edge after its write
    _expect(model.log[0].stamp - (start - bench.release) == 6, "error event stamp")
    _expect(model.log[1].kind == EV_RETIRE and model.log[1].stamp - (start - bench.release) == 10,
            "retire event stamp")

    # Lookup two cycles after the set, the mask as the table one cycle earlier
    bench.pins.lookup_set = 7
    bench.step()
    bench.pins.lookup_set = 5
    bench.step()
    _expect(model.lookup_mask == 0, "mask of set 7")
    bench.step()
    _expect(model.lookup_mask == 1 << 3, "mask of set 5")

    # Acknowledge with a wrong tag, then the right one
    bench.step(ack=1, ack_tag=9)
    _expect(model.stale_acks == 1 and model.req, "stale acknowledge")
    bench.step(ack=1, ack_tag=0)
    _expect(not model.req and not model.owed, "acknowledge taken")

    # APB read value and timing, errors
    _expect(bench.read("ID") == ID_VALUE, "ID")
    _expect(bench.write("THRESHOLD", 0) == 1 and bench.read("THRESHOLD") == 1, "threshold 0")
    _expect(bench.write("CTRL", 0x3F, strb=0x7) == 1, "strobe error")
    _expect(bench.transfer(0, 0x02C)[1] == 1, "unmapped address")

    # Both ports at full rate on distinct lines: queues fill, conservation holds
    bench = _Bench()
    model = bench.model
    for k in range(200):
        bench.step(data_valid=1, data_report=Report(0, k, 0).pack(),
                   tag_valid=1, tag_report=Report(k % 3 == 0, 1024 + k, 1).pack())
    bench.step(40)
    for port in (0, 1):
        c = model.ports[port].counters
        seen = c["CORRECTABLE"].value + c["UNCORRECTABLE"].value
        kept = c["MERGED"].value + c["PROCESSED"].value + c["LOST"].value
        _expect(seen == 200 and kept == seen, f"conservation of port {port}")
        _expect(c["LOST"].value > 0, f"losses at port {port}")
    _expect(model.first[1].valid and model.first[1].tag_port == 1, "first uncorrectable")

    # One hot line on both ports: the waiting port merges
    bench = _Bench()
    model = bench.model
    for _ in range(30):
        bench.step(data_valid=1, data_report=Report(0, 9, 9).pack(),
                   tag_valid=1, tag_report=Report(0, 9, 9).pack())
    bench.step(20)
    merged = model.counter(0, "MERGED") + model.counter(1, "MERGED")
    _expect(merged > 0 and model.counter(0, "LOST") == 0, "merges without loss")

    # Leak tick and a report at one edge: the entry of count 1 is kept
    for offset, count, events in ((0, 1, 1), (1, 1, 2)):
        bench = _Bench()
        model = bench.model
        bench.write("THRESHOLD", 15)
        bench.report(0, Report(0, 1, 1))
        bench.step(10)
        bench.write("LEAK_PERIOD_LO", 16)
        perform = model.edge - 1
        while model.edge < perform + 16 - 6 + offset:
            bench.step()
        bench.report(0, Report(0, 1, 1))
        bench.step(12)
        _expect(model.track[0].state == COUNTING and model.track[0].count == count
                and len(model.log) == events, f"tick and report {offset} edges apart")

    # Timeout of a request, then an acknowledge in the next cycle is stale
    bench = _Bench()
    model = bench.model
    bench.write("TIMEOUT", 5)
    bench.write("CMD", (3 << 16) | (2 << 12) | OP_INSERT_EVICT)
    while not model.req:
        bench.step()
    rise = model.edge
    while model.req:
        bench.step()
    _expect(model.edge - rise == 5, "request high for TIMEOUT cycles")
    bench.step(ack=1, ack_tag=0)
    _expect(model.stale_acks == 1 and model.table[0].unacked, "late acknowledge stale")
    bench.step(6)
    _expect([e.kind for e in model.log] == [EV_RETIRE, EV_TIMEOUT], "retire and timeout events")

    # Warm reset low for two cycles: W0 and W1 at the third edge after each
    # change of rst_ni, and a report in the input register in cycle W0 - 1
    bench = _Bench()
    model = bench.model
    fall = model.edge
    bench.step(rst_ni=0)
    bench.report(0, Report(0, 3, 3), rst_ni=0)
    edges = []
    for _ in range(6):
        active = model.warm_active
        bench.step()
        if model.warm_active != active:
            edges.append(model.edge)
    _expect(edges == [fall + 3, fall + 5], f"warm reset edges {edges}, rst_ni low in cycle {fall}")
    _expect(model.counter(0, "CORRECTABLE") == 1 and model.counter(0, "LOST") == 1,
            "report before the warm reset counted and lost")
    # A report in the cycle before a CTRL write's performing edge sees the old enable
    for ctrl, counted in ((0x26, 1), (0x27, 0)):
        bench = _Bench()
        model = bench.model
        if not counted:
            bench.write("CTRL", 0x26)
        bench.pins.__dict__.update(psel=1, penable=0, pwrite=1, paddr=REG["CTRL"], pwdata=ctrl)
        bench.step()
        bench.pins.penable = 1
        bench.report(0, Report(0, 4, 4))
        bench.pins.psel = bench.pins.penable = 0
        bench.step(4)
        _expect(model.ctrl == ctrl and model.counter(0, "CORRECTABLE") == counted,
                f"report before the CTRL write of {ctrl:#x}")
    print("errlog model self-checks passed")


if __name__ == "__main__":
    if sys.argv[1:] == ["check"]:
        self_check()
    else:
        print("usage: errlog_model.py check")
        sys.exit(2)

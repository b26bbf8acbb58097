# =============================================================================
# test_el_retire_unit.py
# Per-cycle tests of the error logger's retire unit
# =============================================================================
"""Expected values follow the error logger interface specification, sections
3.2, 6, 8.5 and 9, and the retire unit's links in the error logger design,
section 2.3. Cycle ``n`` is the cycle that edge ``n`` starts. Inputs are
driven in the middle of a cycle and every output is compared in the same
cycle, after the inputs have settled."""

import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
CAND_INSERTED, CAND_DUPLICATE, CAND_REFUSED = 0, 1, 2
OP_INSERT, OP_INSERT_EVICT, OP_REMOVE = 0, 1, 2
RES_OK, RES_PRESENT, RES_FULL, RES_WAY_CAP, RES_NOT_FOUND = 0, 1, 2, 3, 4
EV_RETIRE, EV_REFUSED, EV_TIMEOUT = 1, 2, 3
CAUSE_NONE, CAUSE_FULL, CAUSE_WAY_CAP = 0, 1, 2
REASON_THRESHOLD, REASON_UNCORR, REASON_SOFTWARE = 0, 1, 2

SMALL_MAX = (1 << 32) - 1
INSERT_LATENCY = 3


@dataclass
class Entry:
    set: int
    way: int
    reason: int
    unacked: int = 0


@dataclass
class Stage:
    cand: bool
    op: int
    set: int
    way: int
    reason: int
    result_edge: int


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
class RetireModel:
    """The retire unit as the specification describes it, one edge at a time."""

    def __init__(self, entries):
        self.entries = entries
        self.table = [None] * entries
        self.stage = None
        self.cmd_arrival = None
        self.cand_arrival = None
        self.stale_count = 0
        self.event = None
        self.held = None
        self.lookup_set = 0
        self.lookup_mask = 0
        self.clear_warm()
        self.seen = {}

    def clear_warm(self):
        self.owed = []
        self.req = 0
        self.tag = 0
        self.req_set = 0
        self.req_way = 0
        self.elapsed = 0

    def note(self, name):
        self.seen[name] = self.seen.get(name, 0) + 1

    def find(self, set_, way):
        for index, entry in enumerate(self.table):
            if entry is not None and (entry.set, entry.way) == (set_, way):
                return index
        return None

    def mask_of(self, set_):
        mask = 0
        for entry in self.table:
            if entry is not None and entry.set == set_:
                mask |= 1 << entry.way
        return mask

    def decide(self, stage, way_cap):
        """Result of the command in its decide cycle, section 6.1."""
        out = {"cand_result": CAND_INSERTED, "cmd_result": RES_OK, "index": 0,
               "write": None, "clear": None, "event": None, "refused": 0}
        found = self.find(stage.set, stage.way)
        if stage.op == OP_REMOVE:
            if found is None:
                out["cmd_result"] = RES_NOT_FOUND
            else:
                out["index"] = out["clear"] = found
            return out
        ways = sum(1 for e in self.table if e is not None and e.set == stage.set)
        free = [i for i, e in enumerate(self.table) if e is None]
        if found is not None:
            out.update(cand_result=CAND_DUPLICATE, cmd_result=RES_PRESENT, index=found)
        elif not free:
            out.update(cand_result=CAND_REFUSED, cmd_result=RES_FULL, refused=1)
            out["event"] = (EV_REFUSED, stage.reason, CAUSE_FULL, 0, stage.set, stage.way)
        elif ways >= way_cap:
            out.update(cand_result=CAND_REFUSED, cmd_result=RES_WAY_CAP, refused=1)
            out["event"] = (EV_REFUSED, stage.reason, CAUSE_WAY_CAP, 0, stage.set, stage.way)
        else:
            out["index"] = out["write"] = free[0]
            out["event"] = (EV_RETIRE, stage.reason, CAUSE_NONE, free[0], stage.set, stage.way)
        return out

    def cycle(self, n, pins, warm, warm_next):
        """Outputs of cycle n, and the update at edge n + 1."""
        if pins["cmd_valid"] and self.cmd_arrival is None:
            self.cmd_arrival = n
        if not pins["cmd_valid"]:
            self.cmd_arrival = None
        if pins["cand_valid"] and self.cand_arrival is None:
            self.cand_arrival = n

        exp = {}
        idle = self.stage is None
        cmd_older = (pins["cmd_valid"] and pins["cand_valid"]
                     and self.cmd_arrival < self.cand_arrival)
        cand_take = idle and pins["cand_valid"] and not cmd_older
        cmd_take = idle and pins["cmd_valid"] and not cand_take
        if pins["cand_valid"]:
            exp["cand_ready"] = int(idle and not cmd_older)
        exp["cmd_take"] = int(cmd_take)

        # Decide cycle
        result = None
        decide = self.stage is not None and self.stage.result_edge == n + 1
        if decide:
            result = self.decide(self.stage, pins["way_cap"])
        exp["cand_done"] = int(decide and self.stage.cand)
        exp["cmd_done"] = int(decide and not self.stage.cand)
        exp["unpark"] = int(decide and result["clear"] is not None)
        exp["refused"] = int(decide and result["refused"])
        if decide and self.stage.cand:
            exp["cand_result"] = result["cand_result"]
        if decide and not self.stage.cand:
            exp["cmd_result"] = result["cmd_result"]
            exp["cmd_index"] = result["index"]

        # Request machine
        ack_taken = self.req and pins["ack"] and pins["ack_tag"] == self.tag
        withdraw = self.req and decide and result["clear"] == self.tag
        expire = (self.req and not ack_taken and not withdraw
                  and self.elapsed >= pins["timeout"])
        stale = warm and pins["ack"] and not ack_taken
        exp["req"] = self.req
        if self.req:
            exp.update(req_set=self.req_set, req_way=self.req_way, req_tag=self.tag)
        exp["timeout"] = int(expire)
        exp["stale_ack"] = int(stale)
        exp["stale_count"] = self.stale_count
        exp["lookup_mask"] = self.lookup_mask
        exp["event_valid"] = int(self.event is not None)
        if self.event is not None:
            exp["event"] = self.event

        # Window
        index = pins["table_index"]
        entry = self.table[index] if index < self.entries else None
        exp["window"] = (None if entry is None else
                         (entry.set, entry.way, entry.reason, entry.unacked))
        exp["window_owed"] = int(index in self.owed)
        exp["window_outstanding"] = int(self.req and self.tag == index)

        # Edge n + 1
        hold = not warm or not warm_next
        mask_next = self.mask_of(self.lookup_set)
        insert_event = None
        if decide:
            if result["clear"] is not None:
                self.table[result["clear"]] = None
                if result["clear"] in self.owed:
                    self.owed.remove(result["clear"])
                self.note("remove")
            if result["write"] is not None:
                stage = self.stage
                self.table[result["write"]] = Entry(stage.set, stage.way, stage.reason)
                if stage.cand or stage.op == OP_INSERT_EVICT:
                    self.owed.append(result["write"])
            insert_event = result["event"]
            self.note(("cand" if self.stage.cand else "cmd", result["cmd_result"]))
            self.stage = None

        timeout_event = None
        if self.req:
            if ack_taken:
                if self.tag in self.owed:
                    self.owed.remove(self.tag)
                self.req = 0
                self.note("ack")
                if self.elapsed == pins["timeout"]:
                    self.note("ack in last cycle")
            elif withdraw:
                self.req = 0
                self.note("withdraw")
            elif expire:
                self.owed.remove(self.tag)
                self.table[self.tag].unacked = 1
                timeout_event = (EV_TIMEOUT, 0, CAUSE_NONE, self.tag, self.req_set, self.req_way)
                self.req = 0
                self.note("timeout")
            else:
                self.elapsed += 1
        else:
            # The request rises for the oldest entry still owed after a
            # remove at this edge; a line written at this edge waits a cycle
            waiting = [i for i in self.owed
                       if not (decide and i == result["write"])]
            if waiting:
                head = waiting[0]
                self.req, self.tag, self.elapsed = 1, head, 1
                self.req_set, self.req_way = self.table[head].set, self.table[head].way

        if stale:
            self.stale_count = min(self.stale_count + 1, SMALL_MAX)
            self.note("stale")

        if insert_event is not None:
            self.event = insert_event
            self.held = timeout_event
            if timeout_event is not None:
                self.note("held event")
        elif timeout_event is not None:
            self.event = timeout_event
        elif self.held is not None:
            self.event, self.held = self.held, None
        else:
            self.event = None

        if hold:
            self.clear_warm()

        self.lookup_mask = mask_next
        self.lookup_set = pins["lookup_set"]

        if cand_take:
            self.stage = Stage(True, OP_INSERT_EVICT, pins["cand_set"], pins["cand_way"],
                               pins["cand_reason"], n + 1 + INSERT_LATENCY)
            self.cand_arrival = None
        elif cmd_take:
            self.stage = Stage(False, pins["cmd_op"], pins["cmd_set"], pins["cmd_way"],
                               REASON_SOFTWARE, n + 1 + INSERT_LATENCY)
            self.cmd_arrival = None
        return exp


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
def read_outputs(dut):
    got = {
        "cand_ready": int(dut.cand_ready_o.value),
        "cmd_take": int(dut.cmd_take_o.value),
        "cand_done": int(dut.cand_done_o.value),
        "cmd_done": int(dut.cmd_done_o.value),
        "unpark": int(dut.unpark_o.value),
        "refused": int(dut.refused_o.value),
        "cand_result": int(dut.cand_result_o.value),
        "cmd_result": int(dut.cmd_result_o.value),
        "cmd_index": int(dut.cmd_index_o.value),
        "req": int(dut.retire_req_o.value),
        "req_set": int(dut.retire_set_o.value),
        "req_way": int(dut.retire_way_o.value),
        "req_tag": int(dut.retire_tag_o.value),
        "timeout": int(dut.timeout_o.value),
        "stale_ack": int(dut.stale_ack_o.value),
        "stale_count": int(dut.stale_count_o.value),
        "lookup_mask": int(dut.lookup_mask_o.value),
        "event_valid": int(dut.event_valid_o.value),
        "window_owed": int(dut.table_owed_o.value),
        "window_outstanding": int(dut.table_outstanding_o.value),
    }
    if int(dut.event_valid_o.value):
        assert int(dut.event_other_o.value) == 0, "event carries report fields"
        got["event"] = (int(dut.event_kind_o.value), int(dut.event_reason_o.value),
                        int(dut.event_cause_o.value), int(dut.event_index_o.value),
                        int(dut.event_set_o.value), int(dut.event_way_o.value))
    if int(dut.table_valid_o.value):
        got["window"] = (int(dut.table_set_o.value), int(dut.table_way_o.value),
                         int(dut.table_reason_o.value), int(dut.table_unacked_o.value))
    else:
        assert int(dut.table_set_o.value) == 0 and int(dut.table_unacked_o.value) == 0, \
            "invalid entry not clear"
        got["window"] = None
    return got


def drive(dut, pins, warm):
    dut.warm_ni.value = int(warm)
    dut.way_cap_i.value = pins["way_cap"]
    dut.timeout_i.value = pins["timeout"]
    dut.cand_valid_i.value = int(pins["cand_valid"])
    dut.cand_set_i.value = pins["cand_set"]
    dut.cand_way_i.value = pins["cand_way"]
    dut.cand_reason_i.value = pins["cand_reason"]
    dut.cmd_valid_i.value = int(pins["cmd_valid"])
    dut.cmd_op_i.value = pins["cmd_op"]
    dut.cmd_set_i.value = pins["cmd_set"]
    dut.cmd_way_i.value = pins["cmd_way"]
    dut.retire_ack_i.value = int(pins["ack"])
    dut.retire_ack_tag_i.value = pins["ack_tag"]
    dut.lookup_set_i.value = pins["lookup_set"]
    dut.table_index_i.value = pins["table_index"]


class Bench:
    """Tracker, register file and slice around the unit, with the model."""

    def __init__(self, dut, rng, sets, cap_range, timeout_range,
                 ack_delays=(0, 1, 2, 3, 4, 6, 50)):
        self.dut = dut
        self.rng = rng
        self.entries = int(dut.entries_o.value)
        self.model = RetireModel(self.entries)
        self.sets = sets
        self.cap_range = cap_range
        self.timeout_range = timeout_range
        self.ack_delays = ack_delays
        self.n = 0
        self.warm_plan = []
        self.pins = {
            "way_cap": 2, "timeout": 4, "cand_valid": 0, "cand_set": 0, "cand_way": 0,
            "cand_reason": 0, "cmd_valid": 0, "cmd_op": 0, "cmd_set": 0, "cmd_way": 0,
            "ack": 0, "ack_tag": 0, "lookup_set": 0, "table_index": 0,
        }
        self.cand_wait = 0
        self.cand_busy = False
        self.cmd_wait = 0
        self.cmd_busy = False
        self.ack_delay = None
        self.warm = True
        self.trace = ()

    def line(self):
        return self.rng.choice(self.sets), self.rng.randrange(16)

    def plan(self, got, warm_next):
        """Inputs of the next cycle, from this cycle's outputs."""
        rng, pins = self.rng, self.pins
        if pins["cand_valid"] and got["cand_ready"]:
            pins["cand_valid"] = 0
            self.cand_busy = True
        if got["cand_done"]:
            self.cand_busy = False
            self.cand_wait = rng.choice([0, 0, 1, 3, 8])
        if not pins["cand_valid"] and not self.cand_busy:
            if self.cand_wait:
                self.cand_wait -= 1
            elif rng.random() < 0.5:
                pins["cand_valid"] = 1
                pins["cand_set"], pins["cand_way"] = self.line()
                pins["cand_reason"] = rng.choice([REASON_THRESHOLD, REASON_UNCORR])

        if pins["cmd_valid"] and got["cmd_take"]:
            pins["cmd_valid"] = 0
            self.cmd_busy = True
        if got["cmd_done"]:
            self.cmd_busy = False
            self.cmd_wait = rng.choice([0, 1, 2, 5])
        if not warm_next:
            # The register file drops a command not yet taken
            pins["cmd_valid"] = 0
        elif not pins["cmd_valid"] and not self.cmd_busy:
            if self.cmd_wait:
                self.cmd_wait -= 1
            elif rng.random() < 0.3:
                pins["cmd_valid"] = 1
                pins["cmd_op"] = rng.choice([OP_INSERT, OP_INSERT_EVICT, OP_REMOVE, OP_REMOVE])
                if pins["cmd_op"] == OP_REMOVE and rng.random() < 0.8:
                    held = [e for e in self.model.table if e is not None]
                    if held:
                        entry = rng.choice(held)
                        pins["cmd_set"], pins["cmd_way"] = entry.set, entry.way
                    else:
                        pins["cmd_set"], pins["cmd_way"] = self.line()
                else:
                    pins["cmd_set"], pins["cmd_way"] = self.line()

        # Slice: acknowledges after a random delay, some with a wrong tag,
        # some never, and some with no request
        pins["ack"] = 0
        if got["req"]:
            if self.ack_delay is None:
                self.ack_delay = rng.choice(self.ack_delays)
            if self.ack_delay == 0:
                pins["ack"] = 1
                pins["ack_tag"] = got["req_tag"] if rng.random() < 0.85 else rng.randrange(64)
                self.ack_delay = None
            else:
                self.ack_delay -= 1
        else:
            self.ack_delay = None
            if rng.random() < 0.03:
                pins["ack"] = 1
                pins["ack_tag"] = rng.randrange(64)

        if rng.random() < 0.02:
            pins["way_cap"] = rng.randint(*self.cap_range)
        if rng.random() < 0.02:
            pins["timeout"] = rng.randint(*self.timeout_range)
        pins["lookup_set"] = rng.choice(self.sets + [rng.randrange(2048)])
        pins["table_index"] = rng.randrange(max(self.entries, 8))

    def next_warm(self):
        if self.warm_plan:
            return self.warm_plan.pop(0)
        if self.rng.random() < 0.002:
            self.warm_plan = [False] * self.rng.randint(1, 4)
            self.model.note("warm reset")
            return True
        return True

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            drive(self.dut, self.pins, self.warm)
            await Timer(100, "ps")
            got = read_outputs(dut)
            if self.trace:
                dut._log.info("cycle %d: %s", self.n, {k: got[k] for k in self.trace})
            warm_next = self.next_warm()
            exp = self.model.cycle(self.n, dict(self.pins), self.warm, warm_next)
            for name, value in exp.items():
                assert got[name] == value, \
                    f"cycle {self.n}: {name} is {got[name]}, expected {value}"
            self.plan(got, warm_next)
            self.warm = warm_next
            self.n += 1
            await FallingEdge(dut.clk_i)
        return self.model.seen


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2, "ns").start())
    dut.por_ni.value = 0
    dut.warm_ni.value = 0
    drive(dut, {k: 0 for k in ("way_cap", "timeout", "cand_valid", "cand_set", "cand_way",
                               "cand_reason", "cmd_valid", "cmd_op", "cmd_set", "cmd_way",
                               "ack", "ack_tag", "lookup_set", "table_index")}, False)
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    assert int(dut.lookup_mask_o.value) == 0 and int(dut.retire_req_o.value) == 0
    dut.por_ni.value = 1
    dut.warm_ni.value = 1


def summary(dut, seen):
    for key in sorted(seen, key=str):
        dut._log.info("%s: %d", key, seen[key])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def crowded_sets(dut):
    """Few sets, so duplicates, way caps, a full table and removes are common."""
    await start(dut)
    bench = Bench(dut, random.Random(cocotb.RANDOM_SEED), [3, 5, 1000], (1, 6), (1, 8))
    seen = await bench.run(6000)
    summary(dut, seen)
    for key in ["timeout", "ack", "withdraw", "stale", ("cand", RES_WAY_CAP),
                ("cmd", RES_PRESENT), ("cmd", RES_NOT_FOUND), "remove"]:
        assert seen.get(key, 0) > 0, f"{key} never happened"
    if bench.entries <= 8:
        assert seen.get(("cand", RES_FULL), 0) > 0, "table never full"


@cocotb.test()
async def long_requests(dut):
    """Long timeouts and slow acknowledges, with warm resets among them."""
    await start(dut)
    bench = Bench(dut, random.Random(cocotb.RANDOM_SEED + 1), list(range(40)), (2, 15),
                  (20, 60))
    seen = await bench.run(6000)
    summary(dut, seen)
    for key in ["ack", "timeout", "warm reset"]:
        assert seen.get(key, 0) > 0, f"{key} never happened"


@cocotb.test()
async def events_meet(dut):
    """Short timeouts and late acknowledges, so withdrawals fall on result edges."""
    await start(dut)
    bench = Bench(dut, random.Random(cocotb.RANDOM_SEED + 2), list(range(20)), (3, 8), (1, 5),
                  ack_delays=(2, 50, 50))
    seen = await bench.run(5000)
    summary(dut, seen)
    assert seen.get("held event", 0) > 0, "no timeout met a result edge"


class ScriptBench(Bench):
    """Inputs from a script of changes by cycle; a taken command is dropped."""

    def __init__(self, dut, script):
        super().__init__(dut, random.Random(0), [0], (1, 1), (1, 1))
        self.script = script
        self.pins.update(way_cap=15, timeout=1000)
        self.pins.update(script.get(0, {}))

    def plan(self, got, warm_next):
        if self.pins["cmd_valid"] and got["cmd_take"]:
            self.pins["cmd_valid"] = 0
        self.pins["ack"] = 0
        self.pins.update(self.script.get(self.n + 1, {}))


def insert_evict(set_, way):
    return {"cmd_valid": 1, "cmd_op": OP_INSERT_EVICT, "cmd_set": set_, "cmd_way": way}


@cocotb.test()
async def head_removed_at_rise(dut):
    """The oldest owed entry is removed at the edge at which the request rises."""
    await start(dut)
    script = {
        0: insert_evict(1, 0),
        5: insert_evict(1, 1),
        10: insert_evict(1, 2),
        15: {"cmd_valid": 1, "cmd_op": OP_REMOVE, "cmd_set": 1, "cmd_way": 1},
        17: {"ack": 1, "ack_tag": 0},
    }
    bench = ScriptBench(dut, script)
    await bench.run(30)
    assert int(dut.retire_req_o.value) == 1 and int(dut.retire_tag_o.value) == 2

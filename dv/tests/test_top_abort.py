# =============================================================================
# test_top_abort.py
# Random abort placements on the slice against the run model
# =============================================================================

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model import repair_model as rm
from model.collect_model import STATUS_NAMES
from model.march_model import (
    AF_INSTEAD, FAULT_DECODER, FAULT_STUCK0, FAULT_STUCK1, Element, Fault, data_bit, geometry,
    session_ops)
from model.run_model import (
    CUT, HELD, IRREPARABLE, MAYBE, NORMAL, RETEST_AFTER, RunModel, bank_outcome,
    minimum_covers)
from slice_env import SliceEnv

DATA_GROUPS = 16
TAG_GROUP = 16
FAULT_ENTRIES = 8
RUN_TIMEOUT = 200_000


# -----------------------------------------------------------------------------
# Cases: the name of each case is also its seed
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Case:
    name: str
    placement: str
    detail: int = 0
    repair: bool = False
    tag: bool = False


CASES = [
    # ABORT a given number of cycles after the RUN access phase
    Case("before_first_op_osprey", "before_first", 2),
    Case("before_first_op_marten", "before_first", 3, repair=True),
    # Last operation issued inside an element
    Case("inside_element_heron", "inside"),
    Case("inside_element_otter", "inside"),
    Case("inside_element_lynx", "inside", repair=True),
    Case("inside_element_wren", "inside"),
    Case("inside_element_tag_puffin", "inside", tag=True),
    # Last operation issued relative to the first operation of the next element
    Case("element_last_op_ibis", "element", 0),
    Case("element_first_op_crane", "element", 1),
    Case("element_op_before_last_stork", "element", -1),
    # Last operation issued relative to the first operation of the next background
    Case("background_last_op_finch", "background", 0),
    Case("background_first_op_swift", "background", 1),
    # Last operation issued relative to the second group's first operation
    Case("session_before_last_op_egret", "session", -1),
    Case("session_held_plover", "session", 0),
    Case("session_first_op_tern", "session", 1),
    Case("session_third_op_gannet", "session", 3),
    # ABORT after the run's last operation: cycles after it, or L-1 and L/2
    Case("marker_return_first_petrel", "marker", 0, repair=True),
    Case("marker_return_middle_shrike", "marker", -2),
    Case("marker_return_last_avocet", "marker", -1, repair=True),
    # Operations of the retest issued before the abort, which never stops a retest
    Case("retest_early_kingfisher", "retest", 9, repair=True),
    Case("retest_late_dipper", "retest", 1500, repair=True),
    # Cycles after the first group's markers are back, the second group running
    Case("analysis_early_curlew", "analysis", 1),
    Case("analysis_late_godwit", "analysis", 23),
    # With repair: the first group's spares and its retest after the abort from three
    # cycles between its markers' return and the ABORT on, none at two
    Case("analysis_no_spares_grebe", "analysis", 2, repair=True),
    Case("analysis_spares_rail", "analysis", 3, repair=True),
    Case("analysis_merged_bittern", "analysis", 600, repair=True),
]

TWO_GROUPS = ("session", "analysis")


# -----------------------------------------------------------------------------
# State carried from case to case
# -----------------------------------------------------------------------------
class Carried:
    """Image, CYCLES and STATUS.GROUP as the model leaves them after each case."""

    image = None
    cycles = 0
    group = None
    dirty = True


def name(code):
    return STATUS_NAMES.get(code, str(code))


def hex_or_x(value):
    return "X" if value is None else f"0x{value:08x}"


# -----------------------------------------------------------------------------
# Exact-cycle APB writes
# -----------------------------------------------------------------------------
async def timed_access(env, write, offset, data=0):
    """APB transfer whose setup phase is the present cycle.

    Returns (access cycle, PSLVERR, read data, irq_o). The access cycle is
    the first cycle of the access phase, in which the access is performed
    whether or not the slave adds a wait state, and irq_o is sampled in that
    cycle so that it matches the register values read. The bus host adds its
    own phase alignment, so the transfer is driven on the pins here. Call at
    a falling edge with the host idle.
    """
    dut = env.dut
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = write
    dut.apb_paddr.value = offset
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    access = env.mon.cycle
    irq = dut.irq_o.value
    irq = int(irq) if irq.is_resolvable else -1
    while True:
        await Timer(1, unit="ps")
        if str(dut.apb_pready.value) == "1":
            break
        await FallingEdge(dut.clk_i)
    err = dut.apb_pslverr.value
    err = int(err) if err.is_resolvable else -1
    rdata = dut.apb_prdata.value
    rdata = rdata.to_unsigned() if rdata.is_resolvable else None
    await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return access, err, rdata, irq


async def timed_write(env, offset, data):
    """APB write driven on the pins; returns (access cycle, PSLVERR)."""
    access, err, _, _ = await timed_access(env, 1, offset, data)
    return access, err


async def write_at(env, cycle, offset, data):
    """APB write with its access phase in ``cycle``; returns (access cycle, PSLVERR)."""
    dut = env.dut
    setup = cycle - 1
    ahead = setup - env.mon.cycle - 3
    if ahead > 0:
        await ClockCycles(dut.clk_i, ahead)
    while env.mon.cycle < setup:
        await FallingEdge(dut.clk_i)
    assert env.mon.cycle == setup, f"setup cycle {setup} already past (now {env.mon.cycle})"
    return await timed_write(env, offset, data)


async def next_op(env, since, timeout=RUN_TIMEOUT):
    """Cycle of the first operation at or after ``since``, seen within a cycle."""
    index = 0
    for _ in range(timeout):
        reqs = env.mon.reqs
        for req in reqs[index:]:
            if req.cycle >= since and req.valid:
                return req.cycle
        index = len(reqs)
        await ClockCycles(env.dut.clk_i, 1)
    raise AssertionError(f"no operation within {timeout} cycles of cycle {since}")


# -----------------------------------------------------------------------------
# Programs and faults
# -----------------------------------------------------------------------------
def random_program(rng, ops_per_word):
    """A write element then read elements, ``ops_per_word`` operations a word."""
    polarity = rng.randrange(2)

    def element(ops):
        return Element(rng.randrange(2), rng.choice([0, 1, 1, 2, 3]), ops)

    program = [element([(1, polarity)])]
    if ops_per_word == 2:
        program.append(element([(0, polarity)]))
    elif ops_per_word == 3:
        program.append(element([(0, polarity), (1, 1 - polarity)]))
    else:
        program.append(element([(0, polarity), (1, 1 - polarity)]))
        program.append(element([(0, 1 - polarity)]))
    return program


def stuck(row, io, mux, value):
    return Fault(FAULT_STUCK1 if value else FAULT_STUCK0, row, 4 * io + mux)


def first_read(program):
    """Inverse bit of the program's first read."""
    for element in program:
        for write, inverse in element.ops:
            if not write:
                return inverse
    return 0


def fault_map(rng, kind, program, bg, group):
    """Cells of one macro: a row pair, an I/O pair, both, a must-repair word or decoders."""
    words, bits, _ = geometry(group)
    inverse = first_read(program)
    rows = rng.sample(range(words // 4 - 8), 3)
    ios = rng.sample(range(bits), 8)

    def cell(row, io, mux):
        addr = 4 * row + mux
        return stuck(row, io, mux, 1 - data_bit(bg, addr, inverse))

    faults = []
    if kind in ("row", "both"):
        mux = rng.randrange(4)
        faults += [cell(rows[0], io, mux) for io in ios[:rng.choice([2, 3])]]
    if kind in ("io", "both"):
        faults += [cell(row, ios[7], rng.randrange(4)) for row in rows[1:3]]
    if kind == "must":
        mux = rng.randrange(4)
        faults += [cell(rows[0], io, mux) for io in ios[:5]]
    if kind == "decoder":
        base = rng.randrange(0, words // 4 - 20, 2)
        faults += [Fault(FAULT_DECODER, base + 3 * k, 0, base + 3 * k + 1, 0, AF_INSTEAD)
                   for k in range(5)]
    return faults


def dry_outcome(group, program, bg_mask, faults, image, macro):
    """Outcome of one macro's whole session, for choosing a fault map."""
    from model.march_model import MacroModel
    words, bits, _ = geometry(group)
    model = MacroModel(words, bits, faults, image.register(macro))
    reports = model.run(session_ops(program, bg_mask, words))
    ar, ac = image.free_spares(macro)
    return bank_outcome(reports, ar, ac, macro), reports


def choose_faults(rng, groups, program, bg_mask, image, repair, share=0.6, least=2):
    """Faults of the macros of ``groups``: macro -> list of Fault.

    With ``repair`` set, every group gets at least one macro whose spares
    are applied, so that a retest follows.
    """
    bg = next(b for b in range(4) if (bg_mask >> b) & 1)
    faults = {}
    for group in groups:
        slots = [slot for slot in range(8) if rng.random() < share]
        if len(slots) < least:
            slots = sorted(rng.sample(range(8), least))
        repairable = False
        for attempt in range(40):
            if repair and not repairable and attempt >= len(slots):
                slots.append(rng.randrange(8))
            if attempt >= len(slots):
                break
            slot = slots[attempt]
            macro = 8 * group + slot
            if macro in faults:
                continue
            kind = rng.choice(["row", "row", "io", "both", "must", "decoder"])
            entries = fault_map(rng, kind, program, bg, group)
            outcome, reports = dry_outcome(group, program, bg_mask, entries, image, macro)
            if repair and outcome.status not in IRREPARABLE:
                points = {(rep.row, io) for rep in reports.values()
                          for io in rep.ios[:min(rep.count, 4)]}
                ar, ac = image.free_spares(macro)
                covers = minimum_covers(points, ar, ac)
                if len(covers) != 1 or len(covers[0][0]) > 1 or len(covers[0][1]) > 1:
                    continue
                repairable |= bool(covers[0][0] or covers[0][1])
            faults[macro] = entries
        assert not repair or repairable, f"group {group}: no repairable fault map found"
    return faults


def in_flight_faults(rng, faults, group, ops, issued, latency, slots=2):
    """Cells read in the last ``latency`` operations issued, so their reports are in flight."""
    reads = [k for k in range(max(0, issued - latency), issued) if not ops[k].write]
    if not reads:
        return []
    chosen = []
    for slot in rng.sample(range(8), slots):
        macro = 8 * group + slot
        entries = faults.setdefault(macro, [])
        if len(entries) >= FAULT_ENTRIES:
            continue
        op = ops[rng.choice(reads)]
        row, mux = op.addr >> 2, op.addr & 3
        entries.append(stuck(row, rng.randrange(geometry(group)[1]), mux,
                             1 - data_bit(op.bg, op.addr, op.inverse)))
        chosen.append(macro)
    return chosen


# -----------------------------------------------------------------------------
# Placement arithmetic, from the operation order and the session length
# -----------------------------------------------------------------------------
def element_bases(program, words):
    """First operation index of every element within one background."""
    bases = [0]
    for element in program:
        bases.append(bases[-1] + len(element.ops) * words)
    return bases


def issued_for(rng, case, program, bg_mask, words):
    """Operations of the first session issued before its abort marker."""
    bases = element_bases(program, words)
    per_bg = bases[-1]
    if case.placement == "inside":
        background = rng.randrange(bin(bg_mask).count("1"))
        element = rng.randrange(len(program))
        word = rng.randrange(words // 8, 7 * words // 8)
        op = rng.randrange(len(program[element].ops))
        return background * per_bg + bases[element] + word * len(program[element].ops) + op + 1
    if case.placement == "element":
        boundary = rng.randrange(1, len(program))
        return bases[boundary] + case.detail
    if case.placement == "background":
        return per_bg + case.detail
    raise ValueError(case.placement)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_sessions(env, model, observed, problems, what):
    """Observed sessions against the model's, operation by operation, and their reports."""
    lat = env.latency
    expected = model.appeared()
    if [s.group for s in observed] != [s.group for s in expected]:
        problems.append(f"{what}: sessions of groups {[s.group for s in observed]}, model "
                        f"{[(s.group, s.fate) for s in model.sessions]}")
        return
    windows = []
    for seen, want in zip(observed, expected):
        label = f"{what}: group {want.group}{' retest' if want.retest else ''} ({want.fate})"
        count = len(seen.ops)
        if count != want.issued:
            problems.append(f"{label}: {count} operations, model {want.issued}")
        if count and want.start is not None and seen.first_cycle != want.start:
            problems.append(f"{label}: first operation in cycle {seen.first_cycle}, "
                            f"model {want.start}")
        if seen.gaps:
            problems.append(f"{label}: cycles without an operation from {seen.gaps[0]}")
        bad = 0
        for index, (req, op) in enumerate(zip(seen.ops, want.ops)):
            got = (req.write, req.addr, req.bg, req.inverse, req.active)
            if got != (op.write, op.addr, op.bg, op.inverse, 1):
                bad += 1
                if bad <= 3:
                    problems.append(f"{label}: op {index} in cycle {req.cycle} (w,a,bg,inv,act)="
                                    f"{got}, model {(op.write, op.addr, op.bg, op.inverse, 1)}")
        marker = seen.marker
        if marker is None:
            problems.append(f"{label}: no marker")
            continue
        if want.fate == NORMAL:
            if not (marker.valid and marker.eos and not marker.abort) or marker is not seen.ops[-1]:
                problems.append(f"{label}: marker {marker} is not on the last operation")
        else:
            fields = (marker.valid, marker.write, marker.addr, marker.bg, marker.inverse)
            if any(fields) or not (marker.eos and marker.abort and marker.active):
                problems.append(f"{label}: abort marker fields {marker}")
            if seen.ops and marker.cycle != seen.ops[-1].cycle + 1:
                problems.append(f"{label}: abort marker in cycle {marker.cycle}, last operation "
                                f"in {seen.ops[-1].cycle}")
        if want.marker is not None and marker.cycle != want.marker:
            problems.append(f"{label}: marker in cycle {marker.cycle}, model {want.marker}")

        # Reports of the issued operations, then the marker on every slot
        first = seen.first_cycle
        back = marker.cycle + lat
        windows.append((first + lat, back))
        want_reports = want.expected_reports(lat) if seen.ops else {}
        got_reports = {}
        for rep in env.mon.reports_between(first + lat, back):
            if rep.report.valid:
                got_reports[(rep.cycle, rep.slot)] = rep.report.failure_only()
            elif rep.cycle != back:
                problems.append(f"{label}: report without valid in cycle {rep.cycle} slot "
                                f"{rep.slot}: {rep.report}")
        for key in sorted(set(want_reports) | set(got_reports)):
            if want_reports.get(key) != got_reports.get(key):
                problems.append(f"{label}: cycle {key[0]} slot {key[1]} (op {key[0] - lat - first})"
                                f": model {want_reports.get(key)}, seen {got_reports.get(key)}")
        returned = {r.slot: r.report for r in env.mon.reports_between(back, back)}
        for slot in range(8):
            rep = returned.get(slot)
            abort = 0 if want.fate == NORMAL else 1
            if rep is None or not rep.eos or rep.abort != abort or (abort and rep.valid):
                problems.append(f"{label}: slot {slot} marker back in cycle {back}: {rep}")
    return windows


def check_stray(env, first, last, windows, problems, what):
    """No report in [first, last] outside the sessions' windows."""
    for rep in env.mon.reports_between(first, last):
        if not any(low <= rep.cycle <= high for low, high in windows):
            problems.append(f"{what}: stray report in cycle {rep.cycle} slot {rep.slot}: "
                            f"{rep.report}")


async def check_windows(env, image, groups, words, problems, what):
    """Repair window words and active repair registers against the image."""
    for group in groups:
        for slot in range(8):
            macro = 8 * group + slot
            for word in words:
                got = await env.win_read(macro, word)
                want = image.window(macro, word)
                if got != want:
                    problems.append(
                        f"{what}: macro {macro} window word {word} 0x{got:08x}, model 0x{want:08x}"
                        f" (outcome {name((got >> 24) & 7)}, model {name((want >> 24) & 7)})")
            _, active = await env.repair_state(macro)
            if active != image.register(macro):
                problems.append(f"{what}: macro {macro} active repair 0x{active:019x}, model "
                                f"0x{image.register(macro):019x}")


async def wait_done(env, limit=RUN_TIMEOUT):
    """Poll STATUS until BUSY clears; returns [(cycle, STATUS, irq_o)] of every read."""
    polls = []
    await FallingEdge(env.dut.clk_i)
    while True:
        cycle, _, status, irq = await timed_access(env, 0, env.regs.STATUS_OFFSET)
        polls.append((cycle, status, irq))
        if status is None or not status & env.regs.STATUS_BUSY:
            return polls
        assert len(polls) < limit // 4, "BUSY still set"
        await FallingEdge(env.dut.clk_i)


async def check_registers(env, model, polls, enable, problems, what):
    """STATUS, ERROR, IRQ_STATUS, irq_o, SUMMARY and CYCLES after the run."""
    r = env.regs
    last_back = model.last_return()
    for cycle, status, irq in polls[:-1]:
        if status is None or status & r.STATUS_DONE:
            problems.append(f"{what}: STATUS {hex_or_x(status)} in cycle {cycle} while busy")
        if irq != 0:
            problems.append(f"{what}: irq_o {irq} in cycle {cycle} while busy")
    cycle, status, irq = polls[-1]
    if last_back is not None and cycle <= last_back:
        problems.append(f"{what}: BUSY clear in cycle {cycle}, the last marker is back in "
                        f"cycle {last_back}")
    want_irq = int(bool(model.irq_status() & enable))
    if status is None or not status & r.STATUS_DONE or irq != want_irq:
        problems.append(f"{what}: STATUS {hex_or_x(status)} and irq_o {irq} in cycle {cycle}, "
                        f"the first read with BUSY clear, expected DONE set and irq_o {want_irq}")
    group = model.last_group(Carried.group)
    want = r.STATUS_IMAGE_VALID | r.STATUS_DONE
    want |= r.STATUS_ABORTED if model.aborted() else 0
    want |= r.STATUS_PASS if model.passed() else 0
    mask = 0xFFFFFFFF if group is not None else ~r.STATUS_GROUP_MASK & 0xFFFFFFFF
    want |= (group or 0) << r.STATUS_GROUP_SHIFT
    status = await env.read(r.STATUS_OFFSET)
    if status & mask != want & mask:
        problems.append(f"{what}: STATUS 0x{status:08x}, model 0x{want:08x}")
    error = await env.read(r.ERROR_OFFSET)
    if error != model.error():
        problems.append(f"{what}: ERROR 0x{error:08x}, model code {model.error()}")
    irq_status = await env.read(r.IRQ_STATUS_OFFSET)
    if irq_status != model.irq_status():
        problems.append(f"{what}: IRQ_STATUS 0x{irq_status:x}, model 0x{model.irq_status():x}")
    irq = env.dut.irq_o.value
    if not irq.is_resolvable or int(irq) != want_irq:
        problems.append(f"{what}: irq_o {irq} with IRQ_ENABLE 0x{enable:x}, model {want_irq}")
    summary = await env.read(r.SUMMARY_OFFSET)
    if summary != model.summary():
        problems.append(f"{what}: SUMMARY 0x{summary:08x}, model 0x{model.summary():08x}")
    cycles = await env.read(r.CYCLES_OFFSET)
    if cycles != model.cycles(Carried.cycles):
        problems.append(f"{what}: CYCLES {cycles}, model {model.cycles(Carried.cycles)}")
    Carried.cycles = model.cycles(Carried.cycles)
    Carried.group = group


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
async def setup_run(env, rng, program, bg_mask, faults, group_mask, repair):
    r = env.regs
    await env.clear_macros()
    await env.inject_all(faults)
    await env.program(program, bg_mask)
    await env.write(r.GROUP_MASK_OFFSET, group_mask)
    await env.write(r.CTRL_OFFSET, r.CTRL_REPAIR_EN if repair else 0)
    enable = rng.randrange(8)
    await env.write(r.IRQ_ENABLE_OFFSET, enable)
    await env.write(r.IRQ_STATUS_OFFSET, 0x7)
    return enable


async def clean_run(env, rng, groups, avoid, problems, state):
    """A run after the abort with fresh faults, none on the macros in ``avoid``.

    A report of the aborted session that reached a later bank would show as a
    fault on a macro that the model leaves fault-free.
    """
    # One read over the cleared array keeps the run at N operations
    program = [Element(rng.randrange(2), rng.choice([0, 1, 2, 3]), [(0, 0)])]
    bg_mask = 1
    faults = choose_faults(rng, groups, program, bg_mask, Carried.image, False, share=0.5)
    for macro in avoid:
        faults.pop(macro, None)
    group_mask = sum(1 << g for g in groups)
    enable = await setup_run(env, rng, program, bg_mask, faults, group_mask, False)
    mark = env.mon.cycle
    await env.command(env.regs.CMD_RUN)
    first = await next_op(env, mark)
    polls = await wait_done(env)
    model = RunModel(Carried.image, program, bg_mask, faults, False, env.latency)
    model.plan(group_mask, first)
    model.settle({})
    observed = env.mon.sessions(since=mark)
    windows = check_sessions(env, model, observed, problems, "next run")
    check_stray(env, mark, env.mon.cycle, windows or [], problems, "next run")
    await check_registers(env, model, polls, enable, state, "next run")
    await check_windows(env, Carried.image, groups, (0, 4), state, "next run")

    # ABORT while idle completes normally and changes nothing
    r = env.regs
    before = [await env.read(offset) for offset in (r.STATUS_OFFSET, r.IRQ_STATUS_OFFSET,
                                                    r.SUMMARY_OFFSET, r.CYCLES_OFFSET)]
    err = await env.apb_write(r.CMD_OFFSET, r.CMD_ABORT)
    taken = env.mon.apb[-1].cycle
    await ClockCycles(env.dut.clk_i, 4)
    stray = [req for req in env.mon.reqs
             if req.cycle >= taken and (req.active or req.valid or req.eos or req.abort)]
    if stray:
        problems.append(f"ABORT while idle in cycle {taken}: request {stray[0]}")
    after = [await env.read(offset) for offset in (r.STATUS_OFFSET, r.IRQ_STATUS_OFFSET,
                                                   r.SUMMARY_OFFSET, r.CYCLES_OFFSET)]
    if err or after != before:
        problems.append(f"ABORT while idle: PSLVERR {err}, STATUS, IRQ_STATUS, SUMMARY and "
                        f"CYCLES {[hex(v) for v in before]} before, "
                        f"{[hex(v) for v in after]} after")
    outcomes = [name(Carried.image.macros[8 * g + s].outcome) for g in groups for s in range(8)]
    env.dut._log.info(f"next run: groups {groups}, outcomes {outcomes}")


async def abort_case(dut, case):
    env = SliceEnv(dut)
    await env.start(keep_state=True)
    if Carried.dirty and str(dut.rst_ni.value) == "1":
        await env.reset()
    if await env.ensure_ready() or Carried.image is None:
        Carried.image = rm.RepairImage()
        Carried.image.valid = True
        Carried.cycles = 0
        Carried.group = None
    Carried.dirty = True
    rng = random.Random(case.name)
    r = env.regs
    lat = env.latency
    problems = []

    # Groups, program and faults
    count = 2 if case.placement in TWO_GROUPS else 1
    groups = sorted(rng.sample(range(DATA_GROUPS), count))
    if case.tag:
        groups = [TAG_GROUP]
    group_mask = sum(1 << g for g in groups)
    ops_per_word = 2 if case.placement in TWO_GROUPS or case.placement == "background" \
        else rng.choice([2, 3])
    program = random_program(rng, ops_per_word)
    if case.placement == "background":
        bg_mask = sum(1 << b for b in rng.sample(range(4), 2))
    else:
        bg_mask = 1 << rng.randrange(4)
    words, _, _ = geometry(groups[0])
    ops = session_ops(program, bg_mask, words)
    length = len(ops)
    faults = choose_faults(rng, groups, program, bg_mask, Carried.image, case.repair)
    in_flight = []
    if case.placement in ("inside", "element", "background"):
        issued = issued_for(rng, case, program, bg_mask, words)
        in_flight = in_flight_faults(rng, faults, groups[0], ops, issued, lat)
    elif case.placement == "session" and case.detail < 0:
        in_flight = in_flight_faults(rng, faults, groups[0], ops, length + case.detail, lat)
    dut._log.info(f"{case.name}: groups {groups}, {length} ops a session, BG_MASK {bg_mask}, "
                  f"program {[e.to_word() for e in program]}, faults on macros {sorted(faults)}, "
                  f"in flight on {in_flight}")

    # Run and the abort placed from the first operation
    enable = await setup_run(env, rng, program, bg_mask, faults, group_mask, case.repair)
    await FallingEdge(dut.clk_i)
    mark = env.mon.cycle
    first = None
    retest_starts = []
    if case.placement == "before_first":
        start, err = await timed_write(env, r.CMD_OFFSET, r.CMD_RUN)
        if err:
            problems.append(f"RUN refused, PSLVERR {err}")
        abort = max(start + case.detail, env.mon.cycle + 1)
    else:
        await env.command(r.CMD_RUN)
        first = await next_op(env, mark)
        if case.placement in ("inside", "element", "background"):
            abort = first + issued - 2
        elif case.placement == "session":
            abort = first + length + case.detail - 2
        elif case.placement == "marker":
            last = first + count * length - 1
            delay = {-1: lat - 1, -2: lat // 2}.get(case.detail, case.detail)
            abort = last + delay
        elif case.placement == "analysis":
            abort = first + length - 1 + lat + case.detail
        elif case.placement == "retest":
            await ClockCycles(dut.clk_i, length)
            retest = await next_op(env, first + length, timeout=40_000)
            retest_starts = [retest]
            abort = retest + case.detail - 2
    access, err = await write_at(env, abort, r.CMD_OFFSET, r.CMD_ABORT)
    if access != abort or err:
        problems.append(f"ABORT access phase in cycle {access} with PSLVERR {err}, "
                        f"placed in {abort}")
    irq_at_abort = dut.irq_o.value

    # A write while the markers are in flight is refused, a second ABORT is not
    refused = await env.apb_write(r.GROUP_MASK_OFFSET, group_mask ^ 0x1)
    refused_at = env.mon.apb[-1].cycle
    again = await env.apb_write(r.CMD_OFFSET, r.CMD_ABORT)
    if again:
        problems.append(f"second ABORT: PSLVERR {again}, expected 0")
    polls = await wait_done(env)

    # The run model from the same anchors
    observed = env.mon.sessions(since=mark)
    if case.placement == "before_first" and observed and observed[0].ops \
            and observed[0].ops[0].cycle <= abort + 1:
        problems.append(f"first operation in cycle {observed[0].ops[0].cycle}, not after the "
                        f"abort in {abort}: the case lost its point")
        first = observed[0].ops[0].cycle
    model = RunModel(Carried.image, program, bg_mask, faults, case.repair, lat)
    model.plan(group_mask, first, abort, retest_starts)
    fixed = [s for s in model.sessions if s.fate in (NORMAL, CUT)]
    extras = iter(observed[len(fixed):])
    got = next(extras, None)
    back = max((s.marker + lat for s in fixed if s.fate == CUT), default=None)
    seen = {}
    for index, session in enumerate(model.sessions):
        if session.fate not in (HELD, MAYBE, RETEST_AFTER):
            continue
        if got is None or got.group != session.group:
            seen[index] = None
            continue
        begun = got.first_cycle
        seen[index] = (begun if got.ops else None, len(got.ops),
                       got.marker.cycle if got.marker else None,
                       got.marker.abort if got.marker else 0)
        if session.fate == HELD and (got.ops or begun != abort + 2):
            problems.append(f"group {session.group}: started behind the last operation in cycle "
                            f"{abort + 1}, so its abort marker is due alone in cycle "
                            f"{abort + 2}; seen {len(got.ops)} operations from cycle {begun}")
        elif back is not None and begun <= back:
            problems.append(f"group {session.group}: first request in cycle {begun}, before the "
                            f"abort marker was back in cycle {back}")
        elif begun < abort + 2:
            problems.append(f"group {session.group}: first request in cycle {begun}, before the "
                            f"abort marker's cycle {abort + 2}")
        if got.marker is not None and got.marker.abort:
            back = got.marker.cycle + lat
        got = next(extras, None)
    problems += model.settle(seen)
    planned = [(s.group, s.fate, s.start, s.issued, s.marker) for s in model.sessions]
    found = [(s.group, s.first_cycle, len(s.ops), s.marker.cycle if s.marker else None)
             for s in observed]
    dut._log.info(f"{case.name}: first op {first}, ABORT in {access}, retests {retest_starts}, "
                  f"model {planned}, seen {found}")

    # Test path, busy and done, registers and windows
    windows = check_sessions(env, model, observed, problems, "aborted run")
    check_stray(env, mark, env.mon.cycle, windows or [], problems, "aborted run")
    if not irq_at_abort.is_resolvable or int(irq_at_abort):
        problems.append(f"irq_o {irq_at_abort} when ABORT was taken")
    last_back = model.last_return()
    if last_back is not None and refused_at < last_back and refused != 1:
        problems.append(f"GROUP_MASK write in cycle {refused_at}, before the last marker was back "
                        f"in {last_back}: PSLVERR {refused}, expected 1")
    state = []
    await check_registers(env, model, polls, enable, state, "aborted run")
    mask_now = await env.read(r.GROUP_MASK_OFFSET)
    want_mask = group_mask if refused else group_mask ^ 0x1
    if mask_now != want_mask:
        problems.append(f"GROUP_MASK 0x{mask_now:x} after a write with PSLVERR {refused}, "
                        f"expected 0x{want_mask:x}")
    words_read = range(8) if case.repair else (0, 4)
    await check_windows(env, Carried.image, groups, words_read, state, "aborted run")
    in_flight_seen = [rep for rep in env.mon.reports_between(access + 1, access + lat)
                      if rep.report.valid]
    dut._log.info(f"{case.name}: {len(in_flight_seen)} reports in flight at the abort, BUSY clear "
                  f"in cycle {polls[-1][0]}, last marker back in {last_back}")

    # A clean run over the aborted group
    stopped = [s.group for s in model.sessions if s.fate in (CUT, HELD)] or groups[:1]
    await clean_run(env, rng, stopped[:1], in_flight, problems, state)

    # A register or window that differs from the model leaves the carried
    # state unknown, so the next case starts from a reset and a fuse load
    problems += state
    for line in problems[:40]:
        dut._log.error(line)
    Carried.dirty = bool(state)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def make_test(case):
    async def body(dut):
        await abort_case(dut, case)
    body.__name__ = case.name
    body.__qualname__ = case.name
    body.__doc__ = f"ABORT placed {case.placement} {case.detail}, repair {int(case.repair)}"
    return cocotb.test(name=case.name)(body)


for _case in CASES:
    globals()[_case.name] = make_test(_case)

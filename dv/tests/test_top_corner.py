# =============================================================================
# test_top_corner.py
# Slice corner cases of collection and analysis
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model.collect_model import (
    ABORTED, NO_FAULT, REPAIRED, STATUS_NAMES, Report, run_bank)
from model.march_model import (
    CF_FALL, CF_FORCE0, CF_FORCE1, CF_RISE, FAULT_COUPLING, FAULT_NONE,
    FAULT_STUCK0, FAULT_STUCK1, FAULT_TRANS_DOWN, FAULT_TRANS_UP,
    MARCH_C_MINUS, Fault, MacroModel, geometry, session_ops)
from model.solver import covers, tree_nodes
from slice_env import SliceEnv

ANALYSIS_BUDGET = 160

# Read operations of March C- on a data group, by element: word a is read at
# op base + 2a in the up elements and base + 2(N-1-a) in the down ones
WORDS = 1024
E1, E2, E3, E4, E5 = 1024, 3072, 5120, 7168, 9216


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
def sa1(row, io, mux=0):
    return Fault(FAULT_STUCK1, row, 4 * io + mux)


def sa0(row, io, mux=0):
    return Fault(FAULT_STUCK0, row, 4 * io + mux)


def coupling(row, io, victim_mux, aggressor_mux, param):
    return Fault(FAULT_COUPLING, row, 4 * io + victim_mux, row, 4 * io + aggressor_mux, param)


NONE = Fault(FAULT_NONE, 0, 0)


def points_of(reports):
    """(row, I/O) fault points named by a list of modelled reports."""
    points = set()
    for rep in reports:
        points |= {(rep.row, io) for io in rep.ios[:min(rep.count, 4)]}
    return points


# -----------------------------------------------------------------------------
# Modelled reports
# -----------------------------------------------------------------------------
def model_reports(words, bits, repair, ops, faults):
    """Op index -> FailReport of a session with ``faults`` loaded before it."""
    model = MacroModel(words, bits, faults, repair)
    model.idle()
    return model.run(ops)


def children_absorbed(reports, rows, ios):
    """Children on ``rows`` or ``ios`` that the collection model frees at the commit."""
    bank = run_bank([], 4, 4)
    for _, rep in sorted(reports.items()):
        before = [c for c in bank.children if c.point[0] in rows or c.point[1] in ios]
        committed = (bank.must_rows, bank.must_ios)
        committed = (set(committed[0]), set(committed[1]))
        bank.report(Report(True, rep.row, rep.count, tuple(rep.ios[:min(rep.count, 4)])))
        if (bank.must_rows, bank.must_ios) != committed:
            return len(before)
    return 0


def bank_of(reports, ar=4, ac=4, macro=0):
    """Collection model bank fed with a modelled report stream."""
    stream = [Report(True, rep.row, rep.count, tuple(rep.ios[:min(rep.count, 4)]))
              for _, rep in sorted(reports.items())]
    stream.append(Report.marker())
    return run_bank(stream, ar, ac, macro)


# Storage fill: four row lines and four I/O lines of four faults each, so the
# bank holds exactly 8 parents and 24 children. The repeated point (5, 13) is
# a stuck-at-1 at mux 0 and a stuck-at-0 at mux 1 of one row and I/O, so it
# fails in every read element of March C-. The stuck-at-1 cells are first
# reported in e1 and the stuck-at-0 cells in e2.
REPEATED = [sa1(5, 13, 0), sa0(5, 13, 1)]
FILL_LINES = [
    sa1(5, 10), sa1(5, 11), sa1(5, 12, 2), sa1(8, 100), sa1(15, 101), sa1(25, 102),
    sa1(180, 14), sa1(180, 15), sa1(180, 16), sa1(180, 17), sa1(160, 103), sa1(190, 100),
    sa0(60, 101), sa0(70, 102), sa0(80, 103), sa0(90, 100), sa0(100, 101), sa0(110, 102),
    sa1(240, 18), sa1(240, 19), sa1(240, 20), sa1(240, 21), sa1(210, 103), sa1(230, 103),
    sa0(30, 22), sa0(30, 23), sa0(30, 24), sa0(30, 25), sa0(35, 100), sa0(38, 101),
    sa1(250, 102),
]
FILL_ROWS = {5, 180, 240, 30}
FILL_IOS = {100, 101, 102, 103}


def fill_faults():
    return REPEATED + FILL_LINES


# First map of the search-cap finding, in stored order, and the second one
DR1_FIRST = [(0, 6), (1, 1), (2, 4), (2, 5), (3, 4), (3, 5), (4, 3), (4, 8), (5, 3), (5, 5),
             (5, 7), (6, 7), (7, 3), (8, 3), (9, 1), (9, 6), (9, 7), (9, 8)]
DR1_SECOND = [(1, 1), (1, 3), (2, 2), (2, 4), (3, 3), (4, 4), (5, 5), (5, 15), (6, 6), (6, 16),
              (7, 7), (7, 17), (8, 8), (8, 18), (11, 1), (12, 2), (13, 3), (14, 4)]


def dr1_faults(points):
    """Eight points reported in e1, eight in e2 and two in e3, in row order.

    Every cell sits at mux 0, so a row's points share one report and arrive
    by ascending I/O, and the bank stores the map in the order listed (the
    last two in the descending row order of e3). Those two are coupling
    victims of the next word, which forces them to 1 when it falls in e2,
    so they fail in the e3 read alone.
    """
    first, second, third = points[:8], points[8:16], points[16:]
    return ([sa1(r, c) for r, c in first] + [sa0(r, c) for r, c in second]
            + [coupling(r, c, 0, 1, CF_FALL | CF_FORCE1) for r, c in third])


# -----------------------------------------------------------------------------
# Environment helpers
# -----------------------------------------------------------------------------
async def ready_env(dut, groups):
    """Idle slice with a valid image and no spare in use on ``groups``."""
    env = SliceEnv(dut)
    await env.start(keep_state=True)
    await env.ensure_ready()
    used = False
    for group in groups:
        for slot in range(8):
            window = await env.win(8 * group + slot)
            used |= any(en for en, _, _ in window["rows"] + window["ios"])
    if used:
        await env.fuse_clear()
        await env.fuse_load()
    await env.write(env.regs.IRQ_ENABLE_OFFSET, 0)
    await env.write(env.regs.IRQ_STATUS_OFFSET, 0x7)
    return env


async def load_table(env, macro, faults):
    """Write a macro's whole fault table, unused entries cleared."""
    await env.load_faults(macro, faults)


async def start_run(env, group_mask, repair):
    await env.write(env.regs.GROUP_MASK_OFFSET, group_mask)
    await env.write(env.regs.CTRL_OFFSET, env.regs.CTRL_REPAIR_EN if repair else 0)
    await env.command(env.regs.CMD_RUN)


async def first_op(env, group, mark):
    """Cycle of the first operation of ``group`` at or after ``mark``."""
    await env.wait_for_op(group, count=1, poll=1)
    sessions = [s for s in env.mon.sessions(since=mark) if s.group == group]
    return sessions[0].first_cycle


def compare_reports(env, first_cycle, expected, last_op, errors, what):
    """Reports of ops 0..last_op of a session against (op, slot) -> FailReport."""
    lat = env.latency
    want = {(first_cycle + op + lat, slot): rep for (op, slot), rep in expected.items()}
    seen = {}
    for rep in env.mon.reports_between(first_cycle + lat, first_cycle + last_op + lat):
        if rep.report.valid:
            seen[(rep.cycle, rep.slot)] = rep.report.failure_only()
    for key in sorted(set(want) | set(seen)):
        if want.get(key) != seen.get(key):
            errors.append(f"{what}: cycle {key[0]} slot {key[1]} (op {key[0] - lat - first_cycle}): "
                          f"expected {want.get(key)}, seen {seen.get(key)}")


def slots_of(window):
    rows = [addr for en, _, addr in window["rows"] if en]
    ios = [addr for en, _, addr in window["ios"] if en]
    return rows, ios


async def check_repaired(env, macro, outcome, points, errors, must_rows=(), must_ios=()):
    """Window of a macro repaired and retested: minimum spares covering every point."""
    window = await env.win(macro)
    rows, ios = slots_of(window)
    name = STATUS_NAMES.get(window["outcome"])
    env.dut._log.info(f"macro {macro}: {name}, rows {sorted(rows)} ios {sorted(ios)}; model {outcome}")
    if window["outcome"] not in (REPAIRED, NO_FAULT):
        errors.append(f"macro {macro}: outcome {name}, expected REPAIRED or NO_FAULT after retest "
                      f"(model {outcome})")
        return
    if len(rows) + len(ios) != outcome.spares:
        errors.append(f"macro {macro}: {len(rows) + len(ios)} spares (rows {sorted(rows)} ios "
                      f"{sorted(ios)}), solver minimum {outcome.spares}")
    if not covers(points, rows, ios):
        left = sorted(p for p in points if p[0] not in rows and p[1] not in ios)
        errors.append(f"macro {macro}: faults {left} not covered by rows {sorted(rows)} "
                      f"ios {sorted(ios)}")
    for row in must_rows:
        if row not in rows:
            errors.append(f"macro {macro}: must-repair row {row} has no spare row")
    for io in must_ios:
        if io not in ios:
            errors.append(f"macro {macro}: must-repair I/O {io} has no spare I/O")


async def check_clean(env, macro, expected, errors):
    window = await env.win(macro)
    rows, ios = slots_of(window)
    if window["outcome"] != expected or rows or ios:
        errors.append(f"macro {macro}: outcome {STATUS_NAMES.get(window['outcome'])} rows {rows} "
                      f"ios {ios}, expected {STATUS_NAMES[expected]} with no spare")


def report_errors(dut, errors):
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


def retest_clean(env, sessions, group, errors):
    """The run holds a first session of ``group`` and a retest that reports nothing."""
    runs = [s for s in sessions if s.group == group and s.marker is not None]
    if len(runs) < 2:
        errors.append(f"group {group}: {len(runs)} sessions, expected a session and its retest")
        return
    retest = runs[-1]
    for rep in env.mon.reports_between(retest.first_cycle + env.latency,
                                       retest.marker.cycle + env.latency):
        if rep.report.valid:
            errors.append(f"group {group} retest: slot {rep.slot} still fails {rep.report}")
            return


# -----------------------------------------------------------------------------
# Must-repair line found mid-session absorbs stored children
# -----------------------------------------------------------------------------
MUST_GROUP = 2
MUST_FAULTS = {
    # Parent and two row children in e1, I/O child of the parent, then two
    # stuck-at-0 cells on the row in e2, the second of which commits it
    0: [sa1(40, 10, 0), sa1(40, 20, 0), sa1(40, 30, 2), sa1(60, 10, 0),
        sa0(40, 50, 1), sa0(40, 70, 3), sa0(80, 20, 0), sa1(100, 30, 1)],
    # Four faults on row 120 in e1, the fifth at a later word of the same element
    1: [sa1(110, 7, 0), sa1(120, 5, 0), sa1(120, 6, 0), sa1(120, 7, 1), sa1(120, 8, 2),
        sa1(120, 9, 3), sa1(125, 5, 0), sa0(200, 8, 0)],
    # Parent and children in e1, then one e2 report of five failing I/Os
    2: [sa1(150, 40, 0), sa1(150, 41, 0), sa1(150, 42, 1)]
       + [sa0(150, io, 2) for io in range(60, 65)],
    # The I/O form: three faults on I/O 90 in e1, two more in e2
    3: [sa1(10, 90, 0), sa1(20, 90, 0), sa1(30, 90, 0), sa1(20, 91, 1),
        sa0(50, 90, 0), sa0(70, 90, 0), sa0(15, 95, 0), sa1(230, 96, 2)],
}
MUST_LINES = {0: ({40}, set()), 1: ({120}, set()), 2: ({150}, set()), 3: (set(), {90})}


@cocotb.test()
async def must_line_absorbs_children(dut):
    """A row or I/O turns must-repair after children on it were stored."""
    group = MUST_GROUP
    env = await ready_env(dut, [group])
    errors = []
    words, bits, _ = geometry(group)
    ops = session_ops(MARCH_C_MINUS, 1, words)
    models = {}
    plans = {}
    for slot, faults in MUST_FAULTS.items():
        macro = 8 * group + slot
        await load_table(env, macro, faults)
        models[slot] = await env.macro_model(macro, faults)
        probe = await env.macro_model(macro, faults)
        probe.idle()
        reports = probe.run(ops)
        bank = bank_of(reports, macro=macro)
        rows, ios = MUST_LINES[slot]
        # The case must commit its line after children on it were stored
        freed = children_absorbed(reports, rows, ios)
        assert bank.must_rows == rows and bank.must_ios == ios, (slot, bank)
        assert freed >= 2, (slot, freed)
        plans[slot] = (bank.outcome(), points_of(reports.values()))
        dut._log.info(f"slot {slot}: model {plans[slot][0]}, {len(reports)} reports, "
                      f"{freed} children freed by the commit")

    mark = env.mon.cycle
    status = await env.run(1 << group, repair=True)
    sessions = env.mon.sessions(since=mark)
    first = sessions[0]
    errors += env.check_session_reports(first, models, MARCH_C_MINUS, 1)
    retest_clean(env, sessions, group, errors)
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS.PASS clear, STATUS 0x{status:x}")
    for slot in range(8):
        macro = 8 * group + slot
        if slot in plans:
            outcome, points = plans[slot]
            rows, ios = MUST_LINES[slot]
            await check_repaired(env, macro, outcome, points, errors, rows, ios)
        else:
            await check_clean(env, macro, NO_FAULT, errors)
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# One fault in every element, storage exactly full
# -----------------------------------------------------------------------------
FILL_GROUP = 3
FILL_SLOT = 5


@cocotb.test()
async def repeated_fault_full_storage(dut):
    """A point failing in every read element, with 31 others filling the bank."""
    group, slot = FILL_GROUP, FILL_SLOT
    macro = 8 * group + slot
    env = await ready_env(dut, [group])
    errors = []
    words, bits, _ = geometry(group)
    ops = session_ops(MARCH_C_MINUS, 1, words)
    faults = fill_faults()
    _, active = await env.repair_state(macro)
    planned = model_reports(words, bits, active, ops, faults)
    bank = bank_of(planned, macro=macro)
    outcome = bank.outcome()
    points = points_of(planned.values())
    repeated = [op for op, rep in planned.items() if (5, 13) in points_of([rep])]
    elements = sorted({next(k for k, base in enumerate((E1, E2, E3, E4, E5, len(ops)))
                            if op < base) for op in repeated})
    dut._log.info(f"model {outcome}; {len(bank.parents)} parents, {len(bank.children)} "
                  f"children, point (5, 13) reported at ops {repeated}")
    assert len(points) == 32 and len(bank.parents) == 8 and len(bank.children) == 24, bank
    assert outcome.status == REPAIRED and outcome.spares == 8, outcome
    assert elements == [1, 2, 3, 4, 5], elements
    assert outcome.cover == (FILL_ROWS, FILL_IOS), outcome

    await load_table(env, macro, faults)
    mark = env.mon.cycle
    await start_run(env, 1 << group, repair=True)
    first_cycle = await first_op(env, group, mark)
    status = await env.wait_idle()
    compare_reports(env, first_cycle, {(op, slot): rep for op, rep in planned.items()},
                    len(ops) - 1, errors, "session")
    sessions = env.mon.sessions(since=mark)
    retest_clean(env, sessions, group, errors)
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS.PASS clear, STATUS 0x{status:x}")
    summary = await env.read(env.regs.SUMMARY_OFFSET)
    if not summary & env.regs.SUMMARY_REPAIRED or summary & env.regs.SUMMARY_IRREPARABLE:
        errors.append(f"SUMMARY 0x{summary:x}, expected REPAIRED without IRREPARABLE")
    await check_repaired(env, macro, outcome, points, errors, FILL_ROWS, FILL_IOS)
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Fault at the last address of a descending element
# -----------------------------------------------------------------------------
LAST_GROUP = 4
LAST_FAULTS = {
    # Word 1 rising forces word 0 to 1: fails only in e3, at its last read
    0: [coupling(0, 5, 0, 1, CF_RISE | CF_FORCE1), coupling(0, 9, 0, 1, CF_RISE | CF_FORCE1)],
    # Fails at word 0 in e2 and e4, the second its last read; shares I/O 7
    1: [Fault(FAULT_TRANS_UP, 0, 4 * 7), sa1(100, 7, 2)],
    # Fails at word 0 in e3 and e5
    2: [Fault(FAULT_TRANS_DOWN, 0, 4 * 3)],
    # Word 1 falling forces word 0 to 0: fails only in e4, at its last read
    3: [coupling(0, 20, 0, 1, CF_FALL | CF_FORCE0), sa1(50, 20, 1)],
}
LAST_REPAIR = {0: ({0}, set()), 1: (set(), {7}), 2: None, 3: (set(), {20})}
LAST_READS = {0: [E4 - 2], 1: [E2, E5 - 2], 2: [E4 - 2, E5], 3: [E5 - 2]}


@cocotb.test()
async def last_address_of_down_element(dut):
    """Faults seen only at word 0, the last word of the down elements."""
    group = LAST_GROUP
    env = await ready_env(dut, [group])
    errors = []
    words, _, _ = geometry(group)
    ops = session_ops(MARCH_C_MINUS, 1, words)
    models = {}
    plans = {}
    for slot, faults in LAST_FAULTS.items():
        macro = 8 * group + slot
        await load_table(env, macro, faults)
        models[slot] = await env.macro_model(macro, faults)
        probe = await env.macro_model(macro, faults)
        probe.idle()
        reports = probe.run(ops)
        word0 = sorted(op for op, rep in reports.items() if rep.row == 0)
        assert word0 == [op for op in LAST_READS[slot] if ops[op].addr == 0], (slot, word0)
        assert all(ops[op].addr == 0 for op in word0)
        plans[slot] = (bank_of(reports, macro=macro).outcome(), points_of(reports.values()))
        expect = LAST_REPAIR[slot]
        if expect is not None:
            assert (plans[slot][0].cover == expect), (slot, plans[slot][0])
        dut._log.info(f"slot {slot}: word 0 fails at ops {word0}, model {plans[slot][0]}")

    mark = env.mon.cycle
    status = await env.run(1 << group, repair=True)
    sessions = env.mon.sessions(since=mark)
    errors += env.check_session_reports(sessions[0], models, MARCH_C_MINUS, 1)
    retest_clean(env, sessions, group, errors)
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS.PASS clear, STATUS 0x{status:x}")
    for slot in range(8):
        macro = 8 * group + slot
        if slot not in plans:
            await check_clean(env, macro, NO_FAULT, errors)
            continue
        outcome, points = plans[slot]
        await check_repaired(env, macro, outcome, points, errors)
        # Where the minimum is unique, it must be that line
        if LAST_REPAIR[slot] is not None:
            rows, ios = slots_of(await env.win(macro))
            if (set(rows), set(ios)) != LAST_REPAIR[slot]:
                errors.append(f"macro {macro}: rows {rows} ios {ios}, the only minimum repair is "
                              f"{LAST_REPAIR[slot]}")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Analysis latency on the worst search map
# -----------------------------------------------------------------------------
LAT_GROUP = 5


async def first_shift(env, group, since, horizon):
    """First cycle after ``since`` in which the group's chain shifts, or None."""
    dut = env.dut
    while env.mon.cycle < since:
        await ClockCycles(dut.clk_i, max(1, min(256, since - env.mon.cycle)))
    while env.mon.cycle < since + horizon:
        await FallingEdge(dut.clk_i)
        if (int(dut.rep_shift_o.value) >> group) & 1:
            return env.mon.cycle
    return None


async def dr1_session(env, group, maps):
    """One repair run of the group with the DR-1 maps.

    Returns the first op's cycle, the cycle the marker is due on fail_i, the
    first cycle of the group's chain shift after it and the monitor mark
    taken before the run.
    """
    words, _, _ = geometry(group)
    ops = len(session_ops(MARCH_C_MINUS, 1, words))
    for slot, faults in maps.items():
        await load_table(env, 8 * group + slot, faults)
    mark = env.mon.cycle
    await start_run(env, 1 << group, repair=True)
    first_cycle = await first_op(env, group, mark)
    marker = first_cycle + ops - 1 + env.latency
    watch = cocotb.start_soon(first_shift(env, group, marker - 8, 4000))
    await env.wait_idle()
    shift = await watch
    env.dut._log.info(f"first op {first_cycle}, marker due on fail_i in "
                      f"cycle {marker}, chain shift from cycle {shift}")
    return first_cycle, marker, shift, mark


@cocotb.test()
async def analysis_latency_worst_map(dut):
    """Marker on fail_i to the group's chain shift, on both DR-1 maps."""
    group = LAT_GROUP
    env = await ready_env(dut, [group])
    errors = []
    words, bits, _ = geometry(group)
    ops = session_ops(MARCH_C_MINUS, 1, words)
    listed = {0: DR1_FIRST, 1: DR1_SECOND}
    maps = {slot: dr1_faults(points) for slot, points in listed.items()}
    plans = {}
    for slot, faults in maps.items():
        _, active = await env.repair_state(8 * group + slot)
        planned = model_reports(words, bits, active, ops, faults)
        bank = bank_of(planned, macro=8 * group + slot)
        stored = [(p.row, p.io) for p in bank.parents] + [c.point for c in bank.children]
        nodes = tree_nodes(stored, {(p.row, p.io) for p in bank.parents}, 4, 4, False)
        outcome = bank.outcome()
        assert outcome.status == REPAIRED and outcome.spares == 8, outcome
        points = points_of(planned.values())
        assert points == set(DR1_FIRST if slot == 0 else DR1_SECOND)
        plans[slot] = (planned, outcome, points)
        dut._log.info(f"slot {slot}: model {outcome}, {len(bank.parents)} parents, "
                      f"full tree {nodes[0]} nodes, first solution at node {nodes[2]}")

    # The group's chain starts shifting once the results are merged
    first_cycle, marker, shift, mark = await dr1_session(env, group, maps)
    expected = {(op, slot): rep for slot in plans for op, rep in plans[slot][0].items()}
    compare_reports(env, first_cycle, expected, len(ops) - 1, errors, "session")
    returned = sorted(r.slot for r in env.mon.reports_between(marker, marker) if r.report.eos)
    if returned != list(range(8)):
        errors.append(f"marker on fail_i in cycle {marker} on slots {returned}, expected all eight")
    if shift is None:
        errors.append("the group's chain did not shift within 4,000 cycles of the marker")
    else:
        latency = shift - marker
        dut._log.info(f"depth {env.depth}: marker on fail_i in cycle {marker}, chain shift from "
                      f"cycle {shift}: {latency} cycles, budget {ANALYSIS_BUDGET}")
        if latency > ANALYSIS_BUDGET:
            errors.append(f"depth {env.depth}: last compare (cycle {marker}) to the chain shift "
                          f"in cycle {shift} took {latency} cycles, budget {ANALYSIS_BUDGET}")
    retest_clean(env, env.mon.sessions(since=mark), group, errors)
    for slot, (_, outcome, points) in plans.items():
        await check_repaired(env, 8 * group + slot, outcome, points, errors)
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Abort in mid-element, then another group at once
# -----------------------------------------------------------------------------
ABORT_GROUP = 6
NEXT_GROUP = 7
ABORT_WORD = 300


@cocotb.test()
async def abort_then_other_group_outcomes(dut):
    """Reports in flight at an abort reach no bank of the next group."""
    env = await ready_env(dut, [ABORT_GROUP, NEXT_GROUP])
    errors = []
    r = env.regs
    words, _, _ = geometry(ABORT_GROUP)
    ops = session_ops(MARCH_C_MINUS, 1, words)

    # Aborted group: cells read in e1 in the last words before the abort
    for slot in range(8):
        cells = [sa1((ABORT_WORD - k) >> 2, 3 + slot + 8 * (k % 2), (ABORT_WORD - k) & 3)
                 for k in range(6)]
        await load_table(env, 8 * ABORT_GROUP + slot, cells)
    # Next group: one fault in slots 0 to 3 on lines the first group never uses
    following = {slot: [sa1(200 + slot, 100 + slot, 1)] for slot in range(4)}
    plans = {}
    models = {}
    for slot, faults in following.items():
        macro = 8 * NEXT_GROUP + slot
        await load_table(env, macro, faults)
        models[slot] = await env.macro_model(macro, faults)
        probe = await env.macro_model(macro, faults)
        probe.idle()
        plans[slot] = bank_of(probe.run(ops), macro=macro).outcome()
        assert plans[slot].status == REPAIRED, plans[slot]
    for slot in range(4, 8):
        await load_table(env, 8 * NEXT_GROUP + slot, [])

    mark = env.mon.cycle
    await start_run(env, 1 << ABORT_GROUP, repair=True)
    await env.wait_for_op(ABORT_GROUP, count=E1 + 2 * ABORT_WORD - 2, poll=1)
    await env.command(r.CMD_ABORT)
    taken = env.mon.cycle

    # Start the next group as soon as the block takes it
    tries = 0
    while await env.apb_write(r.GROUP_MASK_OFFSET, 1 << NEXT_GROUP):
        tries += 1
        assert tries < 2000, "GROUP_MASK refused for 2,000 tries after ABORT"
    await env.write(r.CTRL_OFFSET, 0)
    await env.command(r.CMD_RUN)
    accepted = env.mon.cycle
    status = await env.wait_idle()

    sessions = env.mon.sessions(since=mark)
    dut._log.info(f"abort in cycle {taken}, GROUP_MASK refused {tries} times, RUN accepted by "
                  f"cycle {accepted}; sessions "
                  f"{[(s.group, s.first_cycle, len(s.ops), s.aborted) for s in sessions]}")
    if not sessions or sessions[0].group != ABORT_GROUP or not sessions[0].aborted:
        report_errors(dut, errors + [f"no aborted session of group {ABORT_GROUP}"])
    stopped = sessions[0]
    lat = env.latency
    in_flight = [rep for rep in env.mon.reports_between(taken, stopped.marker.cycle + lat)
                 if rep.report.valid]
    dut._log.info(f"{len(in_flight)} reports of the aborted group arrived after the abort")
    if not in_flight:
        errors.append("no report was in flight at the abort; the case lost its point")
    nexts = [s for s in sessions if s.group == NEXT_GROUP]
    if not nexts:
        report_errors(dut, errors + ["the next group never ran"])
    gap = nexts[0].first_cycle - (stopped.marker.cycle + lat)
    dut._log.info(f"abort marker back in cycle {stopped.marker.cycle + lat}, next group's first "
                  f"op {gap} cycles later")
    errors += env.check_session_reports(nexts[0], models, MARCH_C_MINUS, 1)
    if status & r.STATUS_ABORTED or not status & r.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} after the second run, expected PASS without ABORTED")

    for slot in range(8):
        await check_clean(env, 8 * ABORT_GROUP + slot, ABORTED, errors)
        expect = plans[slot].status if slot in plans else NO_FAULT
        await check_clean(env, 8 * NEXT_GROUP + slot, expect, errors)
    report_errors(dut, errors)

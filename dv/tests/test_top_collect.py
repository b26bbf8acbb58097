# =============================================================================
# test_top_collect.py
# Slice tests of collection, analysis and their outcomes
# =============================================================================

import random

import cocotb

from model.collect_model import (
    IRR_MUST, NO_FAULT, REPAIRED, STATUS_NAMES, Report, run_bank)
from model.march_model import (
    AF_ALSO, FAULT_DECODER, FAULT_STUCK0, FAULT_STUCK1, FAULT_TRANS_UP,
    MARCH_C_MINUS, Fault, geometry, session_ops)
from model.repair_model import FuseStore, encode_entry
from model.solver import covers
from slice_env import SliceEnv

FUSE_WORDS = 128
KIND_ROW = 1
KIND_IO = 2


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def fresh_env(dut, fuse_entries=()):
    """Slice after a macro clear, a core reset and a fuse load of ``fuse_entries``."""
    env = SliceEnv(dut)
    await env.start()
    await env.fuse_clear()
    store = FuseStore()
    for index, entry in enumerate(fuse_entries):
        store.put_entry(index, entry)
    for word in range(FUSE_WORDS):
        if store.read(word):
            await env.fuse_write(word, store.read(word))
    await env.clear_macros()
    await env.reset()
    status = await env.fuse_load()
    assert status & env.regs.STATUS_IMAGE_VALID, f"image not valid, STATUS 0x{status:x}"
    return env


def cell(row, io, mux):
    return row, 4 * io + mux


def stuck(rng, row, io, mux=None):
    mux = rng.randrange(4) if mux is None else mux
    kind = rng.choice([FAULT_STUCK0, FAULT_STUCK1])
    r, c = cell(row, io, mux)
    return Fault(kind, r, c)


def fault_points(faults):
    """Logical (row, I/O) of every single-cell fault."""
    return {(f.row, f.col // 4) for f in faults if f.kind != FAULT_DECODER}


async def expected_banks(env, group, faults, ar_ac):
    """Model banks of a group's slots from the modelled report streams.

    The macro models give each slot's reports for the session, and the
    collection model turns them into the outcome that slot must get.
    """
    words, _, _ = geometry(group)
    ops = session_ops(MARCH_C_MINUS, 1, words)
    banks = {}
    for slot in range(8):
        macro = 8 * group + slot
        entries = faults.get(slot, [])
        for index, fault in enumerate(entries):
            await env.inject(macro, index, fault)
        model = await env.macro_model(macro, entries)
        model.idle()
        found = model.run(ops)
        reports = [Report(True, rep.row, rep.count,
                          tuple(rep.ios[:min(rep.count, 4)]))
                   for _, rep in sorted(found.items())]
        reports.append(Report.marker())
        ar, ac = ar_ac.get(slot, (4, 4))
        bank = run_bank(reports, ar, ac, macro)
        seen = set()
        for rep in reports:
            seen |= {(rep.row, io) for io in rep.ios}
        banks[slot] = (bank, bank.outcome(), seen)
    return banks


def slots_of(window):
    rows = [addr for en, _, addr in window["rows"] if en]
    ios = [addr for en, _, addr in window["ios"] if en]
    return rows, ios


def report_errors(dut, errors):
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


def group_faults(rng):
    """Faults of the eight macros of one group, near the spare limits."""
    faults = {}
    # Eight orthogonal cells: eight spares
    faults[0] = [stuck(rng, 10 + 7 * k, 3 + 11 * k) for k in range(8)]
    # Row fails in every I/O through the decoder, plus scattered cells
    faults[1] = [Fault(FAULT_DECODER, 40, 0, 41, 0, AF_ALSO)]
    faults[1] += [stuck(rng, 100 + k, 60 + k) for k in range(3)]
    # Five cells of one row in different words: committed by counting
    faults[2] = [stuck(rng, 77, 20 + k, k % 4) for k in range(5)]
    faults[2] += [stuck(rng, 200, 90), stuck(rng, 201, 91), stuck(rng, 202, 92)]
    # Five cells of one I/O: committed by counting
    faults[3] = [stuck(rng, 30 + 9 * k, 130) for k in range(5)]
    faults[3] += [stuck(rng, 5, 5), stuck(rng, 6, 6)]
    # Dense window
    faults[4] = [stuck(rng, 50 + rng.randrange(6), 40 + rng.randrange(6)) for _ in range(8)]
    # Scattered over a row and an I/O pair
    faults[5] = [stuck(rng, 120, 10), stuck(rng, 120, 12), stuck(rng, 121, 10),
                 stuck(rng, 121, 12), stuck(rng, 140, 33), stuck(rng, 141, 33),
                 stuck(rng, 142, 34), stuck(rng, 143, 35)]
    # Transition faults
    faults[6] = [Fault(FAULT_TRANS_UP, *cell(8 + k, 70 + 2 * k, k % 4)) for k in range(6)]
    return faults


# -----------------------------------------------------------------------------
# Outcomes of one group against the model
# -----------------------------------------------------------------------------
@cocotb.test()
async def group_outcomes(dut):
    """Each macro's recorded outcome, then its repair and retest."""
    rng = random.Random(23)
    group = 4
    errors = []
    env = await fresh_env(dut)
    faults = group_faults(rng)
    banks = await expected_banks(env, group, faults, {})

    # Record only: the outcome codes
    status = await env.run(1 << group, repair=False)
    for slot in range(8):
        macro = 8 * group + slot
        _, outcome, _ = banks[slot]
        window = await env.win(macro)
        rows, ios = slots_of(window)
        dut._log.info(f"macro {macro}: expected {outcome}, outcome "
                      f"{STATUS_NAMES.get(window['outcome'])}")
        if window["outcome"] != outcome.status:
            errors.append(f"macro {macro}: outcome {STATUS_NAMES.get(window['outcome'])}, "
                          f"expected {outcome} | faults {faults.get(slot)}")
        if rows or ios:
            errors.append(f"macro {macro}: spares applied with REPAIR_EN clear: {rows} {ios}")
    irreparable = any(banks[s][1].status not in (REPAIRED, NO_FAULT) for s in range(8))
    if bool(status & env.regs.STATUS_PASS) == irreparable:
        errors.append(f"STATUS.PASS {bool(status & env.regs.STATUS_PASS)} with "
                      f"irreparable macros {irreparable}")

    # Repair and retest: minimum spares, and the retest finds nothing
    mark = env.mon.cycle
    await env.run(1 << group, repair=True)
    sessions = env.mon.sessions(since=mark)
    if len(sessions) < 2:
        errors.append(f"expected a session and its retest, seen {len(sessions)} sessions")
    for slot in range(8):
        macro = 8 * group + slot
        _, outcome, seen = banks[slot]
        window = await env.win(macro)
        rows, ios = slots_of(window)
        if outcome.status == REPAIRED:
            points = fault_points(faults.get(slot, []))
            if not covers(points | seen, rows, ios):
                errors.append(f"macro {macro}: rows {rows} ios {ios} leave faults "
                              f"uncovered | faults {sorted(points | seen)}")
            if len(rows) + len(ios) != outcome.spares:
                errors.append(f"macro {macro}: {len(rows) + len(ios)} spares, "
                              f"minimum {outcome.spares} ({outcome})")
            dut._log.info(f"macro {macro}: rows {rows} ios {ios}, model {outcome}")
        elif rows or ios:
            errors.append(f"macro {macro}: spares {rows} {ios} on outcome {outcome}")
    if len(sessions) >= 2:
        retest = sessions[-1]
        first = retest.first_cycle + env.latency
        last = retest.marker.cycle + env.latency
        for rep in env.mon.reports_between(first, last):
            if rep.report.valid:
                errors.append(f"retest: slot {rep.slot} still fails {rep.report}")
                break
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Spares switch with the bank, back-to-back groups
# -----------------------------------------------------------------------------
@cocotb.test()
async def bank_switch_back_to_back(dut):
    """Slot-matched macros with opposite prior repairs, fault at the last address."""
    errors = []
    # Macro 3 has no free row, macro 11 no free I/O
    fused_rows = [10, 11, 12, 13]
    fused_ios = [20, 21, 22, 23]
    entries = [encode_entry(KIND_ROW, 3, r) for r in fused_rows]
    entries += [encode_entry(KIND_IO, 11, c) for c in fused_ios]
    env = await fresh_env(dut, entries)

    # Last operation of March C- reads word 1023 (row 255, mux 3) expecting 0
    last_io = 7
    faults_g0 = {3: [Fault(FAULT_STUCK1, *cell(255, last_io, 3))]}
    faults_g1 = {3: [Fault(FAULT_STUCK1, *cell(0, 9, 0))]}
    banks0 = await expected_banks(env, 0, faults_g0, {3: (0, 4)})
    banks1 = await expected_banks(env, 1, faults_g1, {3: (4, 0)})
    expect3 = banks0[3][1]
    expect11 = banks1[3][1]
    assert expect3.status == REPAIRED and expect3.cover[1] == {last_io}, expect3
    assert expect11.status == REPAIRED and expect11.cover[0] == {0}, expect11

    mark = env.mon.cycle
    status = await env.run(0b11, repair=True)
    sessions = [s for s in env.mon.sessions(since=mark)]
    order = [(s.group, s.first_cycle, s.marker.cycle if s.marker else None) for s in sessions]
    dut._log.info(f"sessions {order}")
    back_to_back = [b for a, b in zip(sessions, sessions[1:])
                    if a.group == 0 and b.group == 1
                    and a.marker is not None and b.first_cycle == a.marker.cycle + 1]
    if not back_to_back:
        dut._log.warning("groups 0 and 1 did not run back to back; the bank switch "
                         "was exercised with a gap")

    window3 = await env.win(3)
    window11 = await env.win(11)
    rows3, ios3 = slots_of(window3)
    rows11, ios11 = slots_of(window11)
    dut._log.info(f"macro 3 rows {rows3} ios {ios3} outcome {window3['outcome']}; "
                  f"macro 11 rows {rows11} ios {ios11} outcome {window11['outcome']}")
    if sorted(rows3) != fused_rows or ios3 != [last_io]:
        errors.append(f"macro 3 (ar=0, ac=4): rows {rows3} ios {ios3}, expected rows "
                      f"{fused_rows} and I/O {last_io}")
    if rows11 != [0] or sorted(ios11) != fused_ios:
        errors.append(f"macro 11 (ar=4, ac=0): rows {rows11} ios {ios11}, expected row 0 "
                      f"and I/Os {fused_ios}")
    if window3["outcome"] == IRR_MUST or window11["outcome"] == IRR_MUST:
        errors.append("a macro was judged against the other group's spares")
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS.PASS clear, STATUS 0x{status:x}")
    for macro in (3, 11):
        point = (255, last_io) if macro == 3 else (0, 9)
        window = window3 if macro == 3 else window11
        rows, ios = slots_of(window)
        if not covers({point}, rows, ios):
            errors.append(f"macro {macro}: fault {point} not covered")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Sessions without operations, markers one after another
# -----------------------------------------------------------------------------
@cocotb.test()
async def empty_sessions(dut):
    """BG_MASK = 0 over every group: markers only, every macro NO_FAULT."""
    errors = []
    env = await fresh_env(dut)
    await env.program(MARCH_C_MINUS, bg_mask=0)
    mark = env.mon.cycle
    status = await env.run((1 << 17) - 1, repair=False, timeout=200_000)
    sessions = env.mon.sessions(since=mark)
    groups = [s.group for s in sessions]
    gaps = [b.marker.cycle - a.marker.cycle for a, b in zip(sessions, sessions[1:])
            if a.marker and b.marker]
    dut._log.info(f"groups {groups}, marker spacing {sorted(set(gaps))}")
    if groups != list(range(17)):
        errors.append(f"sessions of groups {groups}, expected 0 to 16")
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS.PASS clear, STATUS 0x{status:x}")
    for macro in range(136):
        word = await env.win_read(macro, 0)
        outcome = (word & env.regs.WIN_STATUS_MASK) >> env.regs.WIN_STATUS_SHIFT
        if outcome != NO_FAULT:
            errors.append(f"macro {macro}: outcome {STATUS_NAMES.get(outcome)}, expected NO_FAULT")
    report_errors(dut, errors)

# =============================================================================
# test_top_path.py
# Slice test-path tests: sessions, cycle counts, faults, aborts
# =============================================================================

import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model.march_model import (
    AF_ALSO, AF_INSTEAD, CF_ANY, CF_FALL, CF_FORCE0, CF_FORCE1, CF_INVERT, CF_RISE,
    FAULT_COUPLING, FAULT_DECODER, FAULT_READ_WRITE, FAULT_STUCK0, FAULT_STUCK1,
    FAULT_TRANS_DOWN, FAULT_TRANS_UP, MARCH_C_MINUS, Element, Fault,
    decode_repair, geometry, parse_program, session_op_count, session_ops,
)
from slice_env import SliceEnv

CASES = Path(__file__).resolve().parent / "cases"
MARCH_14N = parse_program((CASES / "march_14n.txt").read_text())
DATA_GROUP = 5
TAG_GROUP = 16

RES_NO_FAULT = 1
RES_ABORTED = 7


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def ready_env(dut):
    """Environment with a valid blank image, idle, cleared macros, reset program.

    The block's state is carried over from the test before when it allows,
    because a fuse load shifts all 17 chains and costs some 21,000 cycles.
    """
    env = SliceEnv(dut)
    await env.start(keep_state=True)
    await env.ensure_ready()
    return env


def random_program(rng, ops_per_word=5):
    """Random program of 2 or 3 elements, element 0 a single write.

    The other elements share the remaining operations, so a word sees
    exactly ``ops_per_word`` operations, and every read expects the data of
    the last write. Orders are drawn from all four codes, the reserved one
    included.
    """
    count = rng.randint(2, 3)
    sizes = [1] + [1] * (count - 1)
    for _ in range(ops_per_word - count):
        sizes[rng.randrange(1, count)] += 1
    state = rng.randint(0, 1)
    elements = [Element(rng.randint(0, 1), rng.randint(0, 3), [(1, state)])]
    for size in sizes[1:]:
        # Each element opens with a read, and every read expects the last write
        ops = [(0, state)]
        for _ in range(size - 1):
            if rng.random() < 0.4:
                ops.append((0, state))
            else:
                state = rng.randint(0, 1) if rng.random() < 0.3 else 1 - state
                ops.append((1, state))
        elements.append(Element(rng.randint(0, 1), rng.randint(0, 3), ops))
    return elements


def random_fault(rng, words, bits):
    """A fault of any kind; coupling between physical neighbours."""
    rows, cols = words // 4, 4 * bits
    kind = rng.choice([FAULT_STUCK0, FAULT_STUCK1, FAULT_TRANS_UP, FAULT_TRANS_DOWN,
                       FAULT_COUPLING, FAULT_DECODER, FAULT_READ_WRITE])
    row, col = rng.randrange(1, rows - 1), rng.randrange(1, cols - 1)
    if kind == FAULT_COUPLING:
        arow, acol = rng.choice([(row - 1, col), (row + 1, col), (row, col - 1), (row, col + 1)])
        param = rng.choice([CF_RISE, CF_FALL, CF_ANY]) | rng.choice([CF_INVERT, CF_FORCE0, CF_FORCE1])
        return Fault(kind, row, col, arow, acol, param)
    if kind == FAULT_DECODER:
        return Fault(kind, row, 0, rng.randrange(rows), 0, rng.choice([AF_INSTEAD, AF_ALSO]))
    return Fault(kind, row, col)


def check_idle_fields(env, first, last, errors):
    """Requests in [first, last] outside a session carry only active=0 and group."""
    for req in env.mon.reqs:
        if first <= req.cycle <= last:
            if req.active or req.valid or req.write or req.addr or req.bg or req.inverse or req.eos or req.abort:
                errors.append(f"cycle {req.cycle}: request outside a session {req}")


def check_stream(env, session, program, bg_mask, errors):
    """Operation stream, group, active and marker of one session."""
    words, _, _ = geometry(session.group)
    expected = session_ops(program, bg_mask, words)
    if session.gaps:
        errors.append(f"group {session.group}: {len(session.gaps)} cycles without an operation, "
                      f"first at cycle {session.gaps[0]}")
    if len(session.ops) != len(expected):
        errors.append(f"group {session.group}: {len(session.ops)} operations, expected {len(expected)}")
    mismatches = 0
    for index, (req, op) in enumerate(zip(session.ops, expected)):
        got = (req.write, req.addr, req.bg, req.inverse)
        want = (op.write, op.addr, op.bg, op.inverse)
        if got != want or not req.active or req.group != session.group:
            mismatches += 1
            if mismatches <= 5:
                errors.append(f"group {session.group} op {index} cycle {req.cycle}: "
                              f"seen (w,a,bg,inv)={got} active={req.active}, expected {want}")
        if req.eos != (index == len(expected) - 1) or req.abort:
            errors.append(f"group {session.group} op {index}: eos {req.eos} abort {req.abort}")
    if mismatches > 5:
        errors.append(f"group {session.group}: {mismatches} operations differ in all")


def check_no_stray(env, first, last, allowed, errors, what):
    """No report in [first, last] other than the (cycle, slot) keys in ``allowed``."""
    for rep in env.mon.reports_between(first, last):
        if (rep.cycle, rep.slot) not in allowed:
            errors.append(f"{what}: stray report at cycle {rep.cycle} slot {rep.slot}: {rep.report}")


def check_holds(env, sessions, mark, end, errors):
    """func_hold_o: high while the group's session runs, low before and after.

    A collar sees a request ``Depth`` cycles after the engine and its marker
    is back at the engine ``L`` cycles after it left, so the hold must cover
    [first + Depth, marker + L - 1] and be low before the first operation
    and from two cycles after the marker's return. Macros of groups not in
    the run never hold.
    """
    depth, lat = env.depth, env.latency
    tested = {s.group for s in sessions}
    for session in sessions:
        for slot in range(8):
            macro = 8 * session.group + slot
            for start, stop, level in env.mon.hold_intervals(
                    macro, session.first_cycle + depth, session.marker.cycle + lat - 1):
                if level != 1:
                    errors.append(f"macro {macro}: func_hold_o {level} in cycles {start}..{stop} of its session")
                    break
            for first, last in ((mark, session.first_cycle - 1), (session.marker.cycle + lat + 2, end)):
                if first > last:
                    continue
                if any(level != 0 for _, _, level in env.mon.hold_intervals(macro, first, last)):
                    errors.append(f"macro {macro}: func_hold_o high outside its session, cycles {first}..{last}")
                    break
    for macro in range(136):
        if macro // 8 not in tested:
            if any(level != 0 for _, _, level in env.mon.hold_intervals(macro, mark, end)):
                errors.append(f"macro {macro}: func_hold_o high while another group is tested")


async def build_models(env, group, faults):
    """Inject ``faults`` (slot -> list of Fault) into ``group``; return slot -> model."""
    models = {}
    for slot, entries in faults.items():
        macro = 8 * group + slot
        for index, fault in enumerate(entries):
            await env.inject(macro, index, fault)
        models[slot] = await env.macro_model(macro, entries)
    return models


def marker_return(env, session):
    """Cycle in which the session's marker came back on any slot, or None."""
    for rep in env.mon.reports:
        if rep.cycle >= session.marker.cycle and rep.report.eos:
            return rep.cycle
    return None


async def run_sessions(env, groups, program, bg_mask, faults=None, write_program=True):
    """One RUN over ``groups`` (ascending), each session checked against the model.

    ``faults`` maps group -> slot -> list of Fault. Returns (sessions, errors).
    Checked for every session: the operation stream and its addresses,
    backgrounds and data, no bubble, the marker, every slot's reports L
    cycles after their operations, the marker's return, the length at the
    ports and in CYCLES against ``ops + L``, and no idle cycle between
    consecutive sessions. Before, between and after the sessions no report
    and no request field other than ``group`` may appear.
    """
    errors = []
    faults = faults or {}
    models = {}
    for group in groups:
        models[group] = await build_models(env, group, faults.get(group, {}))
    if write_program:
        await env.program(program, bg_mask)
    lat = env.latency
    mark = env.mon.cycle
    await env.write(env.regs.GROUP_MASK_OFFSET, sum(1 << g for g in groups))
    await env.write(env.regs.CTRL_OFFSET, 0)
    await env.command(env.regs.CMD_RUN)
    cycles_reg = {}
    for group, following in zip(groups, groups[1:]):
        # CYCLES of a session is read while the next one runs
        await env.wait_for_op(following, count=300)
        cycles_reg[group] = await env.read(env.regs.CYCLES_OFFSET)
    await env.wait_idle()
    cycles_reg[groups[-1]] = await env.read(env.regs.CYCLES_OFFSET)
    end = env.mon.cycle

    sessions = env.mon.sessions(since=mark)
    seen_groups = [(s.group, s.marker is not None and not s.aborted) for s in sessions]
    if seen_groups != [(g, True) for g in groups]:
        errors.append(f"sessions seen (group, complete): {seen_groups}, expected groups {list(groups)}")
        return sessions, errors

    check_idle_fields(env, mark, sessions[0].first_cycle - 1, errors)
    check_idle_fields(env, sessions[-1].marker.cycle + 1, end, errors)
    check_holds(env, sessions, mark, end, errors)
    check_no_stray(env, mark, sessions[0].first_cycle + lat - 1, set(), errors, "before the run")
    check_no_stray(env, sessions[-1].marker.cycle + lat + 1, end, set(), errors, "after the run")
    for index, session in enumerate(sessions):
        group = session.group
        words, _, _ = geometry(group)
        ops = session_op_count(program, bg_mask, words)
        check_stream(env, session, program, bg_mask, errors)
        errors += env.check_session_reports(session, models[group], program, bg_mask)
        if index + 1 < len(sessions) and sessions[index + 1].first_cycle != session.marker.cycle + 1:
            errors.append(f"group {group} ends at cycle {session.marker.cycle}, group "
                          f"{sessions[index + 1].group} starts at {sessions[index + 1].first_cycle}: "
                          f"idle cycles between sessions")
        returned = marker_return(env, session)
        measured = None if returned is None else returned - session.first_cycle + 1
        formula = ops + lat
        if session.marker.cycle - session.first_cycle + 1 != ops:
            errors.append(f"group {group}: marker on test_req at operation "
                          f"{session.marker.cycle - session.first_cycle + 1}, expected {ops}")
        if measured != formula:
            errors.append(f"group {group}: length at the ports {measured}, formula ops + L = {formula}")
        if cycles_reg.get(group) != formula:
            errors.append(f"group {group}: CYCLES {cycles_reg.get(group)}, formula ops + L = "
                          f"{ops} + {lat} = {formula}")
        env.dut._log.info(f"group {group}: ops {ops}, L {lat}, at the ports {measured}, "
                          f"CYCLES {cycles_reg.get(group)}, formula {formula}")
    return sessions, errors


def report_errors(dut, errors):
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


# -----------------------------------------------------------------------------
# Reset values and the first access after reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_first_access_after_reset(dut):
    """An APB access in the first cycle after the core reset completes normally.

    Also: a transfer started during the reset sees pready_o low and completes
    after the reset ends, and every register holds its reset value.
    """
    env = SliceEnv(dut)
    await env.start()
    await env.reset()
    ident, err = await env.apb_read(env.regs.ID_OFFSET)
    assert err == 0 and ident == env.regs.ID_VALUE, f"ID read {ident} err {err}"
    errors = []

    # A transfer started in reset waits for its end and then completes
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await env.cycles(2)
    pending = cocotb.start_soon(env.apb_read(env.regs.ID_OFFSET))
    for _ in range(8):
        await FallingEdge(dut.clk_i)
        if str(dut.apb_pready.value) != "0":
            errors.append(f"pready_o {dut.apb_pready.value} during the core reset")
            break
    await RisingEdge(dut.clk_i)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    released = env.mon.cycle
    ident, err = await pending
    if err != 0 or ident != env.regs.ID_VALUE or env.mon.apb[-1].cycle < released + 2:
        errors.append(f"read across the reset release: ID {ident} PSLVERR {err}, completed in cycle "
                      f"{env.mon.apb[-1].cycle}, pin released in cycle {released}")

    r = env.regs
    expected = {
        r.CTRL_OFFSET: 0x1, r.GROUP_MASK_OFFSET: 0x1FFFF, r.BG_MASK_OFFSET: 0x1,
        r.PROG_LEN_OFFSET: 0x5, r.CYCLES_OFFSET: 0, r.ERROR_OFFSET: 0, r.CMD_OFFSET: 0,
        r.IRQ_STATUS_OFFSET: 0, r.IRQ_ENABLE_OFFSET: 0, r.SUMMARY_OFFSET: 0,
    }
    for index, element in enumerate(MARCH_C_MINUS):
        expected[r.ELEM_OFFSET(index)] = element.to_word()
    for offset, value in expected.items():
        seen = await env.read(offset)
        if seen != value:
            errors.append(f"reset value of 0x{offset:04x}: 0x{seen:08x}, expected 0x{value:08x}")
    status = await env.status()
    if status & (r.STATUS_BUSY | r.STATUS_IMAGE_VALID | r.STATUS_BOOT_DONE):
        errors.append(f"STATUS after reset 0x{status:x}")
    if int(dut.bisr_done_o.value) or int(dut.bisr_pass_o.value):
        errors.append("bisr_done_o or bisr_pass_o high without boot_en_i")

    # A write as the first access after a reset without boot_en_i is taken
    await env.reset()
    err = await env.apb_write(r.CTRL_OFFSET, 0)
    if err != 0 or await env.read(r.CTRL_OFFSET) != 0:
        errors.append(f"CTRL write as the first access after reset: PSLVERR {err}")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Fault sets
# -----------------------------------------------------------------------------
def fault_set(group):
    """One macro per slot, each with its own kind of fault."""
    words, bits, _ = geometry(group)
    rows = words // 4
    last = words - 1
    mid = rows // 2
    return {
        # First word, read at the last address of the descending elements
        0: [Fault(FAULT_STUCK0, 0, 0), Fault(FAULT_STUCK1, 0, 4 * 7)],
        # Last word of the macro, first and last I/O
        1: [Fault(FAULT_STUCK1, last >> 2, 4 * (bits - 1) + 3), Fault(FAULT_STUCK0, last >> 2, 3)],
        2: [Fault(FAULT_TRANS_UP, mid, 4 * 9 + 1), Fault(FAULT_TRANS_DOWN, mid + 1, 4 * 10 + 2)],
        # Coupling between physical neighbours, across a column and across a row
        3: [Fault(FAULT_COUPLING, 17, 4 * 20 + 2, 17, 4 * 20 + 1, CF_RISE | CF_INVERT),
            Fault(FAULT_COUPLING, 40, 4 * 33 + 0, 41, 4 * 33 + 0, CF_FALL | CF_FORCE1),
            Fault(FAULT_COUPLING, 60, 4 * 2 + 3, 60, 4 * 3 + 0, CF_ANY | CF_INVERT)],
        # Address decoder, instead and also
        4: [Fault(FAULT_DECODER, 5, 0, 9, 0, AF_INSTEAD),
            Fault(FAULT_DECODER, rows - 2, 0, 30, 0, AF_ALSO)],
        # Read right after a write: seen only without a bubble at a direction change
        5: [Fault(FAULT_READ_WRITE, last >> 2, 4 * 12 + (last & 3)),
            Fault(FAULT_READ_WRITE, 0, 4 * 13)],
        # Six failing I/Os in one word: the count saturates, the first four are listed
        6: [Fault(FAULT_STUCK1, 77, 4 * io + 2) for io in (3, 10, 20, 50, bits - 2, bits - 1)],
        # Spare row and spare I/O cells, not mapped, never seen
        7: [Fault(FAULT_STUCK1, rows + 1, 4 * 5), Fault(FAULT_STUCK1, 3, 4 * (bits + 2) + 1)],
    }


def check_every_slot_reported(env, sessions, slots, errors):
    for session in sessions:
        seen = {r.slot for r in env.mon.reports_between(session.first_cycle, marker_return(env, session) or 0)
                if r.report.valid}
        for slot in slots:
            if slot not in seen:
                errors.append(f"group {session.group} slot {slot}: fault never reported")


# -----------------------------------------------------------------------------
# Exact cycle counts, operation streams and fault types
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_march_c_minus_reset_program(dut):
    """March C- from the reset program on a data group and the tag group, every fault kind."""
    env = await ready_env(dut)
    errors = []
    for index, element in enumerate(MARCH_C_MINUS):
        if await env.read(env.regs.ELEM_OFFSET(index)) != element.to_word():
            errors.append(f"ELEM[{index}] does not hold March C-")
    groups = (DATA_GROUP, TAG_GROUP)
    sessions, errs = await run_sessions(env, groups, MARCH_C_MINUS, 1,
                                        {g: fault_set(g) for g in groups}, write_program=False)
    errors += errs
    check_every_slot_reported(env, sessions, range(7), errors)

    # Word 0 is the last address of the descending elements 3 and 4, and slot 0
    # fails both of their last reads (r0 at operation 7N - 2, r1 at 9N - 2)
    if len(sessions) == 2:
        for session in sessions:
            words, _, _ = geometry(session.group)
            for index in (7 * words - 2, 9 * words - 2):
                cycle = session.first_cycle + index + env.latency
                if not [x for x in env.mon.reports_between(cycle, cycle, 0) if x.report.valid and x.report.row == 0]:
                    errors.append(f"group {session.group}: no report of the last read of a descending "
                                  f"element (operation {index})")
    report_errors(dut, errors)


@cocotb.test()
async def test_march_14n(dut):
    """The 14N algorithm of dv/tests/cases on a data group and the tag group, every fault kind."""
    env = await ready_env(dut)
    assert sum(len(e.ops) for e in MARCH_14N) == 14
    groups = (DATA_GROUP + 1, TAG_GROUP)
    sessions, errors = await run_sessions(env, groups, MARCH_14N, 1, {g: fault_set(g) for g in groups})
    check_every_slot_reported(env, sessions, range(7), errors)
    report_errors(dut, errors)


@cocotb.test()
async def test_programmed_backgrounds(dut):
    """A random program written through the registers, all four backgrounds, random faults of every kind."""
    env = await ready_env(dut)
    rng = random.Random(20261249)
    program = random_program(rng, ops_per_word=4)
    env.dut._log.info(f"program {[hex(e.to_word()) for e in program]}")
    groups = (DATA_GROUP + 2, TAG_GROUP)
    masks = {DATA_GROUP + 2: 0b0101, TAG_GROUP: 0b1010}
    faults = {}
    for group in groups:
        words, bits, _ = geometry(group)
        faults[group] = {}
        for slot in range(8):
            faults[group][slot] = [random_fault(rng, words, bits) for _ in range(3)]
    errors = []
    for group in groups:
        await env.clear_macros()
        _, errs = await run_sessions(env, (group,), program, masks[group], {group: faults[group]})
        errors += errs
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Back-to-back sessions (DR-6)
# -----------------------------------------------------------------------------
READ_FIRST = parse_program("""
    up   col r0 w1
    down col r1
""")


@cocotb.test()
async def test_back_to_back_data_tag(dut):
    """Groups 15 and 16 back to back, faults on the last reads of one and the first of the other.

    The program starts and ends with a read of word 0, so the last report of
    group 15 and the first of group 16 arrive in consecutive cycles on the
    same slots, with different I/Os.
    """
    env = await ready_env(dut)
    first_group, second_group = 15, TAG_GROUP
    _, b1, _ = geometry(first_group)
    _, b2, _ = geometry(second_group)
    # Word 0 fails the last read of group 15 and the first read of group 16
    faults = {
        first_group: {s: [Fault(FAULT_STUCK0, 0, 4 * (b1 - 40 + s)), Fault(FAULT_STUCK1, 0, 4 * (s + 1) + 1)]
                      for s in range(8)},
        second_group: {s: [Fault(FAULT_STUCK1, 0, 4 * (b2 - 1 - s)), Fault(FAULT_STUCK0, 1, 4 * (20 + s))]
                       for s in range(8)},
    }
    sessions, errors = await run_sessions(env, (first_group, second_group), READ_FIRST, 1, faults)
    if len(sessions) == 2:
        lat = env.latency
        last_first = sessions[0].marker.cycle + lat
        first_second = sessions[1].first_cycle + lat
        for slot in range(8):
            for cycle in (last_first, first_second):
                if not any(r.slot == slot and r.report.valid for r in env.mon.reports_between(cycle, cycle)):
                    errors.append(f"slot {slot}: no report at cycle {cycle}, the case lost its point")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Abort (DR-5)
# -----------------------------------------------------------------------------
SHORT = parse_program("""
    up   col w1
    down row r1 w0
""")


@cocotb.test()
async def test_abort_then_other_group(dut):
    """Abort in mid-element with faults near the abort point, then another group at once.

    The abort marker must follow the last operation with no gap, return on
    every slot L cycles later, the reports still in flight must be those of
    the model, and nothing may be reported after the marker until the next
    group's reports. The next group, fault-free, must end with NO_FAULT on
    every macro and the aborted one with ABORTED. CYCLES keeps the length of
    the last complete session.
    """
    env = await ready_env(dut)
    errors = []
    lat = env.latency
    r = env.regs
    aborted_group, next_group = 2, 3
    words, _, _ = geometry(aborted_group)

    # A complete session first, so CYCLES holds a known value
    await env.program(SHORT, 1)
    await env.run(1 << next_group)
    cycles_before = await env.read(r.CYCLES_OFFSET)
    if cycles_before != 3 * words + lat:
        errors.append(f"CYCLES {cycles_before} after a 3N session, expected {3 * words + lat}")

    # Element 1 of March C- (r0, w1) reads word a at operation 1024 + 2a
    await env.program(MARCH_C_MINUS, 1)
    abort_word = 300
    faults = {s: [Fault(FAULT_STUCK1, (abort_word - k) >> 2, 4 * (s + 3) + ((abort_word - k) & 3))
                  for k in range(6)] for s in range(8)}
    models = await build_models(env, aborted_group, faults)
    mark = env.mon.cycle
    await env.write(r.GROUP_MASK_OFFSET, 1 << aborted_group)
    await env.write(r.CTRL_OFFSET, 0)
    await env.command(r.CMD_RUN)
    await env.wait_for_op(aborted_group, count=words + 2 * abort_word - 2, poll=1)
    await env.command(r.CMD_ABORT)
    taken = env.mon.apb[-1].cycle
    if await env.apb_write(r.CMD_OFFSET, r.CMD_RUN) != 1:
        errors.append("RUN right after ABORT, while the markers are in flight, was not refused")
    status = await env.wait_idle(poll=1)
    if not status & r.STATUS_ABORTED:
        errors.append(f"STATUS.ABORTED clear after the abort, STATUS 0x{status:x}")
    if await env.read(r.CYCLES_OFFSET) != cycles_before:
        errors.append("CYCLES changed by the aborted session")

    # Immediate start of the next group
    await env.program(SHORT, 1)
    await env.write(r.GROUP_MASK_OFFSET, 1 << next_group)
    await env.command(r.CMD_RUN)
    await env.wait_idle()

    sessions = env.mon.sessions(since=mark)
    if len(sessions) != 2 or not sessions[0].aborted or sessions[1].group != next_group:
        report_errors(dut, errors + [f"sessions {[(s.group, len(s.ops), s.marker) for s in sessions]}"])
    first, second = sessions
    marker = first.marker
    if (marker.valid or not marker.eos or not marker.abort or marker.group != aborted_group
            or not marker.active or marker.write or marker.addr or marker.bg or marker.inverse):
        errors.append(f"abort marker fields {marker}")
    if marker.cycle - first.ops[-1].cycle != 1:
        errors.append(f"abort marker at cycle {marker.cycle}, last operation at {first.ops[-1].cycle}")
    if marker.cycle - taken not in (1, 2):
        errors.append(f"abort taken in cycle {taken}, marker in cycle {marker.cycle}")
    env.dut._log.info(f"abort access in cycle {taken}, last operation {first.ops[-1].cycle}, "
                      f"marker {marker.cycle}")
    if first.gaps:
        errors.append(f"aborted session had bubbles at {first.gaps[:4]}")

    # Reports of the operations issued before the abort, then the marker on every slot
    issued = len(first.ops)
    issued_ops = session_ops(MARCH_C_MINUS, 1, words)[:issued]
    expected = {}
    for slot, model in models.items():
        for index, rep in model.run(issued_ops).items():
            expected[(first.first_cycle + index + lat, slot)] = rep
    seen = {(x.cycle, x.slot): x.report for x in env.mon.reports_between(first.first_cycle, marker.cycle + lat)}
    for key in sorted(set(expected) | set(seen)):
        if key[0] == marker.cycle + lat:
            continue
        got = seen.get(key)
        if expected.get(key) != (got.failure_only() if got and got.valid else None):
            errors.append(f"aborted session cycle {key[0]} slot {key[1]}: expected {expected.get(key)}, seen {got}")
    in_flight = [k for k in expected if k[0] > taken]
    env.dut._log.info(f"{len(expected)} reports before the abort, {len(in_flight)} of them in flight")
    if not in_flight:
        errors.append("no report was in flight at the abort; the case lost its point")
    for slot in range(8):
        got = seen.get((marker.cycle + lat, slot))
        if got is None or not got.eos or not got.abort or got.valid:
            errors.append(f"slot {slot}: abort marker not returned alone at {marker.cycle + lat}, seen {got}")
    check_no_stray(env, marker.cycle + lat + 1, second.first_cycle + lat - 1, set(), errors,
                   "between the abort marker and the next session")
    check_stream(env, second, SHORT, 1, errors)
    errors += env.check_session_reports(second, {}, SHORT, 1)
    check_no_stray(env, second.marker.cycle + lat + 1, env.mon.cycle, set(), errors, "after")
    if await env.read(r.CYCLES_OFFSET) != 3 * words + lat:
        errors.append("CYCLES wrong after the session that followed the abort")
    for slot in range(8):
        outcome_aborted = (await env.win(8 * aborted_group + slot))["outcome"]
        outcome_next = (await env.win(8 * next_group + slot))["outcome"]
        if outcome_aborted != RES_ABORTED:
            errors.append(f"macro {8 * aborted_group + slot}: outcome {outcome_aborted}, expected ABORTED")
        if outcome_next != RES_NO_FAULT:
            errors.append(f"macro {8 * next_group + slot}: outcome {outcome_next}, expected NO_FAULT")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Faults in mapped spares
# -----------------------------------------------------------------------------
SPARE_CHECK = parse_program("""
    up   col w0
    up   col r0 w1
    down row r1
""")


def fuse_entry(kind, macro, addr):
    """20-bit fuse entry with odd parity over its 20 bits."""
    entry = kind | (macro << 2) | (addr << 10)
    if bin(entry).count("1") % 2 == 0:
        entry |= 1 << 19
    return entry


async def write_fuse_entries(env, entries):
    """Blank store holding ``entries`` from entry 0 up, written by the backdoor."""
    bits = 0
    for index, entry in enumerate(entries):
        bits |= entry << (20 * index)
    await env.fuse_clear()
    for word in range((20 * len(entries) + 31) // 32):
        await env.fuse_write(word, (bits >> (32 * word)) & 0xFFFFFFFF)


@cocotb.test()
async def test_faults_in_mapped_spares(dut):
    """Spare row 0 and spare I/O 0 mapped by a fuse load: their faults report logical addresses.

    Faults on the replaced row and I/O are never seen, because no access
    reaches them any more.
    """
    env = await ready_env(dut)
    group = 12
    words, bits, _ = geometry(group)
    rows = words // 4
    entries, faults = [], {}
    for slot in range(8):
        macro = 8 * group + slot
        row, io = 20 + 9 * slot, 30 + 5 * slot
        entries += [fuse_entry(1, macro, row), fuse_entry(2, macro, io)]
        faults[slot] = [
            Fault(FAULT_STUCK0, rows, 4 * (slot + 2) + 1),          # spare row 0, word 4 * row + 1
            Fault(FAULT_STUCK1, 50 + slot, 4 * bits + 2),           # spare I/O 0, word 4 * (50 + s) + 2
            Fault(FAULT_STUCK1, row, 4 * 3),                        # replaced row, never read
            Fault(FAULT_STUCK0, 60, 4 * io + 3),                    # replaced I/O, never read
        ]
    await write_fuse_entries(env, entries)
    status = await env.fuse_load()
    errors = []
    if status & env.regs.STATUS_ERROR:
        errors.append(f"fuse load of good entries ended with an error, STATUS 0x{status:x}")
    for slot in range(8):
        _, active = await env.repair_state(8 * group + slot)
        rows_on, ios_on = decode_repair(active)
        if rows_on != [(0, 20 + 9 * slot)] or ios_on != [(0, 30 + 5 * slot)]:
            errors.append(f"macro {8 * group + slot}: active repair rows {rows_on} I/Os {ios_on}")
    await env.clear_macros()
    sessions, errs = await run_sessions(env, (group,), SPARE_CHECK, 1, {group: faults})
    errors += errs
    check_every_slot_reported(env, sessions, range(8), errors)
    await env.fuse_clear()
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Core reset in mid-session
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_core_reset_mid_session(dut):
    """A core reset ends the session at once, leaves no stray report and clears the image."""
    env = await ready_env(dut)
    errors = []
    r = env.regs
    group = 4
    words, _, _ = geometry(group)
    faults = {s: [Fault(FAULT_STUCK1, 100 + s, 4 * s)] for s in range(8)}
    models = await build_models(env, group, faults)
    mark = env.mon.cycle
    await env.write(r.GROUP_MASK_OFFSET, 1 << group)
    await env.write(r.CTRL_OFFSET, 0)
    await env.command(r.CMD_RUN)
    # Slot s's fault is read at operation N + 8 * (100 + s); reset just after slot 3's read
    await env.wait_for_op(group, count=words + 8 * 103 + 2, poll=1)
    reset_at = env.mon.cycle
    await env.core_reset(cycles=3)
    await env.cycles(4 * env.latency)
    sessions = env.mon.sessions(since=mark)
    if len(sessions) != 1 or sessions[0].marker is not None:
        report_errors(dut, [f"sessions {[(x.group, len(x.ops), x.marker) for x in sessions]}"])
    session = sessions[0]
    issued = session_ops(MARCH_C_MINUS, 1, words)[:len(session.ops)]
    due = {}
    for slot, model in models.items():
        for index, rep in model.run(issued).items():
            due[(session.first_cycle + index + env.latency, slot)] = rep
    # Reports due before the reset arrive, those due after it never do
    for key, rep in due.items():
        got = [x.report.failure_only() for x in env.mon.reports_between(key[0], key[0], key[1])]
        if key[0] <= reset_at and got != [rep]:
            errors.append(f"report due at cycle {key[0]} slot {key[1]} before the reset: seen {got}")
    if not any(cycle > reset_at for cycle, _ in due):
        errors.append("no report was in flight at the reset; the case lost its point")
    # rst_ni falls in cycle reset_at + 1 and the reset takes effect at the
    # second edge after it, so the request of cycle reset_at + 2 is the last
    for req in env.mon.reqs:
        if req.cycle > reset_at + 2 and (req.active or req.valid or req.eos):
            errors.append(f"request after the reset, cycle {req.cycle}: {req}")
            break
    for rep in env.mon.reports:
        if rep.cycle > reset_at + 2:
            errors.append(f"report after the reset, cycle {rep.cycle}: {rep}")
            break
    env.dut._log.info(f"reset in cycle {reset_at + 1}, {len(session.ops)} operations issued, "
                      f"{sum(1 for c, _ in due if c > reset_at)} reports in flight")
    status = await env.status()
    if status & (r.STATUS_BUSY | r.STATUS_IMAGE_VALID):
        errors.append(f"STATUS 0x{status:x} after the core reset")
    if await env.read(r.CYCLES_OFFSET) != 0:
        errors.append("CYCLES not back to its reset value")
    # RUN is refused until the image is loaded again
    await env.command(r.CMD_RUN, expect_err=1)
    code = (await env.read(r.ERROR_OFFSET)) & r.ERROR_CODE_MASK
    if code != r.ERR_IMAGE_VALID:
        errors.append(f"ERROR.CODE {code} after RUN without an image")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Access errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_pslverr_cases(dut):
    """PSLVERR cases of the command and access rules."""
    env = SliceEnv(dut)
    await env.start()
    await env.reset()
    await env.clear_macros()
    r = env.regs
    errors = []

    async def expect(kind, offset, value=0, strb=0xF, err=1):
        if kind == "w":
            seen = await env.apb_write(offset, value, strb)
        else:
            _, seen = await env.apb_read(offset)
        if seen != err:
            errors.append(f"{kind} 0x{offset:04x} value 0x{value:x} strb 0x{strb:x}: PSLVERR {seen}, expected {err}")

    # Run and program without a valid image
    await env.write(r.IRQ_ENABLE_OFFSET, r.IRQ_ERROR | r.IRQ_DONE)
    await expect("w", r.CMD_OFFSET, r.CMD_RUN)
    error = await env.read(r.ERROR_OFFSET)
    status = await env.status()
    irq = await env.read(r.IRQ_STATUS_OFFSET)
    if error & r.ERROR_CODE_MASK != r.ERR_IMAGE_VALID or not status & r.STATUS_ERROR or not irq & r.IRQ_ERROR:
        errors.append(f"RUN without image: ERROR 0x{error:x} STATUS 0x{status:x} IRQ 0x{irq:x}")
    if status & r.STATUS_BUSY:
        errors.append("RUN without image started something")
    if not int(dut.irq_o.value):
        errors.append("irq_o low with IRQ_STATUS.ERROR enabled")
    await env.write(r.IRQ_STATUS_OFFSET, r.IRQ_ERROR)
    if (await env.read(r.IRQ_STATUS_OFFSET)) & r.IRQ_ERROR:
        errors.append("IRQ_STATUS.ERROR not cleared by writing one")
    await expect("w", r.CMD_OFFSET, r.CMD_FUSE_PROGRAM)
    if (await env.read(r.ERROR_OFFSET)) & r.ERROR_CODE_MASK != r.ERR_IMAGE_VALID:
        errors.append("FUSE_PROGRAM without image: ERROR.CODE not IMAGE_VALID")

    # Unknown codes change nothing
    status = await env.status()
    error = await env.read(r.ERROR_OFFSET)
    for code in (0, 5, 7, 0xF, 0xFFFFFFFF):
        await expect("w", r.CMD_OFFSET, code)
    if await env.status() != status or await env.read(r.ERROR_OFFSET) != error:
        errors.append("an unknown command code changed STATUS or ERROR")

    # Abort while idle
    await expect("w", r.CMD_OFFSET, r.CMD_ABORT, err=0)
    if (await env.status()) & (r.STATUS_BUSY | r.STATUS_ABORTED):
        errors.append("ABORT while idle had an effect")

    # Read-only registers and the window
    for offset in (r.ID_OFFSET, r.STATUS_OFFSET, r.ERROR_OFFSET, r.CYCLES_OFFSET, r.SUMMARY_OFFSET,
                   r.WIN_OFFSET(0, 0), r.WIN_OFFSET(135, 7)):
        before = await env.read(offset)
        await expect("w", offset, 0xFFFFFFFF)
        after = await env.read(offset)
        if offset != r.STATUS_OFFSET and after != before:
            errors.append(f"write to read-only 0x{offset:04x} changed it")

    # Unmapped offsets, read and write
    for offset in (0x0030, 0x00FC, r.ELEM_OFFSET(16), 0x1000, r.WIN_OFFSET(136, 0), 0x3FFC):
        await expect("r", offset)
        await expect("w", offset, 0x1)

    # Partial strobes change nothing
    for strb in (0x1, 0x7, 0x0, 0xE):
        await expect("w", r.BG_MASK_OFFSET, 0xF, strb=strb)
    if await env.read(r.BG_MASK_OFFSET) != 1:
        errors.append("a partial-strobe write changed BG_MASK")

    # Protected writes while busy
    await env.command(r.CMD_FUSE_LOAD)
    if (await env.read(r.ERROR_OFFSET)) != 0:
        errors.append("ERROR not cleared when FUSE_LOAD was accepted")
    protected = {r.CTRL_OFFSET: 0, r.GROUP_MASK_OFFSET: 0x3, r.BG_MASK_OFFSET: 0xF,
                 r.PROG_LEN_OFFSET: 0x1, r.ELEM_OFFSET(3): 0x123, r.ELEM_OFFSET(15): 0x77}
    before = {offset: await env.read(offset) for offset in protected}
    if not (await env.status()) & r.STATUS_BUSY:
        errors.append("BUSY not set during FUSE_LOAD")
    for code in (r.CMD_RUN, r.CMD_FUSE_LOAD, r.CMD_FUSE_PROGRAM):
        await expect("w", r.CMD_OFFSET, code)
    for offset, value in protected.items():
        await expect("w", offset, value)
    await expect("w", r.IRQ_ENABLE_OFFSET, r.IRQ_DONE, err=0)
    still_busy = (await env.status()) & r.STATUS_BUSY
    if not still_busy:
        errors.append("FUSE_LOAD finished before the busy checks ended; the checks are void")
    for offset, value in before.items():
        if await env.read(offset) != value:
            errors.append(f"refused write changed 0x{offset:04x}")
    status = await env.wait_idle()
    if not status & r.STATUS_DONE or not status & r.STATUS_IMAGE_VALID:
        errors.append(f"STATUS 0x{status:x} after FUSE_LOAD")
    if not (await env.read(r.IRQ_STATUS_OFFSET)) & r.IRQ_DONE or not int(dut.irq_o.value):
        errors.append("IRQ_STATUS.DONE or irq_o not set after FUSE_LOAD")

    # The first run after the reset and the load
    _, errs = await run_sessions(env, (4,), SHORT, 1)
    errors += errs
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Boot (DR-7)
# -----------------------------------------------------------------------------
async def boot_program_write_refused(dut):
    """With boot_en_i high, a program write in the first cycle after reset is refused."""
    env = SliceEnv(dut)
    await env.start()
    await env.fuse_clear()
    await env.clear_macros()
    r = env.regs
    errors = []
    mark = env.mon.cycle
    await env.reset(boot_en=1)
    err = await env.apb_write(r.ELEM_OFFSET(0), 0x0000_0D09)
    if err != 1:
        errors.append(f"ELEM[0] write in the first cycle after reset: PSLVERR {err}, expected 1")
    await env.write(r.GROUP_MASK_OFFSET, 0x1, expect_err=1)
    status = await env.wait_idle(timeout=3_000_000, poll=512)
    env.dut._log.info(f"boot ended at cycle {env.mon.cycle}, STATUS 0x{status:x}")
    if not int(dut.bisr_done_o.value) or not int(dut.bisr_pass_o.value):
        errors.append(f"bisr_done_o {dut.bisr_done_o.value} bisr_pass_o {dut.bisr_pass_o.value}")
    if not status & r.STATUS_BOOT_DONE or not status & r.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} after boot")
    if await env.read(r.ELEM_OFFSET(0)) != MARCH_C_MINUS[0].to_word():
        errors.append("ELEM[0] changed by the refused write")
    sessions = env.mon.sessions(since=mark)
    if [s.group for s in sessions] != list(range(17)):
        errors.append(f"boot sessions {[s.group for s in sessions]}, expected groups 0 to 16")
    for session in sessions:
        check_stream(env, session, MARCH_C_MINUS, 1, errors)
    lat = env.latency
    if any(r.report.valid for r in env.mon.reports if r.cycle >= mark):
        errors.append("fail reports during a boot of fault-free macros")
    cycles = await env.read(r.CYCLES_OFFSET)
    if cycles != 10 * 2048 + lat:
        errors.append(f"CYCLES {cycles} after boot, expected {10 * 2048 + lat}")
    report_errors(dut, errors)


# The boot runs March C- on all 17 groups, some 210,000 cycles, so it is
# registered in the depth-1 suite only.
if int(cocotb.top.Depth.value) == 1:
    test_boot_program_write_refused = cocotb.test()(boot_program_write_refused)

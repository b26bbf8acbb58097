# =============================================================================
# test_top_review.py
# Abort at a session boundary and cut fuse entries
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from model import repair_model as rm
from model.collect_model import ABORTED, NOT_RUN, NO_FAULT, STATUS_NAMES, Report, run_bank
from model.march_model import (
    FAULT_STUCK0, FAULT_STUCK1, Fault, geometry, parse_program, session_ops)
from slice_env import SliceEnv

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------
# The last operation reads word N - 1, so a stuck-at-0 there is reported
# only by the session's last operation
BOUNDARY_PROGRAM = parse_program("""
    up col w0
    up col r0 w1
    up col r1
""")

FUSE_PROGRAM_TEST = parse_program("""
    up col w1
    up col r1
""")

RUN_TIMEOUT = 400_000


def sa0(row, io, mux=0):
    return Fault(FAULT_STUCK0, row, 4 * io + mux)


def sa1(row, io, mux=0):
    return Fault(FAULT_STUCK1, row, 4 * io + mux)


def name(code):
    return STATUS_NAMES.get(code, str(code))


def report(dut, problems, limit=30):
    for line in problems[:limit]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# -----------------------------------------------------------------------------
# Raw APB write
# -----------------------------------------------------------------------------
async def timed_write(env, offset, data):
    """APB write whose setup phase is the present cycle; returns (access cycle, PSLVERR).

    The bus host adds its own phase alignment, so the abort is driven on the
    pins here to place its access phase on an exact cycle. The access cycle is
    the first cycle of the access phase, in which the write is performed. Call
    at a falling edge with the host idle.
    """
    dut = env.dut
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = offset
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    access = env.mon.cycle
    while True:
        await Timer(1, unit="ps")
        if str(dut.apb_pready.value) == "1":
            break
        await FallingEdge(dut.clk_i)
    err = dut.apb_pslverr.value
    err = int(err) if err.is_resolvable else -1
    await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    return access, err


async def until_cycle(env, cycle):
    """Return at the falling edge inside ``cycle``."""
    dut = env.dut
    ahead = cycle - env.mon.cycle - 3
    assert ahead > -3, f"cycle {cycle} already past (now {env.mon.cycle})"
    if ahead > 0:
        await ClockCycles(dut.clk_i, ahead)
    while True:
        await FallingEdge(dut.clk_i)
        if env.mon.cycle >= cycle:
            assert env.mon.cycle == cycle, f"overshot cycle {cycle}"
            return


# =============================================================================
# Abort at a session boundary
# =============================================================================
# Group 0: faults at the last address, reported with the session's marker,
# and faults earlier in the session
FIRST_FAULTS = {
    0: [sa0(255, 10, 3)],
    1: [sa0(255, 20, 3), sa0(255, 21, 3)],
    3: [sa1(100, 5, 0)],
    5: [sa1(255, 7, 3), sa0(255, 8, 3)],
}
# Group 1: faults that a completed session would report
SECOND_FAULTS = {
    0: [sa1(0, 3, 0)],
    2: [sa0(255, 30, 3)],
    6: [sa1(50, 60, 1)],
}


async def prime_outcomes(env):
    """Sessions of groups 0 and 1 with no background, so every outcome is NO_FAULT.

    A fresh outcome is then told apart from one left by the run before.
    """
    r = env.regs
    await env.write(r.BG_MASK_OFFSET, 0)
    await env.run(0b11, repair=False, timeout=RUN_TIMEOUT)
    await env.write(r.BG_MASK_OFFSET, 1)
    problems = []
    for macro in range(16):
        outcome = (await env.win(macro))["outcome"]
        if outcome != NO_FAULT:
            problems.append(f"macro {macro}: outcome {name(outcome)} after a run with "
                            "BG_MASK = 0, expected NO_FAULT")
    return problems


def expected_outcome(model, ops):
    reports = model.run(ops)
    stream = [Report(True, rep.row, rep.count, tuple(rep.ios[:min(rep.count, 4)]))
              for _, rep in sorted(reports.items())]
    stream.append(Report.marker())
    return run_bank(stream, 4, 4).outcome(), reports


async def abort_at_boundary(dut, offset):
    """RUN over groups 0 and 1, abort marker ``offset`` cycles after group 1's first op is due.

    ``offset`` below zero puts the abort before group 0's last operation.
    """
    env = SliceEnv(dut)
    await env.start(keep_state=True)
    await env.ensure_ready()
    r = env.regs
    lat = env.latency
    problems = []
    await env.program(BOUNDARY_PROGRAM, 1)
    await env.write(r.IRQ_STATUS_OFFSET, 0x7)
    problems += await prime_outcomes(env)
    cycles_before = await env.read(r.CYCLES_OFFSET)

    # Faults and expected outcomes
    await env.clear_macros()
    words, _, _ = geometry(0)
    ops = session_ops(BOUNDARY_PROGRAM, 1, words)
    count = len(ops)
    models = {}
    outcomes = {}
    last_reports = {}
    for slot, faults in FIRST_FAULTS.items():
        await env.inject_all({slot: faults})
        models[slot] = await env.macro_model(slot, faults)
        probe = await env.macro_model(slot, faults)
        probe.idle()
        outcomes[slot], reports = expected_outcome(probe, ops)
        last_reports[slot] = reports.get(count - 1)
    assert last_reports[0] and last_reports[1] and last_reports[5], "no fault at the last op"
    for slot, faults in SECOND_FAULTS.items():
        await env.inject_all({8 + slot: faults})

    # Run, then the abort placed on the boundary
    mark = env.mon.cycle
    await env.write(r.GROUP_MASK_OFFSET, 0b11)
    await env.write(r.CTRL_OFFSET, 0)
    await env.command(r.CMD_RUN)
    await env.wait_for_op(0, count=1, poll=1)
    first = [s for s in env.mon.sessions(since=mark) if s.group == 0][0].first_cycle
    second_due = first + count
    await until_cycle(env, second_due + offset - 3)
    access, err = await timed_write(env, r.CMD_OFFSET, r.CMD_ABORT)
    if err != 0:
        problems.append(f"ABORT in cycle {access}: PSLVERR {err}")
    status = await env.wait_idle(RUN_TIMEOUT, poll=16)
    dut._log.info(f"offset {offset}: group 0 first op {first}, group 1 due {second_due}, "
                  f"ABORT access phase {access}, STATUS 0x{status:x}")

    # Abort marker on the request and its return on every slot
    sessions = env.mon.sessions(since=mark)
    dut._log.info("sessions " + str([(s.group, s.first_cycle, len(s.ops),
                                      s.marker.cycle if s.marker else None, s.aborted)
                                     for s in sessions]))
    markers = [q for q in env.mon.reqs if q.cycle > access and q.eos and q.abort]
    if not markers:
        report(dut, problems + ["no abort marker on test_req_o"])
    marker = markers[0]
    if marker.cycle != access + 2:
        problems.append(f"abort marker in cycle {marker.cycle}, expected {access + 2} "
                        f"(two cycles after the access phase in {access})")
    if marker.valid or not marker.active:
        problems.append(f"abort marker fields {marker}")
    back = env.mon.reports_between(marker.cycle + lat, marker.cycle + lat)
    slots = sorted(x.slot for x in back if x.report.eos and x.report.abort and not x.report.valid)
    if slots != list(range(8)):
        problems.append(f"abort marker back on slots {slots} in cycle {marker.cycle + lat}")

    # Group 0's stream up to the abort
    zero = [s for s in sessions if s.group == 0][0]
    ones = [s for s in sessions if s.group == 1 and s.ops]
    complete = offset >= 0
    if complete:
        if zero.aborted or zero.marker is None or len(zero.ops) != count:
            problems.append(f"group 0: {len(zero.ops)} ops, marker {zero.marker}, expected "
                            f"{count} ops and its own marker")
        else:
            problems += env.check_session_reports(zero, models, BOUNDARY_PROGRAM, 1)
            if zero.marker.cycle + lat <= access:
                problems.append(f"group 0's marker was back in cycle {zero.marker.cycle + lat}, "
                                f"before the abort in {access}: the case lost its point")
    elif len(zero.ops) != count + offset:
        problems.append(f"group 0: {len(zero.ops)} ops before the abort, expected {count + offset}")
    if offset > 0:
        if not ones or ones[0].first_cycle != second_due:
            problems.append(f"group 1 first op in cycle "
                            f"{ones[0].first_cycle if ones else None}, expected {second_due}")
        elif len(ones[0].ops) != offset:
            problems.append(f"group 1: {len(ones[0].ops)} ops before the abort, expected {offset}")
    for session in sessions:
        if session.group == 1 and session.ops and session.ops[0].cycle > marker.cycle + 1 \
                and (len(session.ops) > 1 or not session.aborted):
            problems.append(f"group 1 session from cycle {session.first_cycle} after the abort: "
                            f"{len(session.ops)} ops, aborted {session.aborted}")

    # Outcomes
    for slot in range(8):
        window = await env.win(slot)
        enabled = [w for w in window["rows"] + window["ios"] if w[0]]
        if complete:
            want = outcomes[slot].status if slot in outcomes else NO_FAULT
            allowed = {want}
        else:
            allowed = {ABORTED}
        if window["outcome"] not in allowed:
            model = outcomes.get(slot, "NO_FAULT")
            problems.append(f"macro {slot}: outcome {name(window['outcome'])}, expected "
                            f"{'/'.join(name(a) for a in sorted(allowed))} (model {model})")
        if enabled:
            problems.append(f"macro {slot}: slots enabled with REPAIR_EN clear: {enabled}")
    for slot in range(8):
        window = await env.win(8 + slot)
        allowed = {ABORTED} if offset >= 0 else {ABORTED, NOT_RUN}
        if window["outcome"] not in allowed:
            problems.append(f"macro {8 + slot}: outcome {name(window['outcome'])}, expected "
                            f"{'/'.join(name(a) for a in sorted(allowed))}")
        if any(w[0] for w in window["rows"] + window["ios"]):
            problems.append(f"macro {8 + slot}: slots enabled with REPAIR_EN clear")

    # Status and the session length
    if status & r.STATUS_BUSY or not status & r.STATUS_DONE:
        problems.append(f"STATUS 0x{status:x}: BUSY set or DONE clear")
    if not status & r.STATUS_ABORTED:
        problems.append(f"STATUS 0x{status:x}: ABORTED clear")
    if status & r.STATUS_PASS:
        problems.append(f"STATUS 0x{status:x}: PASS set after an abort")
    cycles = await env.read(r.CYCLES_OFFSET)
    want_cycles = count + lat if complete else cycles_before
    if cycles != want_cycles:
        problems.append(f"CYCLES {cycles}, expected {want_cycles}")
    report(dut, problems)


@cocotb.test()
async def abort_before_last_op(dut):
    """Abort three cycles before group 0's last operation is due."""
    await abort_at_boundary(dut, -3)


@cocotb.test()
async def abort_as_next_group_starts(dut):
    """Abort marker in the cycle group 1's first operation is due."""
    await abort_at_boundary(dut, 0)


@cocotb.test()
async def abort_taken_at_next_group_start(dut):
    """Abort taken in the cycle group 1 starts, marker after its first operation."""
    await abort_at_boundary(dut, 1)


@cocotb.test()
async def abort_after_next_group_start(dut):
    """Group 0's markers still in flight when group 1 is aborted five cycles in."""
    await abort_at_boundary(dut, 5)


# =============================================================================
# Core reset during fuse programming
# =============================================================================
CUT_MACRO = 3
CUT_ROW = 37
SECOND_ROW = 90


class ProgramPort:
    """Acknowledged fuse program requests, in order."""

    def __init__(self, env):
        self.env = env
        self.acked = []
        self.pending = None

    async def next_ack(self, limit=20_000):
        """Wait for the next acknowledge; returns (word, data)."""
        dut = self.env.dut
        for _ in range(limit):
            await FallingEdge(dut.clk_i)
            if str(dut.fuse_pg_req_o.value) == "1" and self.pending is None:
                self.pending = (int(dut.fuse_pg_addr_o.value), int(dut.fuse_pg_data_o.value))
            if str(dut.fuse_pg_ack_o.value) == "1" and self.pending is not None:
                done, self.pending = self.pending, None
                self.acked.append(done)
                return done
        raise AssertionError(f"no fuse program acknowledge within {limit} cycles")


async def core_reset_now(env, cycles=3):
    """Core reset asserted now, or held, and released as ``SliceEnv.reset`` does."""
    dut = env.dut
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 4)


async def store_words(env):
    return [await env.fuse_read(word) for word in range(rm.FUSE_WORDS)]


async def check_image(env, image, macros, problems, what):
    for macro in macros:
        for word in range(8):
            got = await env.win_read(macro, word)
            want = image.window(macro, word)
            if got != want:
                problems.append(f"{what}: macro {macro} window word {word} 0x{got:08x}, "
                                f"model 0x{want:08x}")
    for macro in range(8):
        _, active = await env.repair_state(macro)
        if active != image.register(macro):
            problems.append(f"{what}: macro {macro} active repair 0x{active:019x}, model "
                            f"0x{image.register(macro):019x}")


async def make_repair(env, image, row=CUT_ROW):
    """Run group 0 with repair so that macro CUT_MACRO gets ``row`` in a new, unfused slot."""
    await env.clear_macros()
    await env.inject_all({CUT_MACRO: [sa0(row, 11), sa0(row, 12)]})
    status = await env.run(1, repair=True, timeout=RUN_TIMEOUT)
    # The retest is the macro's last session, so it ends as NO_FAULT
    image.apply(CUT_MACRO, rows=[row])
    for macro in range(8):
        image.macros[macro].outcome = rm.RES_NO_FAULT
    problems = []
    if not status & env.regs.STATUS_PASS:
        problems.append(f"repair run: STATUS 0x{status:08x} without PASS")
    await check_image(env, image, range(8), problems, "repair run")
    return problems


async def cut_programming(env, image, store, cut):
    """FUSE_PROGRAM with a core reset after the acknowledge of the ``cut`` request.

    ``cut`` is "body" (last body request of the first entry) or "kind".
    Returns (problems, index of the entry written).
    """
    dut = env.dut
    problems = []
    planned = rm.fuse_program(image.copy(), store.copy())
    index = planned.entries[0][0]
    steps = [q for q in planned.requests if q[0] == index]
    if cut == "body":
        stop = max(k for k, q in enumerate(steps) if q[1] == "body")
    else:
        stop = next(k for k, q in enumerate(steps) if q[1] == "kind")
    port = ProgramPort(env)

    # The reset is asserted in the cycle that shows the acknowledge, so no
    # later request of the entry can complete
    async def watch():
        while len(port.acked) <= stop:
            await port.next_ack()
        dut.rst_ni.value = 0

    task = cocotb.start_soon(watch())
    await env.command(env.regs.CMD_FUSE_PROGRAM)
    await task
    for position, got in enumerate(port.acked):
        want = steps[position]
        if got != (want[2], want[3]):
            problems.append(f"entry {index} request {position}: word {got[0]} data "
                            f"0x{got[1]:08x}, expected the {want[1]} request: word {want[2]} "
                            f"data 0x{want[3]:08x}")
    await core_reset_now(env)
    dut._log.info(f"cut after {cut}: requests acknowledged {[(w, hex(d)) for w, d in port.acked]}")
    for word, data in port.acked:
        store.program(word, data)
    return problems, index


async def reload_and_check(env, image, store, problems, what, macros=range(rm.NUM_MACROS)):
    r = env.regs
    status = await env.status()
    if status & (r.STATUS_BUSY | r.STATUS_IMAGE_VALID | r.STATUS_ERROR | r.STATUS_DONE):
        problems.append(f"{what}: STATUS 0x{status:08x} after the core reset")
    words = await store_words(env)
    for word, (got, want) in enumerate(zip(words, store.words)):
        if got != want:
            problems.append(f"{what}: fuse word {word} 0x{got:08x}, model 0x{want:08x}")
    await env.program(FUSE_PROGRAM_TEST, 1)
    load = image.fuse_load(store)
    status = await env.fuse_load(RUN_TIMEOUT)
    value = await env.read(r.ERROR_OFFSET)
    code = value & r.ERROR_CODE_MASK
    entry = (value & r.ERROR_ENTRY_MASK) >> r.ERROR_ENTRY_SHIFT
    want = (load.error, load.first_bad or 0)
    if (code, entry if code else 0) != want:
        problems.append(f"{what}: ERROR.CODE {code} ENTRY {entry}, model {want} "
                        f"(bad entries {load.bad})")
    if bool(status & r.STATUS_ERROR) != bool(load.error) or not status & r.STATUS_IMAGE_VALID:
        problems.append(f"{what}: STATUS 0x{status:08x} after the load")
    await check_image(env, image, macros, problems, what)
    return load


@cocotb.test()
async def reset_between_body_and_kind(dut):
    """Core reset after an entry's body, then after the kind request of two more, with reloads."""
    env = SliceEnv(dut)
    await env.start()
    await env.clear_macros()
    await env.fuse_clear()
    await env.reset()
    await env.cycles(4)
    await env.program(FUSE_PROGRAM_TEST, 1)
    problems = []
    image = rm.RepairImage()
    store = rm.FuseStore()
    image.fuse_load(store)
    await env.fuse_load(RUN_TIMEOUT)

    # Entry 0 lies in word 0: reset after its body, before its kind bits
    problems += await make_repair(env, image)
    assert not rm.straddles(0)
    cut_problems, index = await cut_programming(env, image, store, "body")
    problems += cut_problems
    if index != 0:
        problems.append(f"model appends at entry {index}, expected 0")
    verdict, reason = rm.check_entry(store.get_entry(0))
    dut._log.info(f"entry 0 after the cut: 0x{store.get_entry(0):05x}, {verdict} {reason}")
    load = await reload_and_check(env, image, store, problems, "cut after the body")
    if (load.first_bad, verdict) != (0, "bad"):
        problems.append(f"model: entry 0 {verdict}, first bad {load.first_bad}")
    if any(s.en for s in image.macros[CUT_MACRO].rows):
        problems.append("model: a slot was filled from the cut entry")

    # Entry 1, in words 0 and 1: reset once its kind request is acknowledged
    problems += await make_repair(env, image)
    cut_problems, index = await cut_programming(env, image, store, "kind")
    problems += cut_problems
    verdict, reason = rm.check_entry(store.get_entry(index))
    dut._log.info(f"entry {index} after the cut: 0x{store.get_entry(index):05x}, {verdict}")
    if verdict != "good":
        problems.append(f"entry {index} with its kind bits blown reads {verdict} {reason}")
    load = await reload_and_check(env, image, store, problems, "cut after the kind", range(8))
    row = image.macros[CUT_MACRO].rows[0]
    if (row.en, row.addr, row.fused) != (True, CUT_ROW, True):
        problems.append(f"model: macro {CUT_MACRO} row slot 0 {row} after the reload")

    # Entry 2 lies in word 1: reset once its kind request is acknowledged
    problems += await make_repair(env, image, SECOND_ROW)
    cut_problems, index = await cut_programming(env, image, store, "kind")
    problems += cut_problems
    if index != 2 or rm.straddles(index):
        problems.append(f"model appends at entry {index}, expected the single-word entry 2")
    verdict, reason = rm.check_entry(store.get_entry(index))
    dut._log.info(f"entry {index} after the cut: 0x{store.get_entry(index):05x}, {verdict}")
    if verdict != "good":
        problems.append(f"entry {index} with its kind bits blown reads {verdict} {reason}")
    await reload_and_check(env, image, store, problems, "cut after the kind of entry 2", range(8))
    row = image.macros[CUT_MACRO].rows[1]
    if (row.en, row.addr, row.fused) != (True, SECOND_ROW, True):
        problems.append(f"model: macro {CUT_MACRO} row slot 1 {row} after the reload")
    report(dut, problems)

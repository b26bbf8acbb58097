# =============================================================================
# test_top_sched.py
# Failed preparation, marker-only session and abort against retests
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model import repair_model as rm
from model.collect_model import NO_FAULT, REPAIRED, STATUS_NAMES
from model.march_model import (
    FAULT_STUCK1, MARCH_C_MINUS, Element, Fault, geometry, session_ops)
from model.run_model import CUT, HELD, MAYBE, NORMAL, RETEST_AFTER, RunModel
from slice_env import SliceEnv
from test_top_abort import check_sessions, check_stray, check_windows, timed_access, write_at

DATA_GROUPS = 16
TAG_GROUP = 16

# Watchdog of every command, in cycles. The longest run here is four
# sessions of 2,048 operations with two chain updates between them.
RUN_LIMIT = 60_000
LOAD_LIMIT = 60_000
BOOT_LIMIT = 600_000

# up, column fast, {w0, r0}
WRITE_READ = [Element(0, 1, [(1, 0), (0, 0)])]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def name(code):
    return STATUS_NAMES.get(code, str(code))


def report(dut, problems, limit=40):
    for line in problems[:limit]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def stuck(row, io, mux):
    return Fault(FAULT_STUCK1, row, 4 * io + mux)


def must_repair_word(rng, row, ios=6, group=0):
    """Stuck-at-1 cells on ``ios`` I/Os of one word of ``row``, so the row is must-repair."""
    mux = rng.randrange(4)
    return [stuck(row, io, mux) for io in sorted(rng.sample(range(geometry(group)[1]), ios))]


def single_cells(rng, count):
    """A few stuck-at-1 cells on distinct rows, for runs without repair."""
    rows = rng.sample(range(250), count)
    return [stuck(row, rng.randrange(geometry(0)[1]), rng.randrange(4)) for row in rows]


class ChainWatch:
    """Shift cycles and update strobes of every repair chain, sampled each cycle."""

    def __init__(self, env):
        self.env = env
        self.shifts = [0] * rm.NUM_GROUPS
        self.last_shift = [None] * rm.NUM_GROUPS
        self.updates = []
        cocotb.start_soon(self._run())

    def clear(self):
        self.shifts = [0] * rm.NUM_GROUPS
        self.last_shift = [None] * rm.NUM_GROUPS
        self.updates = []

    def updated(self, group, since=0):
        return [cycle for cycle, g in self.updates if g == group and cycle >= since]

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk_i)
            shift = dut.rep_shift_o.value
            update = dut.rep_update_o.value
            if not shift.is_resolvable or not update.is_resolvable:
                continue
            shift = shift.to_unsigned()
            update = update.to_unsigned()
            if not shift and not update:
                continue
            cycle = self.env.mon.cycle
            for group in range(rm.NUM_GROUPS):
                if (shift >> group) & 1:
                    self.shifts[group] += 1
                    self.last_shift[group] = cycle
                if (update >> group) & 1:
                    self.updates.append((cycle, group))


async def start_bench(dut, flip=0, faults=None, bench=None):
    """Reset, blank fuse store, faults, and a FUSE_LOAD with ``flip`` on the chain returns.

    ``bench`` is the (env, chain watch) pair of an earlier call in the same
    test, else both are started. Returns (env, chain watch, STATUS and ERROR
    after the load).
    """
    if bench is None:
        env = SliceEnv(dut)
        await env.start()
        watch = ChainWatch(env)
    else:
        env, watch = bench
    await env.clear_macros()
    await env.fuse_clear()
    await env.reset()
    watch.clear()
    await FallingEdge(dut.clk_i)
    dut.chain_flip_i.value = flip
    if faults:
        await env.inject_all(faults)
    await env.command(env.regs.CMD_FUSE_LOAD)
    polls = await wait_idle(env, LOAD_LIMIT, "FUSE_LOAD")
    error = await env.read(env.regs.ERROR_OFFSET)
    return env, watch, polls[-1][1], error


async def wait_idle(env, limit, what):
    """Poll STATUS every few cycles until BUSY clears; fail a hang after ``limit`` cycles.

    Returns [(cycle, STATUS, irq_o)] of every read, the last with BUSY clear.
    """
    polls = []
    start = env.mon.cycle
    await FallingEdge(env.dut.clk_i)
    while True:
        cycle, _, status, irq = await timed_access(env, 0, env.regs.STATUS_OFFSET)
        polls.append((cycle, status, irq))
        if status is None or not status & env.regs.STATUS_BUSY:
            return polls
        if cycle - start > limit:
            error = await env.read(env.regs.ERROR_OFFSET)
            raise AssertionError(f"{what}: hang, BUSY still set {cycle - start} cycles after "
                                 f"the command (STATUS 0x{status:08x}, ERROR 0x{error:08x})")
        await FallingEdge(env.dut.clk_i)


async def start_run(env, group_mask, repair, enable, bg_mask=1, program=WRITE_READ):
    """Program, masks, CTRL and interrupts, then RUN; returns the cycle before the write."""
    r = env.regs
    await env.program(program, bg_mask)
    await env.write(r.GROUP_MASK_OFFSET, group_mask)
    await env.write(r.CTRL_OFFSET, r.CTRL_REPAIR_EN if repair else 0)
    await env.write(r.IRQ_ENABLE_OFFSET, enable)
    await env.write(r.IRQ_STATUS_OFFSET, 0x7)
    await FallingEdge(env.dut.clk_i)
    mark = env.mon.cycle
    await env.command(r.CMD_RUN)
    return mark


async def next_op(env, since, limit):
    """Cycle of the first operation at or after ``since``, or None within ``limit`` cycles."""
    index = 0
    while env.mon.cycle < since + limit:
        reqs = env.mon.reqs
        for req in reqs[index:]:
            if req.cycle >= since and req.valid:
                return req.cycle
        index = len(reqs)
        await FallingEdge(env.dut.clk_i)
    return None


def settle_seen(env, model, observed, problems):
    """Settle the model's after-abort sessions from the sessions seen beyond its fixed ones."""
    lat = env.latency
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
        if back is not None and got.first_cycle <= back:
            problems.append(f"group {session.group}: first request in cycle {got.first_cycle}, "
                            f"before the abort marker was back in cycle {back}")
        seen[index] = (got.first_cycle if got.ops else None, len(got.ops),
                       got.marker.cycle if got.marker else None,
                       got.marker.abort if got.marker else 0)
        if got.marker is not None and got.marker.abort:
            back = got.marker.cycle + lat
        got = next(extras, None)
    if got is not None:
        problems.append(f"session of group {got.group} from cycle {got.first_cycle} that the "
                        "model does not hold")
    problems += model.settle(seen)


def fill_starts(model, observed):
    """Starts that the model leaves open, taken from the sessions seen in the same order."""
    for want, seen in zip(model.appeared(), observed):
        if want.start is None and want.group == seen.group:
            want.start = seen.first_cycle
            if want.fate == NORMAL:
                want.marker = want.last


async def check_end(env, model, polls, enable, before, problems, what):
    """BUSY, DONE and irq_o at the end, then STATUS, ERROR, IRQ_STATUS, SUMMARY and CYCLES.

    ``before`` holds (CYCLES, STATUS.GROUP) read before the run.
    """
    r = env.regs
    last_back = model.last_return()
    for cycle, status, irq in polls[:-1]:
        if status is None or status & r.STATUS_DONE or irq != 0:
            problems.append(f"{what}: STATUS 0x{status or 0:08x} and irq_o {irq} in cycle {cycle} "
                            "while busy")
    cycle, status, irq = polls[-1]
    if last_back is not None and cycle <= last_back:
        problems.append(f"{what}: BUSY clear in cycle {cycle}, the last marker is back in cycle "
                        f"{last_back}")
    want_irq = int(bool(model.irq_status() & enable))
    if status is None or not status & r.STATUS_DONE or irq != want_irq:
        problems.append(f"{what}: STATUS 0x{status or 0:08x} and irq_o {irq} in cycle {cycle}, the "
                        f"first read with BUSY clear, expected DONE set and irq_o {want_irq} with "
                        f"IRQ_ENABLE 0x{enable:x}")
    cycles_before, group_before = before
    group = model.last_group(group_before)
    want = r.STATUS_IMAGE_VALID | r.STATUS_DONE | (group << r.STATUS_GROUP_SHIFT)
    want |= r.STATUS_ABORTED if model.aborted() else 0
    want |= r.STATUS_PASS if model.passed() else 0
    want |= r.STATUS_ERROR if model.error() else 0
    status = await env.read(r.STATUS_OFFSET)
    if status != want:
        problems.append(f"{what}: STATUS 0x{status:08x}, expected 0x{want:08x}")
    error = await env.read(r.ERROR_OFFSET)
    if error != model.error():
        problems.append(f"{what}: ERROR 0x{error:08x}, expected code {model.error()}")
    irq_status = await env.read(r.IRQ_STATUS_OFFSET)
    if irq_status != model.irq_status():
        problems.append(f"{what}: IRQ_STATUS 0x{irq_status:x}, expected 0x{model.irq_status():x}")
    summary = await env.read(r.SUMMARY_OFFSET)
    if summary != model.summary():
        problems.append(f"{what}: SUMMARY 0x{summary:08x}, expected 0x{model.summary():08x}")
    cycles = await env.read(r.CYCLES_OFFSET)
    if cycles != model.cycles(cycles_before):
        problems.append(f"{what}: CYCLES {cycles}, expected {model.cycles(cycles_before)}")


async def read_before(env):
    """(CYCLES, STATUS.GROUP) before a run."""
    r = env.regs
    status = await env.read(r.STATUS_OFFSET)
    cycles = await env.read(r.CYCLES_OFFSET)
    return cycles, (status & r.STATUS_GROUP_MASK) >> r.STATUS_GROUP_SHIFT


async def check_run(env, model, mark, polls, enable, before, groups, problems, what):
    """Sessions, reports, registers and windows of a finished run against the model."""
    observed = env.mon.sessions(since=mark)
    fill_starts(model, observed)
    windows = check_sessions(env, model, observed, problems, what)
    check_stray(env, mark, env.mon.cycle, windows or [], problems, what)
    await check_end(env, model, polls, enable, before, problems, what)
    await check_windows(env, model.image, groups, range(8), problems, what)
    found = [(s.group, s.first_cycle, len(s.ops), s.marker.cycle if s.marker else None,
              s.aborted) for s in observed]
    planned = [(s.group, s.retest, s.fate, s.start, s.issued) for s in model.sessions]
    env.dut._log.info(f"{what}: model {planned}, seen {found}")
    return observed


def blank_image():
    image = rm.RepairImage()
    image.valid = True
    return image


# -----------------------------------------------------------------------------
# Failed preparation
# -----------------------------------------------------------------------------
async def broken_load(dut, group, faults=None):
    """Start with group ``group``'s chain return inverted and check the load's CHAIN error."""
    env, watch, status, error = await start_bench(dut, flip=1 << group, faults=faults)
    r = env.regs
    problems = []
    if error & r.ERROR_CODE_MASK != r.ERR_CHAIN:
        problems.append(f"FUSE_LOAD with group {group}'s return inverted: ERROR 0x{error:08x}")
    if not status & r.STATUS_IMAGE_VALID or not status & r.STATUS_ERROR:
        problems.append(f"FUSE_LOAD with a broken chain: STATUS 0x{status:08x}, expected "
                        "IMAGE_VALID and ERROR")
    if watch.updated(group):
        problems.append(f"FUSE_LOAD: update strobe of group {group} with its return inverted")
    return env, watch, problems


def no_session_of(env, mark, group, problems, what):
    for req in env.mon.reqs:
        if req.cycle >= mark and req.group == group and (req.active or req.valid or req.eos):
            problems.append(f"{what}: request of group {group} in cycle {req.cycle}: {req}")
            return


async def broken_group_kept(env, group, actives, problems, what):
    """Windows of a group that was never tested stay blank, its active repair unchanged."""
    for slot in range(8):
        macro = 8 * group + slot
        words = [await env.win_read(macro, k) for k in range(8)]
        if any(words):
            problems.append(f"{what}: macro {macro} window {[hex(w) for w in words]}, "
                            "expected all zero (NOT_RUN, no slot)")
        _, active = await env.repair_state(macro)
        if active != actives[slot]:
            problems.append(f"{what}: macro {macro} active repair 0x{active:x}, "
                            f"was 0x{actives[slot]:x}")


async def group_actives(env, group):
    return [(await env.repair_state(8 * group + slot))[1] for slot in range(8)]


def broken_chain_shifted(watch, group, problems, what):
    """The preparation shifts the out-of-step chain and never strobes its update."""
    if watch.shifts[group] < 608:
        problems.append(f"{what}: group {group}'s chain shifted {watch.shifts[group]} cycles, "
                        "expected its first pass of 608 at least")
    if watch.updated(group):
        problems.append(f"{what}: update strobe of group {group} in cycle "
                        f"{watch.updated(group)[0]} with its return inverted")


@cocotb.test()
async def broken_chain_alone(dut):
    """The only group of the run fails its chain update: no session, the run ends with CHAIN."""
    rng = random.Random("broken_chain_alone")
    group = rng.randrange(DATA_GROUPS)
    env, watch, problems = await broken_load(dut, group)
    r = env.regs
    actives = await group_actives(env, group)
    before = await read_before(env)

    # Broken run, interrupt on ERROR
    watch.clear()
    mark = await start_run(env, 1 << group, True, r.IRQ_ERROR)
    polls = await wait_idle(env, RUN_LIMIT, f"RUN of group {group} with its chain broken")
    model = RunModel(blank_image(), WRITE_READ, 1, {}, True, env.latency)
    model.plan(1 << group, None, broken=(group,))
    model.settle({})
    no_session_of(env, mark, group, problems, "broken run")
    if env.mon.sessions(since=mark):
        problems.append(f"broken run: sessions {env.mon.sessions(since=mark)}")
    check_stray(env, mark, env.mon.cycle, [], problems, "broken run")
    broken_chain_shifted(watch, group, problems, "broken run")
    await check_end(env, model, polls, r.IRQ_ERROR, before, problems, "broken run")
    await broken_group_kept(env, group, actives, problems, "broken run")
    env.dut._log.info(f"broken run of group {group}: BUSY clear in cycle {polls[-1][0]}, "
                      f"{watch.shifts[group]} shift cycles")

    # The chain stays out of step, so a run with the return mended shifts and tests it
    await FallingEdge(dut.clk_i)
    dut.chain_flip_i.value = 0
    watch.clear()
    before = await read_before(env)
    mark = await start_run(env, 1 << group, True, r.IRQ_DONE)
    first = await next_op(env, mark, RUN_LIMIT)
    polls = await wait_idle(env, RUN_LIMIT, "RUN with the chain mended")
    model = RunModel(blank_image(), WRITE_READ, 1, {}, True, env.latency)
    model.plan(1 << group, first)
    model.settle({})
    if watch.shifts[group] != 1216 or len(watch.updated(group)) != 1:
        problems.append(f"mended run: group {group}'s chain shifted {watch.shifts[group]} cycles "
                        f"with {len(watch.updated(group))} update strobes, expected 1216 and 1")
    await check_run(env, model, mark, polls, r.IRQ_DONE, before, [group], problems, "mended run")
    report(dut, problems)


async def broken_in_mask(dut, seed, repair):
    """A group between two others fails its chain update while the one before it runs."""
    rng = random.Random(seed)
    group = rng.randrange(1, DATA_GROUPS - 1 if not repair else DATA_GROUPS)
    before_group, after_group = group - 1, group + 1
    if repair:
        faults = {8 * before_group + rng.randrange(8): must_repair_word(rng, rng.randrange(250))}
        mask = (1 << before_group) | (1 << group)
        groups = [before_group, group]
    else:
        faults = {8 * g + slot: single_cells(rng, rng.choice([1, 2, 3]))
                  for g in (before_group, after_group) for slot in rng.sample(range(8), 3)}
        mask = (1 << before_group) | (1 << group) | (1 << after_group)
        groups = [before_group, group, after_group]
    env, watch, problems = await broken_load(dut, group, faults)
    r = env.regs
    dut._log.info(f"{seed}: mask 0x{mask:05x}, broken group {group}, faults on {sorted(faults)}")
    image = blank_image()

    # The group after the broken one may still be out of step from the load
    runs = [("first run", (after_group,), r.IRQ_ERROR)]
    if not repair:
        runs.append(("second run", (), r.IRQ_DONE))
    for what, out_of_step, enable in runs:
        await env.clear_macros()
        await env.inject_all(faults)
        watch.clear()
        actives = await group_actives(env, group)
        before = await read_before(env)
        mark = await start_run(env, mask, repair, enable)
        first = await next_op(env, mark, RUN_LIMIT)
        retests = []
        if repair:
            retest = await next_op(env, first + 2048, RUN_LIMIT)
            retests = [retest] if retest is not None else []
        polls = await wait_idle(env, RUN_LIMIT, f"{what} over 0x{mask:05x}")
        model = RunModel(image, WRITE_READ, 1, faults, repair, env.latency)
        model.plan(mask, first, retest_starts=retests, broken=(group,), out_of_step=out_of_step)
        model.settle({})
        no_session_of(env, mark, group, problems, what)
        broken_chain_shifted(watch, group, problems, what)
        tested = [g for g in groups if g != group]
        await check_run(env, model, mark, polls, enable, before, tested, problems, what)
        await broken_group_kept(env, group, actives, problems, what)
        image = model.image
    report(dut, problems)


@cocotb.test()
async def broken_chain_mid_mask(dut):
    """Groups on either side of a broken chain run, the second one back to back once in step."""
    await broken_in_mask(dut, "broken_chain_mid_mask", False)


@cocotb.test()
async def broken_chain_with_retest(dut):
    """A broken chain prepared during a repaired group's session: the retest still runs."""
    await broken_in_mask(dut, "broken_chain_with_retest", True)


@cocotb.test()
async def broken_chain_then_abort(dut):
    """ABORT in the group before a broken chain, after that chain's preparation has failed."""
    rng = random.Random("broken_chain_then_abort")
    group = rng.randrange(1, DATA_GROUPS - 1)
    faults = {8 * g + slot: single_cells(rng, 2)
              for g in (group - 1, group + 1) for slot in rng.sample(range(8), 2)}
    env, watch, problems = await broken_load(dut, group, faults)
    r = env.regs
    mask = 0b111 << (group - 1)
    await env.clear_macros()
    await env.inject_all(faults)
    watch.clear()
    actives = await group_actives(env, group)
    before = await read_before(env)
    mark = await start_run(env, mask, False, r.IRQ_ERROR)
    first = await next_op(env, mark, RUN_LIMIT)
    abort = await abort_write(env, first + rng.randrange(1800, 2000), problems,
                              "ABORT before the last group")
    polls = await wait_idle(env, RUN_LIMIT, "run with a broken chain and an ABORT")
    last_shift = watch.last_shift[group]
    if last_shift is None or last_shift >= abort:
        problems.append(f"group {group}'s preparation shifted up to cycle {last_shift}, not "
                        f"before the ABORT in {abort}: the case lost its point")
    model = RunModel(blank_image(), WRITE_READ, 1, faults, False, env.latency)
    model.plan(mask, first, abort=abort, broken=(group,), out_of_step=(group + 1,))
    settle_seen(env, model, env.mon.sessions(since=mark), problems)
    no_session_of(env, mark, group, problems, "broken and aborted")
    broken_chain_shifted(watch, group, problems, "broken and aborted")
    await check_run(env, model, mark, polls, r.IRQ_ERROR, before, [group - 1, group + 1],
                    problems, "broken and aborted")
    await broken_group_kept(env, group, actives, problems, "broken and aborted")
    report(dut, problems)


@cocotb.test()
async def broken_chain_abort_in_shift(dut):
    """ABORT while the broken chain is shifted in its preparation: no session, no hang."""
    rng = random.Random("broken_chain_abort_in_shift")
    group = rng.randrange(DATA_GROUPS)
    env, watch, problems = await broken_load(dut, group)
    r = env.regs
    actives = await group_actives(env, group)
    watch.clear()
    mark = await start_run(env, 1 << group, True, r.IRQ_DONE)
    while watch.last_shift[group] is None and env.mon.cycle < mark + RUN_LIMIT:
        await FallingEdge(dut.clk_i)
    begun = watch.last_shift[group]
    if begun is None:
        report(dut, problems + [f"no shift of group {group}'s chain after the RUN"])
    abort = await abort_write(env, begun + rng.randrange(20, 1000), problems,
                              "ABORT in the chain shift")
    shifting = watch.last_shift[group] >= abort - 1
    polls = await wait_idle(env, RUN_LIMIT, "run aborted in a broken chain's shift")
    status = polls[-1][1]
    error = await env.read(r.ERROR_OFFSET)
    dut._log.info(f"group {group}: shift from {begun}, ABORT in {abort}, "
                  f"{watch.shifts[group]} shift cycles, BUSY clear in {polls[-1][0]}, "
                  f"STATUS 0x{status:08x}, ERROR 0x{error:08x}")
    if not shifting:
        problems.append(f"group {group}'s chain stopped shifting before the ABORT in {abort}: "
                        "the case lost its point")
    want = r.STATUS_DONE | r.STATUS_ABORTED | r.STATUS_IMAGE_VALID
    if status & (want | r.STATUS_PASS | r.STATUS_BUSY) != want:
        problems.append(f"STATUS 0x{status:08x}, expected DONE, ABORTED, IMAGE_VALID, PASS clear")
    if error & r.ERROR_CODE_MASK != r.ERR_CHAIN:
        problems.append(f"ERROR 0x{error:08x} after {watch.shifts[group]} shift cycles, "
                        "expected the chain update in progress to finish with CHAIN")
    if watch.updated(group):
        problems.append(f"update strobe of group {group} with its return inverted")
    no_session_of(env, mark, group, problems, "ABORT in the shift")
    check_stray(env, mark, env.mon.cycle, [], problems, "ABORT in the shift")
    await broken_group_kept(env, group, actives, problems, "ABORT in the shift")
    report(dut, problems)


@cocotb.test()
async def broken_chain_boot(dut):
    """Boot with one group's chain return inverted: every other group runs, bisr_pass_o low."""
    rng = random.Random("broken_chain_boot")
    group = rng.randrange(rm.NUM_GROUPS)
    env = SliceEnv(dut)
    await env.start()
    watch = ChainWatch(env)
    r = env.regs
    problems = []
    await env.clear_macros()
    await env.fuse_clear()
    await FallingEdge(dut.clk_i)
    dut.chain_flip_i.value = 1 << group
    mark = env.mon.cycle
    await env.reset(boot_en=1)
    while str(dut.bisr_done_o.value) != "1":
        if env.mon.cycle - mark > BOOT_LIMIT:
            status = await env.read(r.STATUS_OFFSET)
            raise AssertionError(f"boot: hang, bisr_done_o low {BOOT_LIMIT} cycles after the "
                                 f"reset (STATUS 0x{status:08x})")
        await ClockCycles(dut.clk_i, 256)
    dut._log.info(f"boot with group {group}'s chain broken: done by cycle {env.mon.cycle}")

    if str(dut.bisr_pass_o.value) != "0":
        problems.append(f"bisr_pass_o {dut.bisr_pass_o.value} after a boot that left group "
                        f"{group} untested")
    status = await env.read(r.STATUS_OFFSET)
    want = r.STATUS_IMAGE_VALID | r.STATUS_DONE | r.STATUS_ERROR | r.STATUS_BOOT_DONE
    if status & ~r.STATUS_GROUP_MASK != want:
        problems.append(f"boot: STATUS 0x{status:08x}, expected 0x{want:08x} with any GROUP")
    error = await env.read(r.ERROR_OFFSET)
    if error & r.ERROR_CODE_MASK != r.ERR_CHAIN:
        problems.append(f"boot: ERROR 0x{error:08x}, expected code CHAIN")
    irq_status = await env.read(r.IRQ_STATUS_OFFSET)
    if irq_status != r.IRQ_DONE | r.IRQ_ERROR:
        problems.append(f"boot: IRQ_STATUS 0x{irq_status:x}, expected DONE and ERROR")

    # Every other group once with the reset program, none of the broken one
    sessions = env.mon.sessions(since=mark)
    others = [g for g in range(rm.NUM_GROUPS) if g != group]
    if [s.group for s in sessions] != others:
        problems.append(f"boot: sessions of groups {[s.group for s in sessions]}, "
                        f"expected {others}")
    for session in sessions:
        count = len(session_ops(MARCH_C_MINUS, 1, geometry(session.group)[0]))
        if len(session.ops) != count or session.gaps or session.aborted:
            problems.append(f"boot: group {session.group}: {len(session.ops)} operations, "
                            f"{len(session.gaps)} gaps, aborted {session.aborted}")
    no_session_of(env, mark, group, problems, "boot")
    if watch.updated(group):
        problems.append(f"boot: update strobe of group {group} with its return inverted")
    for g in others:
        for slot in range(8):
            word = await env.win_read(8 * g + slot, 0)
            if word != NO_FAULT << r.WIN_STATUS_SHIFT:
                problems.append(f"boot: macro {8 * g + slot} window word 0 0x{word:08x}, "
                                "expected NO_FAULT and no slot")
    for slot in range(8):
        words = [await env.win_read(8 * group + slot, k) for k in range(8)]
        if any(words):
            problems.append(f"boot: macro {8 * group + slot} window {[hex(w) for w in words]}, "
                            "expected all zero")
    report(dut, problems)


# -----------------------------------------------------------------------------
# Marker-only session
# -----------------------------------------------------------------------------
async def marker_only_run(env, group, problems, what):
    """RUN of one group with BG_MASK = 0: its lone marker, CYCLES = L, STATUS.GROUP kept."""
    r = env.regs
    lat = env.latency
    before = await read_before(env)
    mark = await start_run(env, 1 << group, True, r.IRQ_DONE, bg_mask=0)
    polls = await wait_idle(env, RUN_LIMIT, f"{what}: marker-only RUN")
    reqs = [q for q in env.mon.reqs
            if q.cycle >= mark and (q.active or q.valid or q.eos or q.abort)]
    model = RunModel(blank_image(), WRITE_READ, 0, {}, True, lat)
    if len(reqs) != 1:
        problems.append(f"{what}: {len(reqs)} requests, expected the marker alone: {reqs[:4]}")
    if not reqs:
        return
    marker = reqs[0]
    fields = (marker.valid, marker.write, marker.addr, marker.bg, marker.inverse, marker.abort)
    if (marker.active, marker.group, marker.eos) != (1, group, 1) or any(fields):
        problems.append(f"{what}: marker {marker}, expected active, group {group} and eos alone")
    model.plan(1 << group, marker.cycle)
    model.settle({})
    back = marker.cycle + lat
    reports = env.mon.reports_between(mark, env.mon.cycle)
    slots = sorted(x.slot for x in reports if x.cycle == back and x.report.eos
                   and not x.report.abort and not x.report.valid)
    if slots != list(range(8)):
        problems.append(f"{what}: marker back on slots {slots} in cycle {back}")
    for x in reports:
        if x.cycle != back or x.report.valid or x.report.row or x.report.count or any(x.report.ios):
            problems.append(f"{what}: report in cycle {x.cycle} slot {x.slot}: {x.report}")
            break
    await check_end(env, model, polls, r.IRQ_DONE, before, problems, what)
    await check_windows(env, model.image, [group], range(8), problems, what)
    cycles = await env.read(r.CYCLES_OFFSET)
    env.dut._log.info(f"{what}: marker in cycle {marker.cycle}, CYCLES {cycles}, L {lat}, "
                      f"CYCLES and GROUP before {before}")


async def run_with_ops(env, group, problems, what):
    """A run of WRITE_READ on one group, checked against the model."""
    r = env.regs
    before = await read_before(env)
    mark = await start_run(env, 1 << group, False, r.IRQ_DONE)
    first = await next_op(env, mark, RUN_LIMIT)
    polls = await wait_idle(env, RUN_LIMIT, what)
    model = RunModel(blank_image(), WRITE_READ, 1, {}, False, env.latency)
    model.plan(1 << group, first)
    model.settle({})
    await check_run(env, model, mark, polls, r.IRQ_DONE, before, [group], problems, what)
    cycles = await env.read(r.CYCLES_OFFSET)
    want = len(session_ops(WRITE_READ, 1, geometry(group)[0])) + env.latency
    if cycles != want:
        problems.append(f"{what}: CYCLES {cycles}, expected {want}")


@cocotb.test()
async def marker_only_after_reset(dut):
    """Marker-only session straight after reset and a blank load."""
    rng = random.Random("marker_only_after_reset")
    env, _, _, _ = await start_bench(dut)
    problems = []
    await marker_only_run(env, rng.randrange(1, rm.NUM_GROUPS), problems, "after reset")
    report(dut, problems)


@cocotb.test()
async def marker_only_after_run(dut):
    """Marker-only session after a run with operations on another group."""
    rng = random.Random("marker_only_after_run")
    env, _, _, _ = await start_bench(dut)
    problems = []
    first, second = rng.sample(range(rm.NUM_GROUPS), 2)
    await run_with_ops(env, first, problems, f"run of group {first}")
    await marker_only_run(env, second, problems, f"marker only after group {first}")
    await marker_only_run(env, first, problems, "second marker only")
    report(dut, problems)


@cocotb.test()
async def marker_only_after_core_reset(dut):
    """Marker-only session after a run with operations, a core reset and a load."""
    rng = random.Random("marker_only_after_core_reset")
    env, _, _, _ = await start_bench(dut)
    problems = []
    first, second = rng.sample(range(1, rm.NUM_GROUPS), 2)
    await run_with_ops(env, first, problems, f"run of group {first}")
    await env.core_reset()
    await env.cycles(4)
    cycles = await env.read(env.regs.CYCLES_OFFSET)
    if cycles != 0:
        problems.append(f"CYCLES {cycles} after a core reset, expected its reset value 0")
    status = await env.fuse_load(LOAD_LIMIT)
    if not status & env.regs.STATUS_IMAGE_VALID:
        problems.append(f"FUSE_LOAD after the core reset: STATUS 0x{status:08x}")
    await marker_only_run(env, second, problems, "marker only after a core reset")
    report(dut, problems)


@cocotb.test()
async def marker_only_mask(dut):
    """Marker-only sessions of three groups in one run, after a run with operations."""
    rng = random.Random("marker_only_mask")
    env, _, _, _ = await start_bench(dut)
    r = env.regs
    lat = env.latency
    problems = []
    groups = rng.sample(range(rm.NUM_GROUPS), 4)
    earlier, groups = groups[0], sorted(groups[1:])
    await run_with_ops(env, earlier, problems, f"run of group {earlier}")
    before = await read_before(env)
    mask = sum(1 << g for g in groups)
    mark = await start_run(env, mask, False, r.IRQ_DONE, bg_mask=0)
    polls = await wait_idle(env, RUN_LIMIT, "marker-only run of three groups")
    observed = env.mon.sessions(since=mark)
    model = RunModel(blank_image(), WRITE_READ, 0, {}, False, lat)
    model.plan(mask, observed[0].first_cycle if observed else None)
    fill_starts(model, observed)
    if [(s.group, len(s.ops)) for s in observed] != [(g, 0) for g in groups]:
        problems.append(f"sessions {[(s.group, len(s.ops)) for s in observed]}, expected the "
                        f"markers of groups {groups} alone")
    flagged = [q for q in env.mon.reqs if q.cycle >= mark and (q.valid or q.abort)]
    if flagged:
        problems.append(f"request {flagged[0]} in a run without operations")
    backs = set()
    for session in observed:
        marker = session.marker
        if marker is None or not marker.active or marker.abort:
            problems.append(f"group {session.group}: marker {marker}")
            continue
        back = marker.cycle + lat
        backs.add(back)
        slots = sorted(x.slot for x in env.mon.reports_between(back, back)
                       if x.report.eos and not x.report.abort and not x.report.valid)
        if slots != list(range(8)):
            problems.append(f"group {session.group}: marker back on slots {slots} in cycle {back}")
    for x in env.mon.reports_between(mark, env.mon.cycle):
        if x.cycle not in backs or x.report.valid:
            problems.append(f"report in cycle {x.cycle} slot {x.slot}: {x.report}")
            break
    await check_end(env, model, polls, r.IRQ_DONE, before, problems, "marker-only mask")
    await check_windows(env, model.image, groups, range(8), problems, "marker-only mask")
    env.dut._log.info(f"marker-only mask {groups} after group {earlier}: markers in "
                      f"{[s.marker.cycle for s in observed if s.marker]}")
    report(dut, problems)


# -----------------------------------------------------------------------------
# ABORT and retests
# -----------------------------------------------------------------------------
async def abort_write(env, cycle, problems, what):
    """ABORT with its access phase in ``cycle``; returns the access cycle."""
    r = env.regs
    access, err = await write_at(env, cycle, r.CMD_OFFSET, r.CMD_ABORT)
    if access != cycle or err:
        problems.append(f"{what}: ABORT access phase in cycle {access} with PSLVERR {err}, "
                        f"placed in {cycle}")
    return access


def no_abort_marker(env, mark, problems, what):
    flagged = [q for q in env.mon.reqs if q.cycle >= mark and q.abort]
    if flagged:
        problems.append(f"{what}: abort marker in cycle {flagged[0].cycle}, though only a "
                        "retest ran at the ABORT")


async def retest_abort(dut, seed, tag=False):
    """ABORT inside the retest of a faulty soft repair: the retest runs to its end."""
    rng = random.Random(seed)
    group = TAG_GROUP if tag else rng.randrange(DATA_GROUPS)
    words, bits, _ = geometry(group)
    length = len(session_ops(WRITE_READ, 1, words))
    macro = 8 * group + 3
    offset = rng.randrange(50, 1551)
    spare_mux = rng.randrange(4)
    spare_io = rng.randrange(bits)
    spare_row = words // 4
    faults = {macro: must_repair_word(rng, 40, group=group)
              + [stuck(spare_row, spare_io, spare_mux)]}
    env, _, _, error = await start_bench(dut, faults=faults)
    r = env.regs
    problems = []
    if error:
        problems.append(f"FUSE_LOAD of a blank store: ERROR 0x{error:08x}")
    before = await read_before(env)
    enable = r.IRQ_DONE
    mark = await start_run(env, 1 << group, True, enable)
    first = await next_op(env, mark, RUN_LIMIT)
    retest = await next_op(env, first + length, RUN_LIMIT) if first is not None else None
    if retest is None:
        report(dut, problems + [f"no retest of group {group} after its session from {first}"])
    access = await abort_write(env, retest + offset, problems, "ABORT in the retest")
    polls = await wait_idle(env, RUN_LIMIT, "run aborted in its retest")
    dut._log.info(f"{seed}: group {group}, spare row 0 stuck at I/O {spare_io} mux {spare_mux}, "
                  f"retest from {retest}, ABORT {offset} cycles in at {access}")

    model = RunModel(blank_image(), WRITE_READ, 1, faults, True, env.latency)
    model.plan(1 << group, first, abort=access, retest_starts=[retest])
    model.settle({})
    no_abort_marker(env, mark, problems, "aborted retest")
    await check_run(env, model, mark, polls, enable, before, [group], problems, "aborted retest")

    # The faulty spare row is found, and no slot is added for it
    words = [await env.win_read(macro, k) for k in range(8)]
    outcome = (words[0] & r.WIN_STATUS_MASK) >> r.WIN_STATUS_SHIFT
    slots = [(bool(w & r.WIN_EN), w & r.WIN_ADDR_MASK) for w in words]
    if outcome != REPAIRED or slots[0] != (True, 40) or any(en for en, _ in slots[1:]):
        problems.append(f"macro {macro}: outcome {name(outcome)}, slots {slots}, expected "
                        "REPAIRED from the faulty spare row with row slot 0 on row 40 alone")
    report(dut, problems)


def make_retest_abort(test_name, tag=False):
    async def body(dut):
        await retest_abort(dut, test_name, tag)
    body.__name__ = test_name
    body.__qualname__ = test_name
    body.__doc__ = "ABORT at a seeded point inside the retest of a faulty spare row"
    return cocotb.test(name=test_name)(body)


for _name in ("retest_abort_linnet", "retest_abort_siskin", "retest_abort_bunting",
              "retest_abort_warbler"):
    globals()[_name] = make_retest_abort(_name)
retest_abort_tag_dunnock = make_retest_abort("retest_abort_tag_dunnock", tag=True)


@cocotb.test()
async def abort_at_retest_start(dut):
    """ABORT from three cycles before the retest's first operation to that cycle.

    A first run without an ABORT gives the retest's start, and the same
    stimulus is run again with the ABORT placed against it.
    """
    rng = random.Random("abort_at_retest_start")
    group = rng.randrange(DATA_GROUPS)
    faults = {8 * group + rng.randrange(8): must_repair_word(rng, rng.randrange(250))}
    problems = []
    bench = None
    lead = None
    for offset in (None, -3, -2, -1, 0):
        env, watch, _, _ = await start_bench(dut, faults=faults, bench=bench)
        bench = (env, watch)
        what = "no ABORT" if offset is None else f"ABORT {offset} cycles from the retest"
        before = await read_before(env)
        mark = await start_run(env, 1 << group, True, env.regs.IRQ_DONE)
        first = await next_op(env, mark, RUN_LIMIT)
        abort = None
        if offset is not None:
            abort = await abort_write(env, first + lead + offset, problems, what)
        polls = await wait_idle(env, RUN_LIMIT, what)
        observed = env.mon.sessions(since=mark)
        retest = observed[1].first_cycle if len(observed) > 1 else None
        running = retest is not None and (abort is None or retest <= abort + 1)
        model = RunModel(blank_image(), WRITE_READ, 1, faults, True, env.latency)
        model.plan(1 << group, first, abort=abort, retest_starts=[retest] if running else [])
        settle_seen(env, model, observed, problems)
        no_abort_marker(env, mark, problems, what)
        await check_run(env, model, mark, polls, env.regs.IRQ_DONE, before, [group], problems,
                        what)
        dut._log.info(f"{what}: group {group}, first op {first}, ABORT in {abort}, "
                      f"retest from {retest}")
        if retest is None:
            problems.append(f"{what}: no retest of group {group}")
            break
        if lead is None:
            lead = retest - first
    report(dut, problems)


async def two_group_run(dut, seed, both, bench=None):
    """Masks of two data groups with must-repair rows on one or both; returns the bench."""
    rng = random.Random(seed)
    low, high = sorted(rng.sample(range(DATA_GROUPS), 2))
    faults = {8 * low + rng.randrange(8): must_repair_word(rng, rng.randrange(250))}
    if both:
        faults[8 * high + rng.randrange(8)] = must_repair_word(rng, rng.randrange(250))
    env, watch, _, _ = await start_bench(dut, faults=faults, bench=bench)
    before = await read_before(env)
    mask = (1 << low) | (1 << high)
    mark = await start_run(env, mask, True, env.regs.IRQ_DONE)
    first = await next_op(env, mark, RUN_LIMIT)
    dut._log.info(f"{seed}: groups {low} and {high}, faults on {sorted(faults)}, first op {first}")
    return rng, env, watch, faults, (low, high), mask, mark, first, before


async def finish_two_group(dut, env, faults, groups, mask, mark, first, abort, retests, before,
                           problems, what):
    polls = await wait_idle(env, RUN_LIMIT, what)
    model = RunModel(blank_image(), WRITE_READ, 1, faults, True, env.latency)
    model.plan(mask, first, abort=abort, retest_starts=retests)
    observed = env.mon.sessions(since=mark)
    settle_seen(env, model, observed, problems)
    await check_run(env, model, mark, polls, env.regs.IRQ_DONE, before, list(groups), problems,
                    what)
    return model


def retest_of(env, mark, group, problems, what):
    """First cycle of the retest of ``group`` seen since ``mark``."""
    sessions = [s for s in env.mon.sessions(since=mark) if s.group == group]
    if len(sessions) < 2:
        problems.append(f"{what}: {len(sessions)} sessions of group {group}, expected its retest")
        return None
    return sessions[1].first_cycle


@cocotb.test()
async def second_abort_in_owed_retest(dut):
    """ABORT in the first retest, a second ABORT in the retest owed after it: both run whole."""
    rng, env, _, faults, (low, high), mask, mark, first, before = await two_group_run(
        dut, "second_abort_in_owed_retest", True)
    problems = []
    retest_low = await next_op(env, first + 2 * 2048, RUN_LIMIT)
    abort = await abort_write(env, retest_low + rng.randrange(50, 1551), problems,
                              "ABORT in the first retest")
    retest_high = await next_op(env, retest_low + 2048, RUN_LIMIT)
    if retest_high is not None:
        await abort_write(env, retest_high + rng.randrange(50, 1551), problems,
                          "ABORT in the owed retest")
    else:
        problems.append(f"no session after group {low}'s retest from {retest_low}")
    model = await finish_two_group(dut, env, faults, (low, high), mask, mark, first, abort,
                                   [retest_low], before, problems, "two retests")
    no_abort_marker(env, mark, problems, "two retests")
    if [(s.group, s.retest, s.fate) for s in model.sessions][2:] != \
            [(low, True, NORMAL), (high, True, NORMAL)]:
        problems.append(f"model: {[(s.group, s.retest, s.fate) for s in model.sessions]}")
    report(dut, problems)


@cocotb.test()
async def second_abort_after_cut(dut):
    """ABORT cuts the second group; a second ABORT in the owed retest has no effect."""
    rng, env, _, faults, (low, high), mask, mark, first, before = await two_group_run(
        dut, "second_abort_after_cut", False)
    problems = []
    abort = await abort_write(env, first + 2048 + rng.randrange(100, 1800), problems,
                              "ABORT in the second group")
    retest = await next_op(env, abort + 2, RUN_LIMIT)
    if retest is not None:
        await abort_write(env, retest + rng.randrange(50, 1551), problems,
                          "ABORT in the owed retest")
    model = await finish_two_group(dut, env, faults, (low, high), mask, mark, first, abort, [],
                                   before, problems, "retest after a cut")
    if [s.fate for s in model.sessions] != [NORMAL, CUT, NORMAL]:
        problems.append(f"model: {[(s.group, s.retest, s.fate) for s in model.sessions]}")
    report(dut, problems)


@cocotb.test()
async def abort_before_owed_retest(dut):
    """A second ABORT after the abort marker is back and before the owed retest starts.

    The second ABORT is placed just after the marker's return in a first run
    and a few cycles before the retest's start, as that run saw it, in a
    second run of the same stimulus.
    """
    seed = "abort_before_owed_retest"
    placements = random.Random(f"{seed} placements")
    problems = []
    bench = None
    lead = None
    for what in ("ABORT after the return", "ABORT before the retest"):
        rng, env, watch, faults, (low, high), mask, mark, first, before = await two_group_run(
            dut, seed, False, bench)
        bench = (env, watch)
        lat = env.latency
        abort = await abort_write(env, first + 2048 + lat + rng.randrange(10, 41), problems,
                                  f"{what}: ABORT in the second group")
        back = abort + 2 + lat
        if lead is None:
            place = back + placements.randrange(5, 61)
        else:
            place = max(first + lead - placements.randrange(1, 21), back + 1)
        second = await abort_write(env, place, problems, what)
        model = await finish_two_group(dut, env, faults, (low, high), mask, mark, first, abort,
                                       [], before, problems, what)
        retest = retest_of(env, mark, low, problems, what)
        if retest is not None and retest <= second:
            problems.append(f"{what}: retest of group {low} from cycle {retest}, before the "
                            f"second ABORT in {second}: the case lost its point")
        if [s.fate for s in model.sessions] != [NORMAL, CUT, NORMAL]:
            problems.append(f"{what}: model {[(s.group, s.fate) for s in model.sessions]}")
        dut._log.info(f"{what}: ABORT in {abort}, marker back in {back}, second ABORT in "
                      f"{second}, retest from {retest}")
        if retest is None:
            break
        lead = retest - first
    report(dut, problems)


@cocotb.test()
async def abort_with_retest_prepared(dut):
    """ABORT in the second group while the first group's retest is prepared behind it."""
    rng, env, watch, faults, (low, high), mask, mark, first, before = await two_group_run(
        dut, "abort_with_retest_prepared", False)
    problems = []
    abort = await abort_write(env, first + 2048 + 2048 - rng.randrange(60, 150), problems,
                              "ABORT late in the second group")
    model = await finish_two_group(dut, env, faults, (low, high), mask, mark, first, abort, [],
                                   before, problems, "retest prepared at the ABORT")
    updates = watch.updated(low, since=first + 2048)
    if not updates or updates[0] >= abort:
        problems.append(f"group {low}'s chain update after its session in {updates}, not before "
                        f"the ABORT in {abort}: the case lost its point")
    if [s.fate for s in model.sessions] != [NORMAL, CUT, NORMAL]:
        problems.append(f"model: {[(s.group, s.retest, s.fate) for s in model.sessions]}")
    report(dut, problems)

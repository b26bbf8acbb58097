# =============================================================================
# test_top_func.py
# Sessions under functional traffic on every macro
# =============================================================================

import cocotb

from model.collect_model import ABORTED, NO_FAULT, REPAIRED, STATUS_NAMES
from model.march_model import (
    FAULT_STUCK1, MARCH_C_MINUS, Element, Fault, geometry, session_op_count)
from slice_env import SliceEnv

NUM_MACROS = 136
COUNTERS = ("func_reads_checked_o", "func_writes_o", "func_dropped_o",
            "func_hold_cycles_o", "func_errors_o")

# Short program over all four backgrounds, ending on inverse data
STRIPES = [Element(0, 1, [(1, 0)]), Element(1, 0, [(0, 0), (1, 1)]), Element(0, 2, [(0, 1)])]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def func_env(dut):
    env = SliceEnv(dut)
    await env.start(keep_state=True)
    await env.ensure_ready()
    assert int(dut.func_traffic_o.value) == 1, "the suite must run with +func_traffic=1"
    await env.write(env.regs.IRQ_ENABLE_OFFSET, 0)
    return env


def counters(dut):
    return {name: int(getattr(dut, name).value) for name in COUNTERS}


def delta(before, after):
    return {name[5:-2]: after[name] - before[name] for name in COUNTERS}


def merge(intervals):
    """Sorted, merged list of closed intervals."""
    merged = []
    for start, stop in sorted(intervals):
        if merged and start <= merged[-1][1] + 1:
            merged[-1][1] = max(merged[-1][1], stop)
        else:
            merged.append([start, stop])
    return [tuple(i) for i in merged]


def hold_windows(env, first, last):
    """Cycles in [first, last] in which each group's hold is due.

    The collar port's rule: the hold is high in cycle t + 1 when the request
    of cycle t is active for the group, or when a marker of the group taken at
    or before t has not yet come back, which it does L cycles after it left.
    """
    lat = env.latency
    windows = {group: [] for group in range(17)}
    for req in env.mon.reqs:
        if req.cycle < first - lat or req.cycle > last:
            continue
        if req.active:
            windows[req.group].append((req.cycle + 1, req.cycle + 1))
        if req.eos:
            windows[req.group].append((req.cycle + 1, req.cycle + lat))
    return {group: [(max(a, first), min(b, last)) for a, b in merge(spans)
                    if b >= first and a <= last]
            for group, spans in windows.items()}


def check_holds(env, first, last, errors):
    """func_hold_o of every macro, cycle by cycle over [first, last]."""
    windows = hold_windows(env, first, last)
    for macro in range(NUM_MACROS):
        seen = [(a, b) for a, b, level in env.mon.hold_intervals(macro, first, last) if level == 1]
        odd = [(a, b, level) for a, b, level in env.mon.hold_intervals(macro, first, last)
               if level not in (0, 1)]
        if odd:
            errors.append(f"macro {macro}: func_hold_o unknown in cycles {odd[:3]}")
        want = windows[macro // 8]
        if merge(seen) != want:
            errors.append(f"macro {macro}: func_hold_o high in {merge(seen)[:4]}, "
                          f"expected {want[:4]}")
    return windows


def check_traffic(env, before, after, windows, errors, what):
    """Scoreboard counts of the harness over one step of a test."""
    counts = delta(before, after)
    env.dut._log.info(f"{what}: {counts}")
    if counts["errors"]:
        errors.append(f"{what}: {counts['errors']} scoreboard mismatches (see the log)")
    due = sum(8 * (b - a + 1) for spans in windows.values() for a, b in spans)
    if counts["hold_cycles"] != due:
        errors.append(f"{what}: the scoreboard expected {counts['hold_cycles']} hold cycles, "
                      f"the windows give {due}")
    if counts["reads_checked"] < 1000 or counts["writes"] < 1000:
        errors.append(f"{what}: too little traffic to be a check: {counts}")
    if any(windows.values()) and counts["dropped"] == 0:
        errors.append(f"{what}: no functional access met a hold")


def check_sessions(env, sessions, groups, errors):
    if [(s.group, s.aborted) for s in sessions] != [(g, False) for g in groups]:
        errors.append(f"sessions (group, aborted) {[(s.group, s.aborted) for s in sessions]}, "
                      f"expected groups {groups}")
        return
    for earlier, later in zip(sessions, sessions[1:]):
        if later.first_cycle != earlier.marker.cycle + 1:
            errors.append(f"group {later.group} starts {later.first_cycle - earlier.marker.cycle - 1} "
                          f"cycles after group {earlier.group} ends")


async def check_outcomes(env, macros, expected, errors):
    for macro in macros:
        window = await env.win(macro)
        if window["outcome"] != expected:
            errors.append(f"macro {macro}: outcome {STATUS_NAMES.get(window['outcome'])}, "
                          f"expected {STATUS_NAMES[expected]}")


def report_errors(dut, errors):
    for line in errors[:40]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


async def settle(env):
    """Cycles after a run for the traffic to read back the tested words."""
    await env.cycles(4 * env.latency + 600)


# -----------------------------------------------------------------------------
# Back-to-back sessions
# -----------------------------------------------------------------------------
@cocotb.test()
async def back_to_back_sessions(dut):
    """Three data groups and the tag group back to back under traffic."""
    env = await func_env(dut)
    errors = []
    groups = [2, 3, 15, 16]
    before = counters(dut)
    mark = env.mon.cycle
    status = await env.run(sum(1 << g for g in groups), repair=False)
    await settle(env)
    end = env.mon.cycle
    after = counters(dut)

    sessions = env.mon.sessions(since=mark)
    check_sessions(env, sessions, groups, errors)
    for session in sessions:
        words, _, _ = geometry(session.group)
        ops = session_op_count(MARCH_C_MINUS, 1, words)
        if len(session.ops) != ops:
            errors.append(f"group {session.group}: {len(session.ops)} operations, expected {ops}")
    windows = check_holds(env, mark, end, errors)
    check_traffic(env, before, after, windows, errors, "four sessions")
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} without PASS")
    await check_outcomes(env, [8 * g + s for g in groups for s in range(8)], NO_FAULT, errors)
    report_errors(dut, errors)


@cocotb.test()
async def all_backgrounds(dut):
    """Four backgrounds, so the words the traffic reads back hold a stripe."""
    env = await func_env(dut)
    errors = []
    groups = [9, 10]
    await env.program(STRIPES, bg_mask=0xF)
    before = counters(dut)
    mark = env.mon.cycle
    status = await env.run(sum(1 << g for g in groups), repair=False)
    await settle(env)
    end = env.mon.cycle
    after = counters(dut)
    await env.program(MARCH_C_MINUS, bg_mask=1)

    sessions = env.mon.sessions(since=mark)
    check_sessions(env, sessions, groups, errors)
    windows = check_holds(env, mark, end, errors)
    check_traffic(env, before, after, windows, errors, "four backgrounds")
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} without PASS")
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Abort
# -----------------------------------------------------------------------------
@cocotb.test()
async def abort_then_rerun(dut):
    """An abort in mid-session, then the same groups again to the end."""
    env = await func_env(dut)
    errors = []
    r = env.regs
    groups = [6, 7]
    before = counters(dut)
    mark = env.mon.cycle
    await env.run(sum(1 << g for g in groups), repair=False, wait=False)
    await env.wait_for_op(groups[0], count=3000, poll=1)
    await env.command(r.CMD_ABORT)
    status = await env.wait_idle()
    if not status & r.STATUS_ABORTED:
        errors.append(f"STATUS 0x{status:x} without ABORTED")
    await settle(env)
    middle = env.mon.cycle
    aborted = env.mon.sessions(since=mark)
    if not aborted or aborted[0].group != groups[0] or not aborted[0].aborted:
        errors.append(f"no aborted session of group {groups[0]}: "
                      f"{[(s.group, s.aborted) for s in aborted]}")
    await check_outcomes(env, range(8 * groups[0], 8 * groups[0] + 8), ABORTED, errors)

    status = await env.run(sum(1 << g for g in groups), repair=False)
    await settle(env)
    end = env.mon.cycle
    after = counters(dut)
    check_sessions(env, env.mon.sessions(since=middle), groups, errors)
    windows = check_holds(env, mark, end, errors)
    check_traffic(env, before, after, windows, errors, "abort and rerun")
    if not status & r.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} without PASS after the rerun")
    await check_outcomes(env, [8 * g + s for g in groups for s in range(8)], NO_FAULT, errors)
    report_errors(dut, errors)


# -----------------------------------------------------------------------------
# Repair and retest
# -----------------------------------------------------------------------------
@cocotb.test()
async def repair_and_retest(dut):
    """A repaired macro beside seven that keep their traffic through the chain update."""
    env = await func_env(dut)
    errors = []
    group, slot = 11, 2
    macro = 8 * group + slot
    await env.load_faults(macro, [Fault(FAULT_STUCK1, 40, 4 * 17 + 1)])
    before = counters(dut)
    mark = env.mon.cycle
    status = await env.run(1 << group, repair=True)
    await settle(env)
    end = env.mon.cycle
    after = counters(dut)

    sessions = env.mon.sessions(since=mark)
    if [s.group for s in sessions] != [group, group]:
        errors.append(f"sessions of groups {[s.group for s in sessions]}, expected a session "
                      f"and its retest")
    windows = check_holds(env, mark, end, errors)
    check_traffic(env, before, after, windows, errors, "repair and retest")
    if not status & env.regs.STATUS_PASS:
        errors.append(f"STATUS 0x{status:x} without PASS")
    window = await env.win(macro)
    if window["outcome"] not in (REPAIRED, NO_FAULT) or not any(en for en, _, _ in window["rows"] + window["ios"]):
        errors.append(f"macro {macro}: outcome {STATUS_NAMES.get(window['outcome'])} and no spare")
    others = [8 * group + s for s in range(8) if s != slot]
    await check_outcomes(env, others, NO_FAULT, errors)
    await env.clear_macros()
    report_errors(dut, errors)

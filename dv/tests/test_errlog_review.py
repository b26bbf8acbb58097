# =============================================================================
# test_errlog_review.py
# Error logger cases of the design review findings
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import (
    EV_ERROR, EV_REFUSED, EV_RETIRE, OP_INSERT, OP_INSERT_EVICT, Report,
)


def cmd_word(line, op):
    return (line[0] << 16) | (line[1] << 12) | op


async def command(env, line, op):
    await env.write("CMD", cmd_word(line, op))
    await env.until(lambda: not env.model.cmd_busy, 50, "command done")


async def request_for(env, index, limit=2000):
    await env.until(lambda: env.model.req and env.model.req_idx == index, limit,
                    f"request of entry {index}")
    return env.cycle


def table_lines(words):
    return {((w >> 16) & 0x7FF, (w >> 12) & 0xF) for w in words if w >> 31}


async def hot(env, port, line, cycles):
    """One report on ``line`` every cycle for ``cycles`` cycles."""
    start = env.cycle
    for k in range(cycles):
        env.report_at(port, env.sources[port].word(line), start + k)
    await env.until_cycle(start + cycles)


async def log_count(env):
    await env.cycles(4)
    return await env.read("LOG_STATUS") & 0x7F


# -----------------------------------------------------------------------------
# Late, wrong and post-reset acknowledges
# -----------------------------------------------------------------------------
@errlog_test()
async def late_acknowledge(env):
    """A withdrawn request's acknowledge, a wrong tag and an acknowledge after a warm reset are stale."""
    env.acker.configure(weights={"never": 1.0})
    await env.write("TIMEOUT", 24)
    await command(env, (200, 1), OP_INSERT_EVICT)
    await command(env, (201, 2), OP_INSERT_EVICT)
    await request_for(env, 0)
    await request_for(env, 1, limit=60)

    env.ack_at(0, env.cycle + 2)
    env.ack_at(33, env.cycle + 5)
    await env.cycles(10)
    assert env.model.req and env.model.req_idx == 1
    env.ack_at(1)
    await env.cycles(4)
    assert await env.read("STALE_ACKS") == 2

    await command(env, (202, 3), OP_INSERT_EVICT)
    await request_for(env, 2)
    _, w1 = await env.warm_reset(low=3)
    env.ack_at(2, w1 + 1)
    await env.cycles(6)
    assert await env.read("STALE_ACKS") == 3
    words = await env.read_table()
    assert {(200, 1), (201, 2), (202, 3)} <= table_lines(words)
    assert (words[0] >> 28) & 1 and not (words[1] >> 28) & 1
    await env.audit()


# -----------------------------------------------------------------------------
# Warm reset with candidates pending behind an outstanding eviction
# -----------------------------------------------------------------------------
@errlog_test()
async def warm_reset_keeps_candidates(env):
    """Candidates pending at a warm reset reach the table after it."""
    env.acker.configure(weights={"never": 1.0})
    await command(env, (700, 0), OP_INSERT_EVICT)
    await request_for(env, 0)
    start = env.cycle
    lines = [(300 + k, k) for k in range(6)]
    for k, line in enumerate(lines):
        env.report_at(1, Report(1, line[0], line[1], 130, 5, 0), start + k)
    await env.until_cycle(start + 10)
    pending = len(env.model.pending_fifo)
    await env.warm_reset(low=3)
    assert pending >= 2, f"{pending} candidates pending at the reset"
    await env.quiesce(extra=12)
    words = await env.read_table()
    assert set(lines) | {(700, 0)} <= table_lines(words)
    assert await env.read("FATAL") == 0
    await env.audit()


# -----------------------------------------------------------------------------
# Lines that can be neither retired nor tracked
# -----------------------------------------------------------------------------
@errlog_test()
async def full_table_hot_line(env):
    """A hot line at a full table is refused once, parked, and fills no log."""
    for k in range(64):
        await command(env, (500 + k // 2, k % 2), OP_INSERT)
    await env.pop_all()
    await hot(env, 0, (900, 5), 400)
    await env.quiesce()
    count = await log_count(env)
    assert count <= 3, f"{count} events logged"
    events = await env.drain_log()
    assert [w[0] & 3 for w in events].count(EV_REFUSED) == 1

    await env.write("THRESHOLD", 6)
    await hot(env, 0, (900, 5), 100)
    await env.quiesce()
    assert await log_count(env) <= 2
    await env.audit()


@errlog_test()
async def way_cap_hot_line(env):
    """A hot line of a set at its way cap is refused once and parked."""
    await command(env, (40, 0), OP_INSERT)
    await command(env, (40, 1), OP_INSERT)
    await hot(env, 1, (40, 7), 300)
    await env.quiesce()
    events = await env.drain_log()
    kinds = [w[0] & 3 for w in events]
    assert kinds == [EV_RETIRE, EV_RETIRE, EV_ERROR, EV_REFUSED], kinds
    assert (events[-1][0] >> 8) & 3 == 2
    await env.write("WAY_CAP", 3)
    await hot(env, 1, (40, 7), 40)
    await env.quiesce(extra=12)
    assert (40, 7) in env.model.table_lines()
    await env.audit()


@errlog_test()
async def timed_out_line_reported(env):
    """A retired line whose eviction timed out and is still reported parks as a duplicate."""
    env.acker.configure(weights={"never": 1.0})
    await env.write("TIMEOUT", 16)
    await hot(env, 0, (1234, 8), 500)
    await env.quiesce(extra=30)
    events = await env.drain_log()
    kinds = [w[0] & 3 for w in events]
    assert kinds.count(EV_RETIRE) == 1 and len(kinds) <= 5, kinds
    await env.audit()


@errlog_test()
async def full_tracker_new_hot_line(env):
    """With every entry at a count of 2, a new hot line replaces one entry once."""
    await env.write("THRESHOLD", 15)
    start = env.cycle
    for k in range(32):
        line = (1000 + k, k % 16)
        env.report_at(0, env.data.word(line), start + 2 * k)
        env.report_at(0, env.data.word(line), start + 2 * k + 1)
    await env.until_cycle(start + 70)
    await hot(env, 0, (1900, 1), 10)
    await env.quiesce()
    count = await log_count(env)
    assert count == 33, f"{count} events logged"
    await env.read_tracker()
    await env.audit()


# -----------------------------------------------------------------------------
# Uncorrectable report at a full queue, first-error registers
# -----------------------------------------------------------------------------
@errlog_test()
async def uncorrectable_at_full_queue(env):
    """An uncorrectable report at a full queue keeps its address and displaces a correctable entry."""
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(40)
    assert len(env.model.ports[1].queue) == 8
    report = Report(1, 1777, 12, 133, 1500, 0)
    env.report_at(1, report)
    await env.cycles(20)
    await env.quiesce()
    first = await env.read("FIRST_UE0")
    assert first >> 31 and (first >> 29) & 1 and (first >> 16) & 0x7FF == 1777
    assert (first >> 12) & 0xF == 12 and first & 0xFF == 133
    assert await env.read("FIRST_UE1") == 1500
    for port in (0, 1):
        seen, kept, _ = await env.conservation(port)
        assert seen == kept
        assert (await env.read_wide(("DATA", "TAG")[port] + "_LOST_LO"))[0] > 0

    # Displaced entries holding merged reports: injections take a third of the picks
    await env.write("THRESHOLD", 15)
    await env.write("INJECT0", (1999 << 16) | (9 << 12))
    env.tag.configure(rate=1.0, distinct=True, uc_share=0.0)
    for phase in range(6):
        await env.cycles(20 + phase)
        start = env.cycle
        for k in range(12):
            env.post(1, "INJECT1", k)
        for k in range(20):
            env.report_at(0, env.data.word((1600 + 40 * phase + k, 3)), start + k)
        for k in range(2 + phase % 3):
            env.report_at(0, env.data.word((1700 + phase, 4)), start + 20 + k)
        env.report_at(0, Report(1, 1750 + phase, 5, 7, 7, 0), start + 22 + phase % 3)
        await env.until(lambda: not env.queue and env.current is None, 200, "injections sent")
    env.tag.stop()
    await env.quiesce()
    assert max(env.model.displaced) > 1, env.model.displaced
    for port in (0, 1):
        seen, kept, _ = await env.conservation(port)
        assert seen == kept

    # Correctable hits on a tracked line after a clear
    await env.write("THRESHOLD", 15)
    await hot(env, 0, (60, 6), 3)
    await env.quiesce()
    await env.write("FIRST_CLEAR", 3)
    assert await env.read("FIRST_CE0") == 0
    sent = env.data.word((60, 6))
    env.report_at(0, sent)
    await env.cycles(4)
    first = await env.read("FIRST_CE0")
    assert first >> 31 and (first >> 16) & 0x7FF == 60 and first & 0xFF == sent.macro
    await env.audit()


# -----------------------------------------------------------------------------
# Conservation across warm resets at full rate
# -----------------------------------------------------------------------------
@errlog_test()
async def warm_reset_conservation(env):
    """Warm resets in full-rate traffic on both ports keep every report accounted."""
    env.data.configure(rate=1.0, hot=[(5, 5), (6, 6)], hot_share=0.5, uc_share=0.05)
    env.tag.configure(rate=1.0, distinct=True, uc_share=0.05)
    for low in (2, 3, 5):
        await env.cycles(120)
        await env.warm_reset(low=low)
    await env.cycles(100)
    await env.quiesce()
    for port in (0, 1):
        seen, kept, saturated = await env.conservation(port)
        assert seen == kept and not saturated, f"port {port}: {seen} reports, {kept} accounted"
    assert sum(env.model.lost_reports) > 0
    await env.audit()

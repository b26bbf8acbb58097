# =============================================================================
# test_errlog_hunt.py
# Error logger limits, meetings and resets at exact edges
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import (
    EV_RETIRE, EV_TIMEOUT, IRQ_ALL, IRQ_CMD_DONE, OP_INSERT, OP_INSERT_EVICT, OP_REMOVE, PARKED, PENDING,
    REPEAT_MAX, RES_FULL, RES_NOT_FOUND, RES_OK, RES_PRESENT, RES_WAY_CAP, Report,
)
from test_errlog_review import cmd_word, command, hot, log_count, request_for


async def settled(env):
    await env.quiesce(extra=12)


async def result_of(env, line, op):
    await command(env, line, op)
    status = await env.read("CMD_STATUS")
    return (status >> 4) & 7, (status >> 8) & 0x3F


# -----------------------------------------------------------------------------
# Full structures
# -----------------------------------------------------------------------------
@errlog_test()
async def repeat_count_limit(env):
    """A hot line behind a full data queue merges up to 15 reports, then opens a new entry."""
    await env.write("THRESHOLD", 15)
    seen = {"full": False, "split": False}

    def watch(env, _):
        queue = env.model.ports[0].queue
        for older, newer in zip(queue, queue[1:]):
            if older.repeat == REPEAT_MAX and older.report.line == newer.report.line:
                seen["split"] = True
        seen["full"] |= any(item.repeat == REPEAT_MAX for item in queue)

    env.hooks.append(watch)
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(24)

    # Injections take pick slots so that the data queue drains slowly
    env.data.configure(distinct=False, hot=[(321, 6)], hot_share=1.0)
    await env.write("INJECT0", (1500 << 16) | (1 << 12))
    for _ in range(12):
        env.post(1, "INJECT1", 0)
    await env.cycles(50)
    await settled(env)
    assert seen["full"] and seen["split"], seen
    await env.audit()


@errlog_test()
async def parked_victim(env):
    """With every tracker entry parked at a full table, a new line replaces the parked entry of lowest count."""
    for k in range(64):
        await command(env, (800 + k // 2, k % 2), OP_INSERT)
    await env.pop_all()
    await env.write("THRESHOLD", 2)
    for k in range(32):
        await hot(env, 0, (900 + k, 3), 2 + (7 * k) % 5)
        await env.cycles(3)
    await settled(env)
    assert all(entry.state == PARKED for entry in env.model.track)
    await env.pop_all()

    # Parked victim first, then the new counting entry is the victim
    for k in range(4):
        await env.report(1, Report(0, 950 + k, 4, 130, 1, 1))
        await settled(env)
    await env.write("TRACK_INDEX", 0)
    assert await env.read("TRACK_DATA") == (1 << 28) | (953 << 16) | (4 << 12) | 1
    await env.report(0, Report(0, 905, 3))
    await settled(env)
    await env.audit()


@errlog_test()
async def untracked_same_line(env):
    """With every entry pending, one line reported at both ports is untracked, then takes the next freed entry."""
    tally = {"untracked": 0, "tracked": 0}

    def watch(env, _):
        for event in env.model.presented:
            if event.report.line == (1900, 1):
                tally["untracked" if event.untracked else "tracked"] += 1

    env.hooks.append(watch)

    # Below one report a cycle in all, so that neither queue backs up
    for source in env.sources:
        source.configure(rate=0.4, distinct=True, uc_share=1.0)
    await env.until(lambda: all(e.state == PENDING for e in env.model.track), 200,
                    "every entry pending")
    for source in env.sources:
        source.configure(rate=1.0, distinct=False, hot=[(1900, 1)], hot_share=1.0)
    await env.cycles(4)
    await settled(env)
    assert tally["untracked"] and tally["tracked"], tally
    await env.audit()


@errlog_test()
async def staging_overflow(env):
    """Tracker events every cycle with RETIRE events between them overrun the staging queue."""
    await env.write("THRESHOLD", 1)
    drops = []

    def watch(env, _):
        if env.model.lost_events and len(env.model.log) < 60 and not drops:
            drops.append(env.cycle)

    env.hooks.append(watch)
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(40)
    await settled(env)
    assert drops, "no event dropped with room in the log"
    await env.audit()


@errlog_test()
async def insert_check_order(env):
    """Inserts against a way cap of 15 and a full table: PRESENT before FULL before WAY_CAP."""
    await env.write("WAY_CAP", 15)
    env.lookup_fixed = 5
    for way in range(16):
        result, _ = await result_of(env, (5, way), OP_INSERT)
        assert result == (RES_OK if way < 15 else RES_WAY_CAP), (way, result)
    await env.write("WAY_CAP", 2)
    assert (await result_of(env, (5, 15), OP_INSERT))[0] == RES_WAY_CAP

    for k in range(49):
        assert (await result_of(env, (600 + k // 2, k % 2), OP_INSERT))[0] == RES_OK
    result, index = await result_of(env, (600, 0), OP_INSERT)
    assert (result, index) == (RES_PRESENT, 15), (result, index)
    assert (await result_of(env, (624, 1), OP_INSERT))[0] == RES_FULL
    assert (await result_of(env, (600, 5), OP_INSERT_EVICT))[0] == RES_FULL
    assert (await result_of(env, (601, 1), OP_REMOVE)) == (RES_OK, 18)
    assert (await result_of(env, (601, 1), OP_REMOVE))[0] == RES_NOT_FOUND
    assert (await result_of(env, (600, 5), OP_INSERT))[0] == RES_WAY_CAP
    assert (await result_of(env, (624, 1), OP_INSERT)) == (RES_OK, 18)
    env.lookup_fixed = None
    await settled(env)
    await env.audit()


# -----------------------------------------------------------------------------
# Eviction requests
# -----------------------------------------------------------------------------
@errlog_test()
async def timeout_of_one(env):
    """TIMEOUT = 1: each request lasts one cycle, an acknowledge in it is taken, one after it is stale."""
    env.acker.configure(weights={"never": 1.0})
    await env.write("TIMEOUT", 1)
    await command(env, (60, 1), OP_INSERT_EVICT)
    await request_for(env, 0)
    await env.cycles(4)

    await command(env, (61, 2), OP_INSERT_EVICT)
    rise = await request_for(env, 1)
    env.ack_at(1, rise)
    await env.cycles(4)
    await command(env, (62, 3), OP_INSERT_EVICT)
    rise = await request_for(env, 2)
    env.ack_at(2, rise + 1)
    await env.cycles(4)

    await command(env, (63, 4), OP_INSERT_EVICT)
    await command(env, (64, 5), OP_INSERT_EVICT)
    await settled(env)
    assert await env.read("STALE_ACKS") == 1
    events = await env.drain_log()
    kinds = [w[0] & 3 for w in events]
    assert kinds.count(EV_TIMEOUT) == 4 and kinds.count(EV_RETIRE) == 5, kinds
    await env.audit()


@errlog_test()
async def owed_order_not_index(env):
    """Owed entries are requested in the order they became owed, not by table index."""
    env.acker.configure(weights={"never": 1.0})
    for k in range(3):
        await command(env, (70 + k, 0), OP_INSERT)
    await command(env, (80, 1), OP_INSERT_EVICT)
    await request_for(env, 3, limit=20)
    await command(env, (81, 1), OP_INSERT_EVICT)
    await command(env, (71, 0), OP_REMOVE)
    await command(env, (82, 1), OP_INSERT_EVICT)
    await command(env, (83, 1), OP_INSERT_EVICT)
    await command(env, (82, 1), OP_REMOVE)
    await command(env, (84, 1), OP_INSERT_EVICT)
    assert (await result_of(env, (80, 1), OP_INSERT_EVICT))[0] == RES_PRESENT
    assert env.model.owed == [3, 4, 5, 1], env.model.owed

    env.ack_at(3, env.cycle + 1)
    for index in (4, 5, 1):
        await request_for(env, index, limit=20)
        env.ack_at(index, env.cycle + 2)
    await settled(env)
    assert await env.read("STALE_ACKS") == 0
    await env.audit()


# -----------------------------------------------------------------------------
# Meetings at one edge
# -----------------------------------------------------------------------------
@errlog_test()
async def command_candidate_offsets(env):
    """A command arriving from two edges before to two after a candidate, at an idle and a busy stage."""
    await env.write("THRESHOLD", 1)
    lines = 0
    wrong = []
    for busy in (False, True):
        for delta in (-2, -1, 0, 1, 2):
            base = 1000 + 8 * (delta + 2) + (40 if busy else 0)
            await env.cycles(3)
            start = env.cycle + 4
            if busy:
                env.report_at(1, Report(0, base + 2, 2, 129, 1, 1), start - 3)
            env.report_at(0, Report(0, base, 0), start)
            env.post(1, "CMD", cmd_word((base + 1, 1), OP_INSERT), at=start + 4 + delta)
            await settled(env)
            # Behind a busy stage the candidate arrives at the result edge of
            # the one before it, one edge after it became pending here
            first = lines + int(busy) + int(delta >= int(busy))
            if (await env.read("CMD_STATUS") >> 8) & 0x3F != first:
                wrong.append((busy, delta))
            lines += 2 + int(busy)
    words = await env.read_table()
    assert sum(w >> 31 for w in words) == 25
    await env.audit()
    assert not wrong, f"command and candidate out of arrival order at (busy, delta) {wrong}"


@errlog_test()
async def config_write_at_use(env):
    """CTRL, THRESHOLD and WAY_CAP written in the cycle before, at and after the edge that uses them."""
    for k in range(3):
        start = env.cycle + 3
        env.report_at(1, Report(1, 1100 + k, 1, 131, 2, 0), start)
        await env.transfer(1, "CTRL", 0x07, at=start - 1 + k)
        await settled(env)
        assert await env.read("FATAL") == int(k > 0), k
        await env.write("FATAL", 1)
        await env.write("CTRL", 0x27)

    for k in range(3):
        start = env.cycle + 3
        env.report_at(0, Report(1, 1110 + k, 2, 9, 2, 0), start)
        await env.transfer(1, "CTRL", 0x23, at=start + 3 + k)
        await settled(env)
        await env.write("CTRL", 0x27)
        retired = (await result_of(env, (1110 + k, 2), OP_REMOVE))[0] == RES_OK
        assert retired == (k > 0), k

    for k in range(3):
        await hot(env, 0, (1120 + k, 3), 3)
        await settled(env)
        start = env.cycle + 3
        env.report_at(0, Report(0, 1120 + k, 3), start)
        await env.transfer(1, "THRESHOLD", 8, at=start + 3 + k)
        await settled(env)
        await env.write("THRESHOLD", 4)
        retired = (await result_of(env, (1120 + k, 3), OP_REMOVE))[0] == RES_OK
        assert retired == (k > 0), k

    for k in range(3):
        await command(env, (1130 + k, 0), OP_INSERT)
        start = env.cycle + 2
        env.post(1, "CMD", cmd_word((1130 + k, 1), OP_INSERT), at=start)
        await env.transfer(1, "WAY_CAP", 1, at=start + 3 + k)
        await settled(env)
        result = (await env.read("CMD_STATUS") >> 4) & 7
        assert result == (RES_WAY_CAP if k == 0 else RES_OK), (k, result)
        await env.write("WAY_CAP", 2)
    await env.audit()


@errlog_test()
async def first_both_ports(env):
    """Both ports report one severity in one cycle: the data port's is kept with OVERFLOW, a clear included."""
    start = env.cycle + 2
    env.report_at(0, Report(0, 10, 1, 5, 6, 7), start)
    env.report_at(1, Report(0, 11, 2, 130, 8, 9), start)
    env.report_at(0, Report(1, 12, 3, 6, 9, 0), start + 1)
    env.report_at(1, Report(1, 13, 4, 131, 10, 0), start + 1)
    await settled(env)
    assert await env.read("FIRST_CE0") == (3 << 30) | (10 << 16) | (1 << 12) | 5
    assert await env.read("FIRST_CE1") == (7 << 16) | 6
    assert await env.read("FIRST_UE0") == (3 << 30) | (12 << 16) | (3 << 12) | 6

    start = env.cycle + 2
    env.report_at(0, Report(0, 14, 5, 7, 11, 1), start)
    env.report_at(1, Report(0, 15, 6, 132, 12, 2), start)
    await env.transfer(1, "FIRST_CLEAR", 3, at=start)
    await settled(env)
    assert await env.read("FIRST_CE0") == (3 << 30) | (14 << 16) | (5 << 12) | 7
    assert await env.read("FIRST_UE0") == 0
    await env.audit()


@errlog_test()
async def head_after_write(env):
    """LOG_HEAD0 read around an event's write into an empty log, and a pop around a second write."""
    for k in range(7):
        start = env.cycle + 2
        env.report_at(0, Report(0, 1200 + k, 1), start)
        head = await env.transfer(0, "LOG_HEAD0", at=start + 6 + k)
        assert head.rdata >> 31 == int(k >= 3), (k, hex(head.rdata))
        await env.read("LOG_STATUS")
        await settled(env)
        await env.write("LOG_POP", 1)

    for k in range(5):
        await env.report(0, Report(0, 1210 + k, 2))
        await settled(env)
        start = env.cycle + 2
        env.report_at(0, Report(0, 1220 + k, 3), start)
        env.post(1, "LOG_POP", 1, at=start + 4 + k)
        await env.transfer(0, "LOG_HEAD1")
        await env.read("LOG_STATUS")
        await settled(env)
        await env.pop_all()
    await env.audit()


# -----------------------------------------------------------------------------
# Leak limits
# -----------------------------------------------------------------------------
@errlog_test()
async def leak_period_limits(env):
    """A write of LEAK_PERIOD_HI restarts the period; a period of 1 ticks at every edge."""
    await env.write("THRESHOLD", 15)
    for offset in (19, 20, 21):
        line = (1300 + offset, 1)
        await env.write("LEAK_PERIOD_LO", 20)
        await env.cycles(7)
        start = env.cycle + 2
        env.report_at(0, Report(0, *line), start - 1)
        env.report_at(0, Report(0, *line), start + 2 + offset - 6)
        await env.transfer(1, "LEAK_PERIOD_HI", 0, at=start)
        await env.cycles(30)
        await env.write("LEAK_PERIOD_LO", 0)
        await settled(env)
        assert await log_count(env) == (2 if offset == 21 else 1), offset
        await env.pop_all()

    await env.write("LEAK_PERIOD_LO", 1)
    env.data.configure(rate=0.6, hot=[(1400, 0), (1401, 1), (1402, 2)], hot_share=0.8,
                       sets=(1400, 1403))
    env.tag.configure(rate=0.3, hot=[(1400, 0)], hot_share=0.5, sets=(1400, 1403))
    await env.cycles(150)
    await settled(env)
    await env.write("LEAK_PERIOD_LO", 0)
    await env.audit()


# -----------------------------------------------------------------------------
# Warm reset against work in flight
# -----------------------------------------------------------------------------
@errlog_test()
async def command_across_warm_reset(env):
    """An insert with eviction whose CMD write performs at W0 and up to five edges before it."""
    env.acker.configure(weights={"prompt": 1.0}, delay=(1, 3))
    wrong = []
    for k in range(6):
        start = env.cycle + 2
        env.post(1, "CMD", cmd_word((1500 + k, 2), OP_INSERT_EVICT), at=start)
        await env.until_cycle(start + k - 1)
        await env.warm_reset(low=3)
        await settled(env)
        status = await env.read("CMD_STATUS")
        irq = await env.read("IRQ_STATUS")
        # Only the command performed after the reset (k = 0) shows its result
        # in CMD_STATUS; the others end inside the reset or before it
        expected = 0x02 if k == 0 else 0
        if k != 1 and (status & 0x73 != expected or not irq & IRQ_CMD_DONE):
            wrong.append((k, hex(status), hex(irq)))
        await env.write("IRQ_STATUS", IRQ_ALL)
        assert (await result_of(env, (1500 + k, 2), OP_REMOVE))[0] == RES_OK, k
    await env.audit()
    assert not wrong, f"command result lost in the reset at (k, CMD_STATUS, IRQ_STATUS) {wrong}"


@errlog_test()
async def candidate_across_warm_reset(env):
    """A candidate whose result edge falls before, inside and after a warm reset: is its eviction owed."""
    env.acker.configure(weights={"prompt": 1.0}, delay=(1, 3))
    for k in range(8):
        start = env.cycle + 2
        env.report_at(0, Report(1, 1600 + k, 4, 3, 3, 0), start)
        await env.until_cycle(start + 3 + k)
        await env.warm_reset(low=3)
        await settled(env)
        assert (await result_of(env, (1600 + k, 4), OP_REMOVE))[0] == RES_OK, k
    await env.audit()


@errlog_test()
async def acks_across_warm_reset(env):
    """An acknowledge in every cycle around a warm reset: those from W0 to W1 - 1 are not counted."""
    fall = env.cycle + 3
    for cycle in range(fall - 2, fall + 9):
        env.ack_at(cycle % 64, cycle)
    await env.until_cycle(fall)
    w0, w1 = await env.warm_reset(low=3)
    assert (w0, w1) == (fall + 3, fall + 6)
    await env.cycles(8)
    assert await env.read("STALE_ACKS") == 8
    await env.audit()

# =============================================================================
# test_errlog_corner.py
# Error logger error cases and meeting rules
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import (
    COUNTING, EV_RETIRE, EV_TIMEOUT, IRQ_ALL, IRQ_CMD_DONE, IRQ_DATA_LOST, IRQ_EVENT,
    IRQ_LOG_DROP, IRQ_REFUSED, IRQ_SATURATED, IRQ_STALE_ACK, IRQ_TAG_LOST, IRQ_TIMEOUT,
    IRQ_UNCORR, IRQ_UNTRACKED, OP_INSERT, OP_INSERT_EVICT, OP_REMOVE, PARKED, Report,
)
from test_errlog_review import command, hot, log_count, request_for


async def settled(env):
    await env.quiesce(extra=12)


def kinds(events):
    return [w[0] & 3 for w in events]


# -----------------------------------------------------------------------------
# Error cases
# -----------------------------------------------------------------------------
@errlog_test()
async def queue_full_loss(env):
    """A full data queue loses correctable reports, sets DATA_LOST and raises irq_o."""
    await env.write("IRQ_ENABLE", IRQ_DATA_LOST)
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(60)
    await settled(env)
    assert await env.read("IRQ_STATUS") & IRQ_DATA_LOST
    assert (await env.read_wide("DATA_LOST_LO"))[0] > 0
    await env.write("IRQ_STATUS", IRQ_ALL)
    await env.cycles(3)
    await env.audit()


@errlog_test()
async def tracker_all_pending(env):
    """Uncorrectable reports on new lines at full rate leave every entry pending, and the rest untracked."""
    env.data.configure(rate=1.0, distinct=True, uc_share=1.0)
    env.tag.configure(rate=1.0, distinct=True, uc_share=1.0)
    await env.cycles(120)
    await settled(env)
    assert await env.read("UNTRACKED") > 0
    events = await env.drain_log()
    assert any((w[0] >> 4) & 1 for w in events)
    await env.audit()


@errlog_test()
async def log_full_drop(env):
    """Events beyond 64 are dropped and counted."""
    env.data.configure(rate=0.5, distinct=True)
    await env.cycles(200)
    await settled(env)
    assert await log_count(env) == 64
    assert await env.read("LOST_EVENTS") > 0
    await env.audit()


@errlog_test()
async def stray_acknowledges(env):
    """Acknowledges without a request or with another tag are counted and change nothing."""
    env.acker.configure(weights={"prompt": 1.0, "wrong": 1.0}, stray=0.05)
    await env.write("THRESHOLD", 2)
    env.data.configure(rate=0.3, hot=[(10, 1), (11, 2), (12, 3)], hot_share=0.7, sets=(0, 31))
    await env.cycles(800)
    await settled(env)
    assert await env.read("STALE_ACKS") > 0
    await env.audit()


@errlog_test()
async def warm_reset_during_request(env):
    """A warm reset drops the request and owed bits; the lines stay retired and masked."""
    env.acker.configure(weights={"never": 1.0})
    for k in range(3):
        await command(env, (30 + k, k), OP_INSERT_EVICT)
    await request_for(env, 0)
    env.lookup_fixed = 31
    await env.warm_reset(low=4)
    assert not env.model.owed
    await env.cycles(6)
    words = await env.read_table()
    assert all(w >> 31 and not (w >> 29) & 3 for w in words[:3])
    env.lookup_fixed = None
    await env.audit()


# -----------------------------------------------------------------------------
# Meeting rules
# -----------------------------------------------------------------------------
@errlog_test()
async def tick_and_report(env):
    """A leak tick and a report at one edge both apply, the tick first."""
    await env.write("THRESHOLD", 15)
    await env.write("LEAK_PERIOD_LO", 0)
    for offset in (0, 1, -1):
        line = (90 + offset, 4)
        await env.report(0, Report(0, *line))
        await settled(env)
        transfer = await env.transfer(1, "LEAK_PERIOD_LO", 40)
        tick = transfer.end_cycle + 40
        env.report_at(0, Report(0, *line), tick - 6 + offset)
        await env.until_cycle(tick + 8)
        await env.write("LEAK_PERIOD_LO", 0)
        await env.write("TRACK_INDEX", env.model.tracked(line))
        word = await env.read("TRACK_DATA")
        assert (word >> 28) & 3 == COUNTING and word & 0xF == 1
    await env.audit()


@errlog_test()
async def command_and_candidate(env):
    """A software command and a tracker candidate arriving at one edge: the candidate goes first."""
    await env.write("THRESHOLD", 1)
    await env.cycles(4)
    start = env.cycle
    env.report_at(0, Report(0, 77, 7), start)
    await env.transfer(1, "CMD", (78 << 16) | (8 << 12) | OP_INSERT, at=start + 4)
    await settled(env)
    words = await env.read_table()
    assert ((words[0] >> 16) & 0x7FF, (words[0] >> 12) & 0xF) == (77, 7)
    assert ((words[1] >> 16) & 0x7FF, (words[1] >> 12) & 0xF) == (78, 8)
    await env.audit()


@errlog_test()
async def remove_outstanding(env):
    """A remove of a requested line drops the request without a timeout; its acknowledge is stale."""
    env.acker.configure(weights={"never": 1.0})
    await command(env, (55, 5), OP_INSERT_EVICT)
    await command(env, (56, 6), OP_INSERT_EVICT)
    await request_for(env, 0)
    await env.cycles(5)
    await command(env, (55, 5), OP_REMOVE)
    await request_for(env, 1, limit=10)
    env.ack_at(0, env.cycle + 2)
    env.ack_at(1, env.cycle + 4)
    await settled(env)
    assert await env.read("STALE_ACKS") == 1
    events = await env.drain_log()
    assert EV_TIMEOUT not in kinds(events)
    await env.audit()


@errlog_test()
async def ack_at_timeout(env):
    """An acknowledge in the request's last cycle completes it; one in the cycle after is stale."""
    env.acker.configure(weights={"never": 1.0})
    await env.write("TIMEOUT", 10)
    env.post(1, "CMD", (20 << 16) | (2 << 12) | OP_INSERT_EVICT)
    rise = await request_for(env, 0)
    env.ack_at(0, rise + 9)
    await env.cycles(12)
    env.post(1, "CMD", (21 << 16) | (3 << 12) | OP_INSERT_EVICT)
    rise = await request_for(env, 1)
    env.ack_at(1, rise + 10)
    await env.cycles(20)
    await settled(env)
    assert await env.read("STALE_ACKS") == 1
    events = await env.drain_log()
    assert kinds(events) == [EV_RETIRE, EV_RETIRE, EV_TIMEOUT]
    await env.audit()


@errlog_test()
async def pop_at_write_edge(env):
    """A pop at the edge an event is written keeps the count; with the log full the event is dropped."""
    await env.report(0, Report(0, 1, 1))
    await settled(env)
    start = env.cycle
    env.report_at(0, Report(0, 2, 2), start)
    await env.transfer(1, "LOG_POP", 1, at=start + 6)
    await settled(env)
    assert await env.read("LOG_STATUS") == (1 << 31) | 1
    assert (await env.read("LOG_HEAD1")) >> 16 == 2

    for k in range(63):
        await command(env, (400 + k // 2, k % 2), OP_INSERT)
    await settled(env)
    assert await log_count(env) == 64
    start = env.cycle
    env.report_at(0, Report(0, 3, 3), start)
    await env.transfer(1, "LOG_POP", 1, at=start + 6)
    await settled(env)
    assert await log_count(env) == 63 and await env.read("LOST_EVENTS") == 1
    await env.audit()


@errlog_test()
async def first_clear_at_report(env):
    """A first-error clear at the edge of a report takes that report into the cleared register."""
    await env.report(0, Report(1, 5, 5, 50, 500, 0))
    await env.report(1, Report(0, 6, 6, 131, 600, 7))
    await settled(env)
    start = env.cycle
    env.report_at(1, Report(1, 8, 8, 132, 800, 0), start)
    env.report_at(0, Report(0, 9, 9, 90, 900, 9), start)
    await env.transfer(1, "FIRST_CLEAR", 3, at=start)
    await settled(env)
    ue = await env.read("FIRST_UE0")
    ce = await env.read("FIRST_CE0")
    assert ue >> 30 == 2 and (ue >> 16) & 0x7FF == 8 and (ue >> 29) & 1
    assert ce >> 30 == 2 and (ce >> 16) & 0x7FF == 9
    await env.audit()


@errlog_test()
async def inject_and_report(env):
    """An injection and a port report reach the pick in one cycle, from each pick position."""
    await env.write("THRESHOLD", 15)
    for lead in (None, 0, 1):
        await env.write("INJECT0", (603 << 16) | (3 << 12) | 7)
        start = env.cycle + 2
        if lead is not None:
            env.report_at(lead, Report(0, 600, 0), start - 1)
        env.report_at(0, Report(0, 601, 1), start)
        env.report_at(1, Report(0, 602, 2), start)
        await env.transfer(1, "INJECT1", 1, at=start)
        await settled(env)
    events = await env.drain_log()
    assert any((w[0] >> 3) & 1 for w in events)
    await env.audit()


@errlog_test()
async def threshold_write_unparks(env):
    """THRESHOLD and WAY_CAP writes return parked entries to counting."""
    await command(env, (40, 0), OP_INSERT)
    await command(env, (40, 1), OP_INSERT)
    await hot(env, 0, (40, 7), 6)
    await settled(env)
    index = env.model.tracked((40, 7))
    await env.write("TRACK_INDEX", index)
    assert (await env.read("TRACK_DATA") >> 28) & 3 == PARKED
    for name, value in (("THRESHOLD", 8), ("WAY_CAP", 2)):
        await env.write(name, value)
        assert (await env.read("TRACK_DATA") >> 28) & 3 == COUNTING
        await hot(env, 0, (40, 7), 8)
        await settled(env)
        assert (await env.read("TRACK_DATA") >> 28) & 3 == PARKED
    await env.audit()


@errlog_test()
async def irq_clear_at_cause(env):
    """An IRQ_STATUS clear at the edge of its cause leaves the bit set and irq_o high."""
    await env.write("IRQ_ENABLE", IRQ_UNCORR)
    start = env.cycle
    env.report_at(0, Report(1, 11, 1))
    await env.transfer(1, "IRQ_STATUS", IRQ_ALL, at=start)
    await env.cycles(3)
    assert await env.read("IRQ_STATUS") & IRQ_UNCORR
    await env.write("IRQ_STATUS", IRQ_ALL)
    await settled(env)
    await env.audit()


@errlog_test()
async def fatal_clear_at_report(env):
    """A FATAL clear at the edge of a fatal report leaves fatal_o high, whether it was high or low."""
    for _ in range(2):
        start = env.cycle
        env.report_at(1, Report(1, 12, 2, 129, 3, 0), start)
        await env.transfer(1, "FATAL", 1, at=start)
        await env.cycles(3)
        assert await env.read("FATAL") == 1
    await env.write("FATAL", 1)
    await settled(env)
    assert await env.read("FATAL") == 0
    await env.audit()


@errlog_test()
async def report_before_warm_reset(env):
    """Reports in the two cycles before the warm reset's first edge, and queued reports, against LOST."""
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(30)
    fall = env.cycle
    env.report_at(0, Report(0, 13, 3, 1, 1, 1), fall + 1)
    env.report_at(0, Report(1, 14, 4, 2, 2, 0), fall + 2)
    await env.warm_reset(low=3)
    env.tag.stop()
    await settled(env)
    for port in (0, 1):
        seen, kept, _ = await env.conservation(port)
        assert seen == kept
    assert (await env.read_wide("DATA_LOST_LO"))[0] >= 1
    await env.audit()


@errlog_test()
async def events_in_one_cycle(env):
    """A tracker event and a RETIRE event in one cycle, followed by tracker events, keep their order."""
    await env.write("THRESHOLD", 15)
    for lead in (0, 1, 2):
        start = env.cycle + 2
        for k in range(4):
            env.report_at(0, Report(0, 200 + 10 * lead + k, 1), start + lead + k)
        await env.transfer(1, "CMD", ((300 + lead) << 16) | (2 << 12) | OP_INSERT, at=start)
        await settled(env)
    events = await env.drain_log()
    assert len(events) == 15
    await env.audit()


@errlog_test()
async def enable_write_at_report(env):
    """Reports in the cycles around a CTRL write that disables, then enables, each kind."""
    for ctrl in (0x25, 0x27, 0x26, 0x27):
        for offset in (-1, 0, 1, 2):
            await env.cycles(3)
            start = env.cycle
            env.report_at(0, Report(0, 20 + offset, 1), start + 2 + offset)
            env.report_at(1, Report(0, 30 + offset, 1), start + 2 + offset)
            await env.transfer(1, "CTRL", ctrl, at=start)
            await env.write("CTRL", 0x27 if ctrl != 0x27 else 0x24)
    await env.write("CTRL", 0x27)
    await settled(env)
    await env.audit()


@errlog_test()
async def timeout_at_result_edge(env):
    """A withdrawal at an insert's result edge: the TIMEOUT event follows one cycle later."""
    env.acker.configure(weights={"never": 1.0})
    await env.write("TIMEOUT", 20)
    await command(env, (80, 1), OP_INSERT_EVICT)
    rise = await request_for(env, 0)
    await env.transfer(1, "CMD", (81 << 16) | (2 << 12) | OP_INSERT, at=rise + 14)
    await settled(env)
    events = await env.drain_log()
    assert kinds(events) == [EV_RETIRE, EV_RETIRE, EV_TIMEOUT]
    assert events[2][3] == events[1][3] + 1
    await env.audit()


@errlog_test()
async def remove_oldest_owed_at_rise(env):
    """A remove of the oldest owed entry at the edge the next request rises: the request is for the one after."""
    env.acker.configure(weights={"never": 1.0})
    for k in range(3):
        await command(env, (90 + k, k), OP_INSERT_EVICT)
    rise = await request_for(env, 0)
    env.ack_at(0, rise + 10)
    await env.transfer(1, "CMD", (91 << 16) | (1 << 12) | OP_REMOVE, at=rise + 6)
    await request_for(env, 2, limit=30)
    assert env.cycle == rise + 12
    env.ack_at(2, env.cycle + 3)
    await settled(env)
    await env.audit()


# -----------------------------------------------------------------------------
# Interrupt timing of each cause
# -----------------------------------------------------------------------------
async def provoke(env, cause):
    if cause == IRQ_EVENT:
        await env.report(0, Report(0, 1234, 1))
    elif cause in (IRQ_DATA_LOST, IRQ_TAG_LOST):
        env.data.configure(rate=1.0, distinct=True)
        env.tag.configure(rate=1.0, distinct=True)
        await env.cycles(40)
    elif cause == IRQ_REFUSED:
        await env.write("WAY_CAP", 1)
        await command(env, (1300, 1), OP_INSERT)
        await command(env, (1300, 2), OP_INSERT)
    elif cause == IRQ_TIMEOUT:
        env.acker.configure(weights={"never": 1.0})
        await env.write("TIMEOUT", 5)
        await command(env, (1301, 3), OP_INSERT_EVICT)
    elif cause == IRQ_LOG_DROP:
        env.data.configure(rate=0.5, distinct=True)
        await env.cycles(200)
    elif cause == IRQ_UNCORR:
        await env.report(1, Report(1, 1302, 4, 130, 1, 0))
    elif cause == IRQ_CMD_DONE:
        await command(env, (1303, 5), OP_REMOVE)
    elif cause == IRQ_STALE_ACK:
        env.ack_at(7)
    elif cause == IRQ_UNTRACKED:
        env.data.configure(rate=1.0, distinct=True, uc_share=1.0)
        env.tag.configure(rate=1.0, distinct=True, uc_share=1.0)
        await env.cycles(120)


@errlog_test()
async def irq_each_cause(env):
    """Each cause alone sets its IRQ_STATUS bit at its edge and raises irq_o one edge later."""
    for bit in range(11):
        cause = 1 << bit
        if cause == IRQ_SATURATED:
            continue
        env.dut._log.info("interrupt cause %d from cycle %d", bit, env.cycle)
        await env.write("IRQ_ENABLE", cause)
        await provoke(env, cause)
        await settled(env)
        assert await env.read("IRQ_STATUS") & cause, f"cause {bit} not set"
        await env.write("IRQ_ENABLE", 0)
        await env.write("IRQ_STATUS", IRQ_ALL)
        await env.cycles(3)
    await env.audit()

# =============================================================================
# test_errlog_cov.py
# Error logger cases that the coverage run found unreached
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import Report

INJECT_BUSY_ERRORS = []


def inject_word(line):
    return (line[0] << 16) | (line[1] << 12) | 0x21


# -----------------------------------------------------------------------------
# Injection busy
# -----------------------------------------------------------------------------
@errlog_test()
async def inject_write_while_busy(env):
    """A lone injection, then two back to back while both ports hold a report: the second may meet INJECT_BUSY."""
    errors = 0
    for offset in range(1, 7):
        await env.quiesce()
        await env.write("INJECT0", inject_word((700 + offset, 3)))
        start = env.cycle + 2
        lone = env.post(1, "INJECT1", 0x12, at=start)
        first = env.post(1, "INJECT1", 0x13)
        second = env.post(1, "INJECT1", 0x14)
        env.report_at(0, Report(0, 600 + offset, 1, 5, 40, 7), start + offset)
        env.report_at(1, Report(0, 650 + offset, 2, 130, 41, 8), start + offset)
        for transfer in (lone, first, second):
            await transfer.done.wait()
        env.check()
        assert not lone.err and not first.err
        errors += second.err
    await env.quiesce()
    assert errors, "no INJECT1 write met STATUS.INJECT_BUSY"
    await env.audit()


# -----------------------------------------------------------------------------
# Transfer at the warm reset's first edge
# -----------------------------------------------------------------------------
@errlog_test()
async def transfer_due_at_warm_entry(env):
    """A write whose performing edge would be W0 waits and is performed once after the reset."""
    for offset in range(-1, 3):
        await env.cycles(20)
        write = env.post(1, "IRQ_ENABLE", 0x100 + offset + 1, at=env.cycle + offset + 2)
        await env.warm_reset(low=3)
        await write.done.wait()
        env.check()
        assert not write.err
    await env.cycles(10)
    await env.audit()


# -----------------------------------------------------------------------------
# High-word snapshots
# -----------------------------------------------------------------------------
@errlog_test()
async def counter_high_from_snapshot(env):
    """A counter that saturates between the reads of its low and high words: the high word is the snapshot."""
    assert env.counter_w == 8
    start = env.cycle + 2
    for k in range(253):
        env.report_at(0, Report(0, 100 + k % 200, k % 16, 3, 9, 1), start + k)
    await env.until_cycle(start + 253)
    await env.quiesce()

    begin = env.cycle + 2
    low = env.post(0, "DATA_CORRECTABLE_LO", at=begin)
    high = env.post(0, "DATA_CORRECTABLE_HI")
    for k in range(8):
        env.report_at(0, Report(0, 400 + k, 1, 3, 9, 1), begin + k)
    await low.done.wait()
    await high.done.wait()
    env.check()
    assert low.rdata < 255 and not high.rdata >> 31, (low.rdata, high.rdata)
    await env.quiesce()
    value, saturated = await env.read_wide("DATA_CORRECTABLE_LO")
    assert value == 255 and saturated
    await env.audit()


@errlog_test()
async def time_high_from_snapshot(env):
    """TIME_HI after the low word wraps between the two reads returns the snapshot."""
    time_q = env.dut.u_top.u_log.time_q
    offset = env.model.time - int(time_q.value)
    near = (1 << 32) - 3
    time_q.value = near
    env.model.time = near + offset
    low = env.post(0, "TIME_LO")
    high = env.post(0, "TIME_HI")
    await low.done.wait()
    await high.done.wait()
    env.check()
    assert low.rdata > 0xFFFF_0000 and high.rdata & 0xFFFF == 0, (low.rdata, high.rdata)
    value = await env.read_wide("TIME_LO")
    assert value[0] >> 32 == 1
    await env.audit()

# =============================================================================
# test_errlog_reset.py
# Error logger resets in traffic
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import IRQ_ALL, Report


async def traffic(env):
    await env.write("THRESHOLD", 2)
    await env.write("TIMEOUT", 40)
    await env.write("IRQ_ENABLE", IRQ_ALL)
    env.acker.configure(weights={"prompt": 3.0, "never": 1.0, "wrong": 1.0}, stray=0.01)
    env.data.configure(rate=0.7, hot=[(3, 3), (4, 4)], hot_share=0.4, uc_share=0.05,
                       sets=(0, 63))
    env.tag.configure(rate=0.5, distinct=True, uc_share=0.02)


def first_cycle(env, cycle, name):
    """A read set up and a report in ``cycle``, the first after a reset."""
    env.report_at(0, Report(0, 2000, 15, 99, 1000, 100), cycle)
    return env.post(0, name, at=cycle)


async def settle_and_audit(env):
    await env.quiesce(extra=60)
    for port in (0, 1):
        seen, kept, _ = await env.conservation(port)
        assert seen == kept, f"port {port}: {seen} reports, {kept} accounted"
    await env.audit()


# -----------------------------------------------------------------------------
# Power-on reset
# -----------------------------------------------------------------------------
@errlog_test()
async def power_on_reset_in_traffic(env):
    """A power-on reset in traffic clears everything; a read and a report in its first cycle."""
    await traffic(env)
    for low in (3, 1):
        await env.cycles(400)
        assert env.model.table_lines()
        release = env.cycle + low + 4
        read = first_cycle(env, release, "DATA_CORRECTABLE_LO")
        assert await env.power_on_reset(low=low) == release
        await read.done.wait()
        assert read.setup_cycle == release
        await traffic(env)
    await settle_and_audit(env)


# -----------------------------------------------------------------------------
# Warm reset
# -----------------------------------------------------------------------------
@errlog_test()
async def warm_reset_in_traffic(env):
    """A warm reset in traffic keeps the sticky state; a read and a report in its first cycle."""
    await traffic(env)
    for low in (2, 3, 7):
        await env.cycles(400)
        release = env.cycle + low + 3
        read = first_cycle(env, release, "IRQ_STATUS")
        _, w1 = await env.warm_reset(low=low)
        assert w1 == release
        await read.done.wait()
        assert read.setup_cycle == release
        await traffic(env)
    await settle_and_audit(env)


@errlog_test()
async def access_during_reset(env):
    """Transfers set up inside a warm or power-on reset wait and complete after it."""
    await traffic(env)
    await env.cycles(200)
    fall = env.cycle
    read = env.post(0, "UNTRACKED", at=fall + 3)
    await env.warm_reset(low=4)
    await read.done.wait()
    write = env.post(1, "THRESHOLD", 5, at=env.cycle + 3)
    await env.warm_reset(low=3)
    await write.done.wait()
    assert await env.read("THRESHOLD") == 5

    await env.cycles(100)
    read = env.post(0, "ID", at=env.cycle + 2)
    await env.power_on_reset(low=4)
    await read.done.wait()
    assert read.rdata == 0x4247_4C01
    await traffic(env)
    await env.cycles(100)
    await settle_and_audit(env)


@errlog_test()
async def first_cycle_after_power_on(env):
    """Reports in the last cycle of a power-on reset and the first after it, then a read alone."""
    release = env.cycle + 3 + 4
    env.report_at(1, Report(1, 1500, 5, 134, 2000, 0), release - 1)
    env.report_at(1, Report(1, 1501, 6, 135, 2001, 0), release)
    await env.power_on_reset(low=3)
    await env.cycles(10)
    assert (await env.read_wide("TAG_UNCORRECTABLE_LO"))[0] == 1
    assert (await env.read("FIRST_UE0") >> 16) & 0x7FF == 1501

    release = env.cycle + 3 + 4
    read = env.post(0, "ID", at=release)
    await env.power_on_reset(low=3)
    await read.done.wait()
    assert read.end_cycle == release + 2, f"PREADY in cycle {read.end_cycle - release} after release"

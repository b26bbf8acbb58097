# =============================================================================
# test_errlog_sat.py
# Error logger counters at saturation, CounterW of 8
# =============================================================================

from errlog_env import errlog_test
from model.errlog_model import IRQ_SATURATED, Report


@errlog_test()
async def counters_saturate(env):
    """Counters of 8 bits: exact below the maximum, then held with SATURATED and one interrupt each."""
    assert env.counter_w == 8
    await env.write("IRQ_ENABLE", IRQ_SATURATED)
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, hot=[(9, 9)], hot_share=0.6, sets=(0, 15))
    await env.cycles(150)
    await env.quiesce()
    for port in (0, 1):
        seen, kept, saturated = await env.conservation(port)
        assert seen == kept and not saturated, f"port {port}: {seen} reports, {kept} accounted"
    assert not await env.read("IRQ_STATUS") & IRQ_SATURATED

    env.data.configure(rate=1.0)
    env.tag.configure(rate=1.0)
    await env.cycles(300)
    await env.quiesce()
    assert await env.read("IRQ_STATUS") & IRQ_SATURATED
    value, saturated = await env.read_wide("DATA_CORRECTABLE_LO")
    assert value == 255 and saturated
    await env.write("IRQ_STATUS", IRQ_SATURATED)

    env.data.configure(rate=1.0)
    await env.cycles(100)
    await env.quiesce()
    await env.audit()


@errlog_test()
async def merged_and_lost_saturate(env):
    """MERGED taking a repeat count past its maximum, and LOST of a full tag queue."""
    env.tag.configure(rate=1.0, distinct=True)
    start = env.cycle
    for k in range(1500):
        env.report_at(0, Report(0, 50 + (k // 15) % 4, 2), start + k)
    await env.until_cycle(start + 1500)
    await env.quiesce()
    for name in ("DATA_MERGED_LO", "TAG_LOST_LO", "TAG_CORRECTABLE_LO"):
        value, saturated = await env.read_wide(name)
        assert value == 255 and saturated, f"{name} reads {value}, SATURATED {saturated}"
    await env.audit()

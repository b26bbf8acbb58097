# =============================================================================
# test_errlog_long.py
# Error logger long runs outside continuous integration
# =============================================================================

import cocotb

from errlog_env import errlog_test, figure
from test_errlog_random import walk

CONSERVATION_CYCLES = int(cocotb.plusargs.get("conservation_cycles", 100_000))
LONG_WALK_CYCLES = 40_000


@errlog_test()
async def conservation_full_rate(env):
    """Both ports at one report a cycle for 100,000 cycles with warm resets: every report accounted."""
    env.data.configure(rate=1.0, hot=[(1, 1), (2, 2), (3, 3)], hot_share=0.5, uc_share=0.02,
                       sets=(0, 255))
    env.tag.configure(rate=1.0, distinct=True, uc_share=0.02)
    env.acker.configure(weights={"prompt": 3.0, "late": 1.0, "never": 1.0}, delay=(0, 30))
    await env.write("TIMEOUT", 200)
    start = env.cycle
    for part in range(4):
        await env.cycles(CONSERVATION_CYCLES // 4 + 50)
        if part < 3:
            await env.warm_reset(low=3)
            await env.write("TIMEOUT", 200)
    cycles = env.cycle - start
    assert cycles >= CONSERVATION_CYCLES
    await env.quiesce()
    for port, name in ((0, "data"), (1, "tag")):
        seen, kept, saturated = await env.conservation(port)
        figure(f"conservation at full rate over {cycles} cycles with 3 warm resets, {name} port: "
               f"{seen} reports counted, {kept} merged, processed or lost")
        assert seen == kept and not saturated
        assert seen >= cycles - 100
    await env.audit()


def long_walk(seed):
    async def body(env):
        await walk(env, seed, LONG_WALK_CYCLES)

    body.__name__ = body.__qualname__ = f"long_walk_{seed}"
    body.__doc__ = f"Random walk of {LONG_WALK_CYCLES} cycles on seed {seed}."
    return errlog_test()(body)


for _seed in (21, 22, 23):
    globals()[f"long_walk_{_seed}"] = long_walk(_seed)

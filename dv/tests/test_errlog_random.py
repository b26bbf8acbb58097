# =============================================================================
# test_errlog_random.py
# Error logger random walks on fixed seeds
# =============================================================================

import random

import cocotb

from errlog_env import ErrlogEnv, errlog_test
from model.errlog_model import IRQ_ALL, MAPPED, OP_INSERT, OP_INSERT_EVICT, OP_REMOVE, REG

WALK_CYCLES = int(cocotb.plusargs.get("walk_cycles", 5000))
WALK_SEEDS = [int(s) for s in str(cocotb.plusargs.get("walk_seeds", "11_12")).split("_")]
READABLE = sorted(a for a in MAPPED if a not in (REG["LOG_POP"], REG["FIRST_CLEAR"]))


# -----------------------------------------------------------------------------
# Settings of one phase
# -----------------------------------------------------------------------------
def draw_traffic(rng, env):
    hot = [(rng.randrange(64), rng.randrange(16)) for _ in range(rng.randint(1, 4))]
    for source in env.sources:
        style = rng.choice(["idle", "hot", "mixed", "burst", "full"])
        if style == "idle":
            source.configure(rate=0.0)
        elif style == "hot":
            source.configure(rate=rng.uniform(0.3, 1.0), hot=hot, hot_share=0.9,
                             uc_share=0.01, distinct=False, sets=(0, 63))
        elif style == "mixed":
            source.configure(rate=rng.uniform(0.1, 0.8), hot=hot, hot_share=0.4,
                             uc_share=rng.choice([0.0, 0.02, 0.1]), distinct=False,
                             sets=(0, rng.choice([31, 255, 2047])))
        elif style == "burst":
            source.configure(rate=1.0, distinct=True, uc_share=rng.choice([0.0, 0.05]))
        else:
            source.configure(rate=1.0, hot=hot, hot_share=0.5, uc_share=0.05, distinct=False,
                             sets=(0, 127))
    env.acker.configure(weights={"prompt": rng.uniform(1, 4), "late": rng.uniform(0, 1),
                                 "wrong": rng.uniform(0, 1), "never": rng.uniform(0, 1)},
                        delay=(0, rng.choice([3, 12, 40])), stray=rng.choice([0.0, 0.0, 0.01]))


async def software_step(rng, env):
    model = env.model
    action = rng.choices(
        ["read", "threshold", "way_cap", "timeout", "leak", "command", "inject", "irq",
         "fatal", "first", "pop", "window"],
        [6, 1, 1, 1, 1, 3, 2, 1, 1, 1, 3, 1])[0]
    if action == "read":
        address = rng.choice(READABLE) if rng.random() < 0.95 else rng.randrange(0, 4096, 4)
        await env.transfer(0, address)
    elif action == "threshold":
        await env.transfer(1, "THRESHOLD", rng.randint(0, 15))
    elif action == "way_cap":
        await env.transfer(1, "WAY_CAP", rng.randint(0, 4))
    elif action == "timeout" and not model.req:
        await env.transfer(1, "TIMEOUT", rng.choice([0, 3, 20, 80, 400]))
    elif action == "leak":
        await env.transfer(1, "LEAK_PERIOD_LO", rng.choice([0, 1, 7, 60, 300, 2000]))
    elif action == "command":
        lines = list(model.table_lines())
        op = rng.choice([OP_INSERT, OP_INSERT_EVICT, OP_REMOVE, OP_REMOVE, 3])
        if op == OP_REMOVE and lines and rng.random() < 0.8:
            line = rng.choice(lines)
        else:
            line = (rng.randrange(128), rng.randrange(16))
        await env.transfer(1, "CMD", (line[0] << 16) | (line[1] << 12) | op)
    elif action == "inject":
        word = ((rng.random() < 0.3) << 31 | (rng.random() < 0.5) << 30
                | rng.randrange(64) << 16 | rng.randrange(16) << 12 | rng.randrange(256))
        await env.transfer(1, "INJECT0", word)
        await env.transfer(1, "INJECT1", rng.randrange(256) << 16 | rng.randrange(2048))
    elif action == "irq":
        await env.transfer(1, "IRQ_ENABLE", rng.randrange(IRQ_ALL + 1))
        await env.transfer(1, "IRQ_STATUS", rng.randrange(IRQ_ALL + 1))
    elif action == "fatal":
        await env.transfer(1, "CTRL", rng.choice([0x27, 0x37, 0x07, 0x25, 0x26, 0x23]))
        await env.transfer(1, "FATAL", 1)
    elif action == "first":
        await env.transfer(1, "FIRST_CLEAR", rng.randint(1, 3))
    elif action == "pop":
        for _ in range(rng.randint(1, 6)):
            await env.transfer(0, "LOG_HEAD0")
            await env.transfer(1, "LOG_POP", 1)
    elif action == "window":
        await env.transfer(1, "TABLE_INDEX", rng.randrange(64))
        await env.transfer(0, "TABLE_DATA")
        await env.transfer(1, "TRACK_INDEX", rng.randrange(32))
        await env.transfer(0, "TRACK_DATA")


async def walk(env, seed, cycles):
    rng = random.Random(seed)
    end = env.cycle + cycles
    while env.cycle < end:
        draw_traffic(rng, env)
        phase_end = min(end, env.cycle + rng.randint(200, 900))
        while env.cycle < phase_end:
            await software_step(rng, env)
            await env.cycles(rng.choice([0, 1, 3, 10, 40]))
        event = rng.random()
        if event < 0.15:
            await env.until(lambda: not env.model.cmd_busy and not env.model.inject_valid,
                            200, "command and injection taken")
            if 0 < env.model.leak_period < 8:
                await env.transfer(1, "LEAK_PERIOD_LO", 60)
            await env.warm_reset(low=rng.randint(2, 6))
        elif event < 0.18:
            await env.power_on_reset(low=rng.randint(1, 5))
    await env.quiesce(extra=80)
    for port in (0, 1):
        seen, kept, saturated = await env.conservation(port)
        assert seen == kept or saturated, f"port {port}: {seen} reports, {kept} accounted"
    await env.audit()


def walk_test(seed, cycles):
    async def body(env: ErrlogEnv):
        await walk(env, seed, cycles)

    body.__name__ = body.__qualname__ = f"random_walk_{seed}"
    body.__doc__ = f"Random walk of {cycles} cycles on seed {seed}."
    return errlog_test()(body)


for _seed in WALK_SEEDS:
    globals()[f"random_walk_{_seed}"] = walk_test(_seed, WALK_CYCLES)

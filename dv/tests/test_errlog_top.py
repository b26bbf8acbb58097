# =============================================================================
# test_errlog_top.py
# Error logger latencies, rate, registers and outputs
# =============================================================================

from errlog_env import errlog_test, figure
from model.errlog_model import (
    COUNTER_BASE, CTRL_FATAL_DATA, CTRL_RESET, EV_ERROR, EV_RETIRE, ID_VALUE, IRQ_ALL,
    LEAK_RESET, REG, TIMEOUT_RESET, Report,
)

# -----------------------------------------------------------------------------
# Register table: name, reset value, writable bits
# -----------------------------------------------------------------------------
RW_REGISTERS = [
    ("CTRL",           CTRL_RESET,             0x0000_0037),
    ("THRESHOLD",      4,                      0x0000_000F),
    ("WAY_CAP",        2,                      0x0000_000F),
    ("LEAK_PERIOD_LO", LEAK_RESET & 0xFFFFFFFF, 0xFFFF_FFFF),
    ("LEAK_PERIOD_HI", 0,                      0x0000_FFFF),
    ("TIMEOUT",        TIMEOUT_RESET,          0xFFFF_FFFF),
    ("IRQ_ENABLE",     0,                      0x0000_07FF),
    ("INJECT0",        0,                      0xC7FF_F0FF),
    ("TABLE_INDEX",    0,                      0x0000_003F),
    ("TRACK_INDEX",    0,                      0x0000_001F),
]
READ_ONLY = ["ID", "STATUS", "TIME_LO", "TIME_HI", "UNTRACKED", "STALE_ACKS", "LOST_EVENTS",
             "FIRST_UE0", "FIRST_UE1", "FIRST_CE0", "FIRST_CE1", "LOG_STATUS", "LOG_HEAD0",
             "LOG_HEAD1", "LOG_HEAD2", "LOG_HEAD3", "LOG_HEAD4", "CMD_STATUS", "TABLE_DATA",
             "TRACK_DATA"]
UNMAPPED = [0x02C, 0x038, 0x0FC, 0x15C, 0x214, 0x31C, 0x408, 0x508, 0x610, 0xFFC]


async def time_offset(env):
    """Time base minus cycle number, from one read of TIME_LO."""
    transfer = await env.transfer(0, "TIME_LO")
    return transfer.rdata - (transfer.end_cycle - 1)


async def event_words(env, count):
    events = await env.drain_log()
    assert len(events) >= count, f"{len(events)} events logged, expected {count}"
    return events


def stamp(words):
    return (words[4] << 32) | words[3]


class FirstHigh:
    """Cycle in which an output bit is first seen high."""

    def __init__(self, name, bit=0):
        self.name = name
        self.bit = bit
        self.cycle = None

    def __call__(self, env, seen):
        if self.cycle is None and seen[self.name] is not None and seen[self.name] >> self.bit & 1:
            self.cycle = env.cycle


# -----------------------------------------------------------------------------
# Latencies at an idle logger
# -----------------------------------------------------------------------------
@errlog_test()
async def latency_figures(env):
    """Report to update, to request, candidate to table, and lookup, at an idle logger."""
    await env.write("THRESHOLD", 1)
    offset = await time_offset(env)
    line = (0x2A5, 9)
    env.lookup_fixed = line[0]
    request = FirstHigh("retire_req_o")
    masked = FirstHigh("lookup_mask_o", line[1])
    env.hooks += [request, masked]
    await env.cycles(3)

    start = await env.report(0, Report(0, line[0], line[1], 17, 300, 5))
    await env.quiesce(extra=20)
    events = await event_words(env, 2)
    assert events[0][0] & 3 == EV_ERROR and events[1][0] & 3 == EV_RETIRE
    update = stamp(events[0]) - offset - start
    table = stamp(events[1]) - stamp(events[0])
    rise = request.cycle - start
    figure(f"report to tracker update: {update} cycles (specification 6, event stamp against TIME)")
    figure(f"report to retire_req_o at threshold: {rise} cycles (specification 11)")
    figure(f"candidate pending to table written: {table} cycles (specification 1 + 3)")
    figure(f"retired way first masked in cycle {masked.cycle - start} after the report, "
           f"request rose in cycle {rise}")
    assert update == 6 and rise == 11 and table == 4
    assert masked.cycle == request.cycle

    # One cycle on the retired set among others
    env.lookup_fixed = line[0] + 1
    await env.cycles(4)
    masked.cycle = None
    env.lookup_fixed = line[0]
    await env.cycles(1)
    probe = env.cycle - 1
    env.lookup_fixed = line[0] + 1
    await env.cycles(6)
    figure(f"lookup set to mask: {masked.cycle - probe} cycles (specification 2)")
    assert masked.cycle - probe == 2


# -----------------------------------------------------------------------------
# Sustained rate
# -----------------------------------------------------------------------------
async def processed_rate(env, cycles):
    first = [await env.transfer(0, f"{p}_PROCESSED_LO") for p in ("DATA", "TAG")]
    await env.cycles(cycles)
    last = [await env.transfer(0, f"{p}_PROCESSED_LO") for p in ("DATA", "TAG")]
    return sum((b.rdata - a.rdata) / (b.end_cycle - a.end_cycle) for a, b in zip(first, last))


@errlog_test()
async def sustained_rate(env):
    """Both ports at one report a cycle: the tracker takes one report every cycle."""
    env.data.configure(rate=1.0, distinct=True)
    env.tag.configure(rate=1.0, distinct=True)
    await env.cycles(60)
    rate = await processed_rate(env, 2000)
    figure(f"tracker sustained rate, both ports distinct lines: {rate:.4f} reports per cycle "
           "(specification 1)")
    assert abs(rate - 1.0) < 0.002

    env.data.configure(distinct=False, hot=[(77, 3)], hot_share=1.0)
    await env.cycles(60)
    rate = await processed_rate(env, 2000)
    figure(f"tracker sustained rate, one hot line and distinct lines: {rate:.4f} reports per "
           "cycle (specification 1)")
    assert abs(rate - 1.0) < 0.002
    await env.quiesce()
    for port in (0, 1):
        seen, kept, saturated = await env.conservation(port)
        assert seen == kept and not saturated, f"port {port}: {seen} reports, {kept} accounted"


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
@errlog_test()
async def register_access(env):
    """Reset values, writable bits, read-only and unmapped errors, strobes and value checks."""
    assert await env.read("ID") == ID_VALUE
    for name, reset, _ in RW_REGISTERS:
        assert await env.read(name) == reset, name
    for name, _, bits in RW_REGISTERS:
        await env.write(name, 0xFFFF_FFFF)
        assert await env.read(name) == bits, name
    for name, reset, _ in RW_REGISTERS:
        await env.write(name, reset)
    for name in READ_ONLY:
        await env.write(name, 0x1234_5678, expect_err=1)
    for address in UNMAPPED:
        await env.transfer(0, address)
        await env.write(address, 1, expect_err=1)
    for strb in (0x0, 0x7, 0xE, 0x1):
        await env.write("CTRL", 0, strb=strb, expect_err=1)
    for name in ("THRESHOLD", "WAY_CAP", "TIMEOUT"):
        await env.write(name, 0, expect_err=1)
    await env.write("CMD", 3, expect_err=1)
    for address in range(COUNTER_BASE, COUNTER_BASE + 80, 4):
        await env.write(address, 0, expect_err=1)
    assert await env.read("FIRST_CLEAR") == 0 and await env.read("LOG_POP") == 0
    await env.transfer(0, REG["CTRL"] | 3)
    await env.write(REG["IRQ_ENABLE"] | 2, 0x5)
    await env.write("IRQ_ENABLE", 0)

    # Busy errors: a command and an injection still in flight
    await env.write("INJECT0", (1 << 16) | (2 << 12))
    env.post(1, "INJECT1", 0)
    env.post(1, "INJECT1", 0)
    env.post(1, "CMD", (5 << 16) | (1 << 12))
    second = env.post(1, "CMD", (6 << 16) | (1 << 12))
    await second.done.wait()
    await env.quiesce()
    await env.audit()


@errlog_test()
async def time_snapshot(env):
    """The high word returns the snapshot of the last low-word read of the same value."""
    for _ in range(3):
        await env.read_wide("TIME_LO")
        await env.read("TIME_HI")
        await env.read_wide("DATA_CORRECTABLE_LO")
        await env.read("TIME_HI")
        await env.read("DATA_CORRECTABLE_HI")
        await env.cycles(17)


# -----------------------------------------------------------------------------
# Interrupt and fatal outputs
# -----------------------------------------------------------------------------
@errlog_test()
async def irq_and_fatal(env):
    """Uncorrectable reports against the fatal enables, interrupt set, enable and clear."""
    await env.write("IRQ_ENABLE", IRQ_ALL)
    await env.report(0, Report(1, 3, 4, 20, 30, 0))
    await env.cycles(6)
    assert await env.read("FATAL") == 0
    await env.report(1, Report(1, 5, 6, 130, 40, 0))
    await env.cycles(6)
    assert await env.read("FATAL") == 1
    await env.write("FATAL", 1)
    await env.write("CTRL", CTRL_RESET | CTRL_FATAL_DATA)
    await env.report(0, Report(1, 7, 8, 21, 31, 0))
    await env.cycles(8)
    assert await env.read("STATUS") & 1
    await env.write("FATAL", 1)
    await env.quiesce(extra=12)
    await env.write("IRQ_STATUS", IRQ_ALL)
    await env.cycles(3)
    await env.write("IRQ_ENABLE", 0)
    await env.audit()


# -----------------------------------------------------------------------------
# Software commands and injection
# -----------------------------------------------------------------------------
@errlog_test()
async def commands_and_injection(env):
    """Insert, insert with eviction, remove, each result, and injected reports."""
    env.acker.configure(weights={"prompt": 1.0}, delay=(2, 9))
    lines = [(100, 1), (100, 2), (100, 3), (101, 1)]
    for op, line in [(0, lines[0]), (1, lines[1]), (0, lines[2]), (1, lines[3]), (0, lines[0]),
                     (2, lines[1]), (2, (999, 9)), (1, lines[1])]:
        await env.write("CMD", (line[0] << 16) | (line[1] << 12) | op)
        await env.until(lambda: not env.model.cmd_busy, 50, "command done")
        await env.read("CMD_STATUS")
    await env.write("THRESHOLD", 2)
    for uc, line, tag_port in [(0, (300, 4), 0), (0, (300, 4), 1), (1, (301, 5), 1),
                               (0, (302, 6), 0)]:
        await env.write("INJECT0", (uc << 31) | (tag_port << 30) | (line[0] << 16)
                        | (line[1] << 12) | 99)
        await env.write("INJECT1", (33 << 16) | 1000)
        await env.read("STATUS")
    await env.quiesce(extra=20)
    await env.audit()
    await env.drain_log()


# -----------------------------------------------------------------------------
# Read timing of the counters against one report
# -----------------------------------------------------------------------------
@errlog_test()
async def counter_read_timing(env):
    """Counters read with setups from the report's cycle to five cycles after it."""
    for offset in range(6):
        for name in ("DATA_CORRECTABLE_LO", "DATA_PROCESSED_LO", "DATA_MERGED_LO"):
            await env.cycles(5)
            start = env.cycle
            env.report_at(0, Report(0, 40 + offset, 2, 1, 2, 3), start)
            await env.transfer(0, name, at=start + offset)
    await env.quiesce()
    await env.audit()

# =============================================================================
# test_lbist_cov_resets.py
# TAP and core resets at the phases the other suites miss
# =============================================================================

from cocotb.triggers import FallingEdge, RisingEdge, Timer
from lbist_env import TCK_PERIOD_PS, RunConfig, lbist_test
from model import lbist_model as lm
from model.lbist_model import REG, T0
from tap_states import covering_walk
from test_lbist_ctl import RESET_VALUE, TimedApb, by_edge, check_reset_values, configure, level, read_all
from test_lbist_ctl_reset import (
    CORE_RESET_EDGES, begin_run, core_reset_at, every_phase, run_after, run_config,
)

QUIESCE_DELAY = 8


def phase_edges(config):
    """One edge (from e0) in each phase of the run sequence, named by its STATUS.PHASE."""
    step = config.shift_len * config.divider
    first = T0 + step
    pattern = lm.pattern_cycles(config.shift_len, config.divider, config.capture, config.settle)
    settle, capture = config.settle, config.capture
    return [
        ("hand-over", 2),
        ("init", T0),
        ("first load", T0 + step // 2),
        ("settle", first + 1),
        ("capture", first + settle + 1),
        ("settle after capture", first + settle + capture + 1),
        ("unload", first + 2 * settle + capture + step // 2),
        ("compare", config.cycles() - 1),
    ]


async def at_cycle_ending(env, edge):
    """Return in the low phase of the cycle that ends at ``edge``."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if env.edge >= edge - 1:
            break
    assert env.edge == edge - 1, f"cycle ending at edge {edge} missed"


# -----------------------------------------------------------------------------
# Core reset in the cycle that ends at the init edge
# -----------------------------------------------------------------------------
@lbist_test()
async def core_reset_before_init(env):
    """Core reset falling in the cycle of the init pulse, in its high and its low phase: the
    reset takes effect two edges later, so the init pulse is given, then the slice stays held
    with no pulse, registers at reset values, an access at once."""
    dut = env.dut
    bus = TimedApb(env)
    config = run_config(env, 0xC1E7)
    points = [("init, high phase", True), ("init, low phase", False)]

    async def body(index, name, high):
        start, e0 = await begin_run(env, bus, config)
        edge = e0 + T0 - 1
        release = await core_reset_at(env, edge, high=high)
        label = f"core reset in {name} after edge {edge}"

        first = await bus.read("STATUS", edge=release + 4)
        assert first.edge == release + 4 and first.err == 0, (
            f"{label}: first read performed at {first.edge}, expected {release + 4}")
        assert first.rdata == lm.STATUS_TEST_MODE, f"{label}: STATUS 0x{first.rdata:x}"
        await env.cycles(10)
        records = await env.edge_log_stop()
        edges = by_edge(records)
        assert edges[edge].pulse == 0, f"{label}: scan pulse at edge {edge} of the hand-over"
        assert (edges[edge + 1].pulse, edges[edge + 1].scan_en) == (1, 1), (
            f"{label}: no init pulse at edge {edge + 1} before the reset takes effect")
        for record in records:
            if record.edge <= edge:
                continue
            assert record.test_mode == 1, f"{label}: test_mode_o low at edge {record.edge}"
            if record.edge <= edge + CORE_RESET_EDGES:
                continue
            assert record.scan_en == 0 and record.quiesce_req == 0, (
                f"{label}: scan_en_o or quiesce_req_o high at edge {record.edge}")
            if record.edge > edge + CORE_RESET_EDGES + 1:
                assert record.pulse == 0, f"{label}: scan pulse at edge {record.edge}"
        values = await read_all(env)
        check_reset_values(values, status=lm.STATUS_TEST_MODE, what=f"{label}: ")
        for port in ("irq_o", "lbist_done_o", "lbist_pass_o"):
            assert level(getattr(dut, port)) == 0, f"{label}: {port} high"

        await env.slice_reset()
        assert level(dut.test_mode_o) == 0, f"{label}: slice still taken after its reset"
        await run_after(env, 0xC1F0 + index, f"run after {label}")

    await every_phase(env, points, body)


# -----------------------------------------------------------------------------
# TAP reset in every phase
# -----------------------------------------------------------------------------
async def tap_reset(env, tap):
    """``trst_ni`` low for three TCK periods with TCK stopped, then TMS high for six edges."""
    dut = env.dut
    tap.jtag.clock_gated = False
    dut.trst_ni.value = 0
    dut.tms_i.value = 1
    await Timer(3 * TCK_PERIOD_PS, unit="ps")
    dut.trst_ni.value = 1
    await Timer(TCK_PERIOD_PS, unit="ps")
    tap.jtag.tx_fsm.reset_state()
    tap.jtag.rx_fsm.reset_state()
    await tap.jtag.reset_fsm(6)
    tap.park()


@lbist_test()
async def tap_reset_each_phase(env):
    """TAP reset alone in every phase of a run: the run ends as the model says, the TAP works."""
    dut = env.dut
    bus = TimedApb(env)
    tap = await env.tap_init()
    config = RunConfig(seed=0x7A5E7, patterns=2, shift_len=env.max_len, divider=2, capture=3,
                       settle=4)
    points = [("quiesce wait", None)] + phase_edges(config)

    async def body(index, name, point):
        await env.slice_reset()
        env.set_quiesce_delay(QUIESCE_DELAY)
        written = await configure(env, config)
        prediction = env.predict(written)
        start = (await bus.write("CMD", lm.CMD_START)).edge
        e0 = start + 2 + QUIESCE_DELAY
        fall = start + 4 if point is None else e0 + point
        label = f"TAP reset in {name} at edge {fall}"

        await at_cycle_ending(env, fall)
        await tap_reset(env, tap)
        idcode = await tap.idcode()
        assert idcode == env.id_code, f"{label}: IDCODE 0x{idcode:x}"

        status = await env.wait_done(config.cycles() + 400)
        outcome = await env.collect(written, prediction, written.expect, status, start)
        env.check(outcome, label)
        data, err = await tap.read(REG["STATUS"])
        assert err == 0 and data == status, f"{label}: TAP read of STATUS 0x{data:x}"
        assert level(dut.test_mode_o) == 1, f"{label}: slice released"

    await every_phase(env, points, body)


# -----------------------------------------------------------------------------
# TAP access in the first TCK cycle after its reset
# -----------------------------------------------------------------------------
async def tck_edge(dut, tms, tdi=0):
    """Drive TMS and TDI for the next rising TCK edge; returns TDO sampled at it."""
    dut.tms_i.value = tms
    dut.tdi_i.value = tdi
    await RisingEdge(dut.tck_i)
    tdo = level(dut.tdo_o)
    await FallingEdge(dut.tck_i)
    return tdo


@lbist_test()
async def tap_access_after_tap_reset(env):
    """An IDCODE scan whose first TCK edge after the TAP reset leaves Test-Logic-Reset, then
    register reads through the TAP."""
    dut = env.dut
    tap = await env.tap_init()
    await env.write("SEED_LO", 0x600DF00D)
    tap.jtag.clock_gated = False
    tap.jtag.dr_val = None
    dut.trst_ni.value = 0
    dut.tms_i.value = 0
    await Timer(3 * TCK_PERIOD_PS, unit="ps")
    dut.trst_ni.value = 1
    await Timer(TCK_PERIOD_PS, unit="ps")
    tap.jtag.tx_fsm.reset_state()
    tap.jtag.rx_fsm.reset_state()
    tap.jtag.clock_gated = True

    # The reset ends two TCK edges after the pin, so the third edge is the
    # first one after it: Run-Test/Idle, Select-DR, Capture-DR, Shift-DR
    for tms in (0, 0, 0, 1, 0, 0):
        await tck_edge(dut, tms)
    idcode = 0
    for bit in range(32):
        idcode |= await tck_edge(dut, int(bit == 31)) << bit
    for tms in (1, 0):
        await tck_edge(dut, tms)
    assert idcode == env.id_code, f"IDCODE 0x{idcode:08x} from the first edges after the TAP reset"

    tap.park()
    data, err = await tap.read(REG["ID"])
    assert (data, err) == (RESET_VALUE["ID"], 0), f"TAP read of ID 0x{data:x} err {err}"
    data, err = await tap.read(REG["SEED_LO"])
    assert (data, err) == (0x600DF00D, 0), f"TAP read of SEED_LO 0x{data:x} err {err}"


# -----------------------------------------------------------------------------
# TAP controller: every transition, a logic reset with an access pending, and
# a request that a core reset leaves stale and a TAP reset withdraws
# -----------------------------------------------------------------------------


async def idcode_from_tlr(env):
    """Five TMS ones, then an IDCODE scan by hand; ends in Run-Test/Idle with the driver parked."""
    dut = env.dut
    await FallingEdge(dut.tck_i)
    for tms in (1, 1, 1, 1, 1, 0, 1, 0, 0):
        await tck_edge(dut, tms)
    idcode = 0
    for bit in range(32):
        idcode |= await tck_edge(dut, int(bit == 31)) << bit
    for tms in (1, 0):
        await tck_edge(dut, tms)
    env.tap.park()
    return idcode


@lbist_test()
async def tap_state_walk(env):
    """Every TAP transition once, under the IR value 0000 that the walk's Update-IR leaves (an
    instruction with no register of its own, so BYPASS); no register changes, IDCODE after it."""
    dut = env.dut
    tap = await env.tap_init()
    await env.write("SEED_LO", 0x0BAD_CAFE)
    walk, _ = covering_walk("TLR")
    await FallingEdge(dut.tck_i)
    for tms in walk:
        await tck_edge(dut, tms, tdi=0)
    idcode = await idcode_from_tlr(env)
    assert idcode == env.id_code, f"IDCODE 0x{idcode:08x} after the state walk"
    data, err = await tap.read(REG["SEED_LO"])
    assert (data, err) == (0x0BAD_CAFE, 0), f"SEED_LO 0x{data:x} err {err} after the state walk"
    assert await env.read("SEED_LO") == 0x0BAD_CAFE


@lbist_test()
async def tap_logic_reset_with_access_pending(env):
    """TMS ones to Test-Logic-Reset right after a write is issued: the write, handed to the
    core, is performed, the TAP ends in IDCODE, and the next access works."""
    dut = env.dut
    tap = await env.tap_init()
    await tap.reg_scan(REG["SEED_LO"], 0x5EED_0B0E, write=1, issue=1)
    for tms in (1, 1, 1, 1, 1):
        await tck_edge(dut, tms)
    idcode = await idcode_from_tlr(env)
    assert idcode == env.id_code, f"IDCODE 0x{idcode:08x} after the logic reset"
    await env.cycles(40)
    assert await env.read("SEED_LO") == 0x5EED_0B0E, "write lost with the logic reset"
    data, err = await tap.read(REG["SEED_LO"])
    assert (data, err) == (0x5EED_0B0E, 0), f"TAP read after the logic reset 0x{data:x} err {err}"


@lbist_test()
async def tap_reset_of_stale_request(env):
    """A TAP write issued while the core is in reset is stale when the core leaves it; a TAP
    reset before the 64-cycle error response withdraws it: not performed, the result scan shows
    done, zero data and no error, and the next TAP write is performed."""
    from test_lbist_edges_tck import dropped_result
    dut = env.dut
    tap = await env.tap_init()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await tap.reg_scan(REG["SEED_LO"], 0x57A1_E000, write=1, issue=1)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    env.model.core_reset()
    await env.cycles(12)
    await tap.trst()
    await env.cycles(80)
    seed = await env.read("SEED_LO")
    assert seed == RESET_VALUE["SEED_LO"], f"stale write performed: SEED_LO 0x{seed:x}"
    await dropped_result(env, "TAP reset of a stale request")
    err = await tap.write(REG["SEED_LO"], 0x57A1_E001)
    assert err == 0 and await env.read("SEED_LO") == 0x57A1_E001, "TAP write after it"

# =============================================================================
# test_tap_core_unit.py
# Core side of the TAP register-access handshake
# =============================================================================
"""Directed tests of bgw_tap_core on its own, against the interface
specification, sections 3.2 and 3.3: a plain access, a request left high by a
core reset, and an access issued after a TAP reset while the older one is
still being served."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

ADDR_W = 14
DATA_W = 32
ARM_CYCLES = 64


def request_fields(signal):
    """bgw_reg_req_t: valid, write, addr, wdata from the top bit down.

    The payload has no reset, so it is read only while valid is set."""
    bits = str(signal)
    if bits[0] != "1":
        return 0, None, None, None
    value = int(bits, 2)
    wdata = value & ((1 << DATA_W) - 1)
    addr = (value >> DATA_W) & ((1 << ADDR_W) - 1)
    write = (value >> (DATA_W + ADDR_W)) & 1
    valid = (value >> (DATA_W + ADDR_W + 1)) & 1
    return valid, write, addr, wdata


def response(ready, err=0, rdata=0):
    """bgw_reg_rsp_t: ready, err, rdata from the top bit down."""
    return (ready << (DATA_W + 1)) | (err << DATA_W) | rdata


class Core:

    def __init__(self, dut):
        self.dut = dut

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.req_i.value = 0
        dut.payload_write_i.value = 0
        dut.payload_addr_i.value = 0
        dut.payload_wdata_i.value = 0
        dut.reg_rsp_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    def payload(self, write, addr, wdata):
        self.dut.payload_write_i.value = write
        self.dut.payload_addr_i.value = addr
        self.dut.payload_wdata_i.value = wdata

    async def wait_request(self, limit=20):
        """Cycles until the register request is valid; returns its fields."""
        for _ in range(limit):
            await ReadOnly()
            fields = request_fields(self.dut.reg_req_o.value)
            if fields[0]:
                return fields
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("no register request")

    async def answer(self, err=0, rdata=0):
        """One-cycle response in the next cycle."""
        await FallingEdge(self.dut.clk_i)
        self.dut.reg_rsp_i.value = response(1, err, rdata)
        await FallingEdge(self.dut.clk_i)
        self.dut.reg_rsp_i.value = 0

    async def wait_ack(self, limit=20):
        for _ in range(limit):
            await ReadOnly()
            if int(self.dut.ack_o.value):
                return int(self.dut.err_o.value), int(str(self.dut.rdata_o.value), 2)
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("no acknowledge")


@cocotb.test()
async def plain_access(dut):
    """A rising request is performed once and acknowledged with its response."""
    core = Core(dut)
    await core.reset()
    await core.cycles(ARM_CYCLES + 4)
    core.payload(1, 0x14, 0x1234)
    dut.req_i.value = 1
    valid, write, addr, wdata = await core.wait_request()
    assert (write, addr, wdata) == (1, 0x14, 0x1234)
    await core.answer(0, 0xCAFE)
    err, rdata = await core.wait_ack()
    assert (err, rdata) == (0, 0xCAFE)
    await FallingEdge(dut.clk_i)
    dut.req_i.value = 0
    await core.cycles(6)
    await ReadOnly()
    assert int(dut.ack_o.value) == 0, "acknowledge stays high after the request fell"
    assert request_fields(dut.reg_req_o.value)[0] == 0


@cocotb.test()
async def stale_request_after_reset(dut):
    """A request high through a core reset is answered with an error, not performed."""
    core = Core(dut)
    dut.req_i.value = 1
    core.payload(1, 0x14, 0x5555)
    await core.reset()
    dut.req_i.value = 1
    cycle = 0
    while True:
        await ReadOnly()
        assert request_fields(dut.reg_req_o.value)[0] == 0, "stale request performed"
        if int(dut.ack_o.value):
            break
        await FallingEdge(dut.clk_i)
        cycle += 1
        assert cycle < 2 * ARM_CYCLES, "no error acknowledge"
    assert cycle >= ARM_CYCLES - 4, f"error acknowledge after {cycle} cycles, before the arm time"
    assert int(dut.err_o.value) == 1


@cocotb.test()
async def access_after_tap_reset(dut):
    """A request renewed while the old access is served is performed after it."""
    core = Core(dut)
    await core.reset()
    await core.cycles(ARM_CYCLES + 4)
    core.payload(0, 0x2000, 0)
    dut.req_i.value = 1
    fields = await core.wait_request()
    assert fields[2] == 0x2000

    # TAP reset drops the request while the register file holds the old access
    await FallingEdge(dut.clk_i)
    dut.req_i.value = 0
    await core.cycles(6)
    core.payload(1, 0x18, 0xA5A5)
    dut.req_i.value = 1
    await core.cycles(6)
    await core.answer(0, 0x1111)

    # The old response is dropped, the renewed access follows with its payload
    await ReadOnly()
    assert int(dut.ack_o.value) == 0, "dropped access acknowledged"
    await FallingEdge(dut.clk_i)
    valid, write, addr, wdata = await core.wait_request()
    assert (write, addr, wdata) == (1, 0x18, 0xA5A5), "renewed access lost its payload"
    await core.answer(0, 0x2222)
    err, rdata = await core.wait_ack()
    assert (err, rdata) == (0, 0x2222)

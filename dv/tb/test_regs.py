import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

import orc_env as orc
from orc_stim import direct_stream

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR


async def raw_write(env, address, value):
    dut = env.dut
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    aw_open = w_open = True
    for _ in range(orc.REGISTER_TIMEOUT):
        await RisingEdge(dut.clk)
        if aw_open and dut.s_axil_awready.value == 1:
            aw_open = False
            dut.s_axil_awvalid.value = 0
        if w_open and dut.s_axil_wready.value == 1:
            w_open = False
            dut.s_axil_wvalid.value = 0
        if dut.s_axil_bvalid.value == 1 and dut.s_axil_bready.value == 1:
            return int(dut.s_axil_bresp.value)
    raise AssertionError(f"watchdog: raw AXI4-Lite write to {address:#05x} got no response")


async def raw_read(env, address):
    dut = env.dut
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    ar_open = True
    for _ in range(orc.REGISTER_TIMEOUT):
        await RisingEdge(dut.clk)
        if ar_open and dut.s_axil_arready.value == 1:
            ar_open = False
            dut.s_axil_arvalid.value = 0
        if dut.s_axil_rvalid.value == 1 and dut.s_axil_rready.value == 1:
            return int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
    raise AssertionError(f"watchdog: raw AXI4-Lite read of {address:#05x} got no response")


async def drop_stale_responses(env):
    # the manager's own sinks also caught the raw response, so let them settle and empty them
    await ClockCycles(env.dut.clk, 2)
    env.lite.write_if.b_channel.clear()
    env.lite.read_if.r_channel.clear()


def expected_cap(env):
    engines = 8 if env.inf_enable else 0
    return env.inf_enable | env.flt_enable << 1 | 4 << 8 | engines << 12 | 16 << 16


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_values(dut):
    env = orc.OrcEnv(dut, "test_reset_values")
    await env.start()
    expected = {
        orc.ID: 0x4857_4F52, orc.VERSION: 0x0001_0000, orc.CAP: expected_cap(env), orc.CTRL: 0,
        orc.STATUS: 1, orc.RING_TAIL: 0, orc.RING_HEAD: 0, orc.RING_DONE: 0, orc.ABORT: 0,
        orc.IRQ_STATUS: 0, orc.IRQ_ENABLE: 0, orc.GLOBAL_ERR: 0, orc.ECC_COUNT: 0,
        orc.ABORT_INFO: 0, 0x038: 0, 0x100: 0, 0x3FC: 0,
    }
    for address, value in expected.items():
        seen, response = await env.read_full(address)
        assert response == OKAY, f"read of {address:#05x} answered {response!r}"
        assert seen == value, f"register {address:#05x} after reset: expected {value:#010x}, seen {seen:#010x}"
    assert dut.irq.value == 0, "irq high after reset"

    # read-only and reserved writes are ignored with OKAY
    for address in (orc.ID, orc.VERSION, orc.CAP, orc.STATUS, orc.RING_HEAD, orc.RING_DONE, 0x038, 0x3FC):
        before = await env.read(address)
        assert await env.write(address, 0xFFFF_FFFF) == OKAY, f"write to {address:#05x} not OKAY"
        after = await env.read(address)
        assert after == before, f"read-only {address:#05x} changed from {before:#x} to {after:#x}"

    # the two low address bits are ignored
    value, response = await raw_read(env, orc.VERSION | 3)
    await drop_stale_responses(env)
    assert (value, response) == (0x0001_0000, 0), f"read of VERSION+3 gave {value:#x} resp {response}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_register_access(dut):
    env = orc.OrcEnv(dut, "test_register_access")
    await env.start()

    # partial strobes are dropped with SLVERR
    assert await env.write(orc.IRQ_ENABLE, 0x3F, strobe_bytes=2) == SLVERR, "2-byte write not SLVERR"
    assert await env.read(orc.IRQ_ENABLE) == 0, "2-byte write to IRQ_ENABLE took effect"
    await env.write_ok(orc.IRQ_ENABLE, 0x3F)
    assert await env.read(orc.IRQ_ENABLE) == 0x3F
    await env.write_ok(orc.CTRL, 1)
    assert await env.read(orc.CTRL) == 1
    await env.write_ok(orc.CTRL, 0)
    assert await env.read(orc.CTRL) == 0

    # abort of a software-owned slot is ignored and flagged
    await env.write_ok(orc.ABORT, 9)
    await ClockCycles(dut.clk, 4)
    info = await env.read(orc.ABORT_INFO)
    assert info & 0xF1 == 0x91, f"ABORT_INFO after abort of free slot 9: {info:#x}"
    status = await env.read(orc.IRQ_STATUS)
    assert status == orc.IRQ_ABORT_IGNORED, f"IRQ_STATUS {status:#x}, expected ABORT_IGNORED only"
    await ReadOnly()
    assert dut.irq.value == 1, "irq low with ABORT_IGNORED set and enabled"

    # write-one-to-clear
    await env.write_ok(orc.IRQ_STATUS, ~orc.IRQ_ABORT_IGNORED & 0x3F)
    assert await env.read(orc.IRQ_STATUS) == orc.IRQ_ABORT_IGNORED, "RW1C cleared a bit written 0"
    await env.write_ok(orc.IRQ_ENABLE, 0)
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value == 0, "irq high with IRQ_ENABLE 0"
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_ABORT_IGNORED)
    await env.write_ok(orc.IRQ_STATUS, orc.IRQ_ABORT_IGNORED)
    assert await env.read(orc.IRQ_STATUS) == 0
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value == 0, "irq high after IRQ_STATUS cleared"
    await env.write_ok(orc.ABORT_INFO, 1)
    assert await env.read(orc.ABORT_INFO) & 1 == 0, "ABORT_INFO valid after write of 1"
    await env.write_ok(orc.ECC_COUNT, 0x1234)
    assert await env.read(orc.ECC_COUNT) == 0
    await env.write_ok(orc.GLOBAL_ERR, 1)
    assert await env.read(orc.GLOBAL_ERR) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_first_cycle_access(dut):
    env = orc.OrcEnv(dut, "test_first_cycle_access")
    await env.start()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)

    # both accesses are presented with the edge that first samples rst_n high
    dut.rst_n.value = 1
    write = cocotb.start_soon(raw_write(env, orc.IRQ_ENABLE, 0x15))
    response = await write
    assert response == 0, f"first-cycle write answered {response}"
    await drop_stale_responses(env)

    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    value, response = await raw_read(env, orc.ID)
    await drop_stale_responses(env)
    assert (value, response) == (0x4857_4F52, 0), f"first-cycle read of ID: {value:#x} resp {response}"
    assert await env.read(orc.IRQ_ENABLE) == 0, "IRQ_ENABLE survived the second reset"

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    response = await raw_write(env, orc.IRQ_ENABLE, 0x15)
    await drop_stale_responses(env)
    assert response == 0
    assert await env.read(orc.IRQ_ENABLE) == 0x15, "first-cycle write to IRQ_ENABLE was lost"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_ring_ownership(dut):
    env = orc.OrcEnv(dut, "test_ring_ownership")
    await env.start()
    jobs = []
    for number in range(3):
        stream, values = direct_stream(env.rng, 40, 16)
        jobs.append(env.job(stream, len(values), width=16, label=f"owned {number}"))
    await env.submit_all(jobs)

    # ring words of owned slots refuse writes and keep their contents
    before, response = await env.read_full(orc.RING_BASE + 64 * 1 + 16)
    assert response == OKAY
    assert await env.write(orc.RING_BASE + 64 * 1 + 16, 0xDEAD) == SLVERR, "write to owned slot 1 not SLVERR"
    assert await env.read(orc.RING_BASE + 64 * 1 + 16) == before, "owned slot 1 word 4 changed"
    assert await env.write(orc.RING_BASE + 64 * 5, 0x1234) == OKAY, "write to free slot 5 not OKAY"
    assert await env.read(orc.RING_BASE + 64 * 5) == 0x1234

    # RING_TAIL may only hand slots over or repeat
    assert await env.write(orc.RING_TAIL, 2) == SLVERR, "RING_TAIL moved back without SLVERR"
    assert await env.write(orc.RING_TAIL, 0) == SLVERR, "RING_TAIL emptied without SLVERR"
    assert await env.write(orc.RING_TAIL, 3) == OKAY, "repeated RING_TAIL not OKAY"
    assert await env.read(orc.RING_TAIL) == 3
    assert await env.read(orc.RING_HEAD) == 0, "slots fetched while ENABLE is 0"

    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    await env.wait_idle()
    assert await env.read(orc.RING_DONE) == 3
    assert await env.read(orc.RING_HEAD) == 3
    assert await env.write(orc.RING_BASE + 64 * 1 + 16, 0xBEEF) == OKAY, "returned slot 1 still owned"

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from orcmodel import chunks

import orc_env as orc
from orc_env import CODEC_NONE, CODEC_ZLIB
from orc_mem import BEAT_BYTES, CLOCK_PS, cycle_now
from orc_stim import mixed_stream

RESET_CYCLES = 16
RUN_CYCLES = 400
VALUES = 300
SMALL_VALUES = 40
SLOW_READ_LATENCY = 300

# every valid, ready and interrupt output of the top
CONTROLS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "irq",
)

# outputs that need only be known while their valid is asserted
QUALIFIED = {"m_axi_wlast": "m_axi_wvalid"}

# idle bus: no requests, every response channel ready
IDLE = {
    "s_axil_awaddr": 0, "s_axil_awprot": 0, "s_axil_awvalid": 0, "s_axil_wdata": 0, "s_axil_wstrb": 0,
    "s_axil_wvalid": 0, "s_axil_bready": 1, "s_axil_araddr": 0, "s_axil_arprot": 0, "s_axil_arvalid": 0,
    "s_axil_rready": 1, "m_axi_awready": 1, "m_axi_wready": 1, "m_axi_bid": 0, "m_axi_bresp": 0,
    "m_axi_bvalid": 0, "m_axi_arready": 1, "m_axi_rid": 0, "m_axi_rdata": 0, "m_axi_rresp": 0,
    "m_axi_rlast": 0, "m_axi_rvalid": 0,
}


def known(signal):
    return str(signal.value) in ("0", "1")


def guard_write_data(env, counts):
    # write data lanes whose strobe is low are not reset in the netlist and may hold x, which
    # the memory model ignores; an unknown strobe, last or enabled byte still fails the test
    channel = env.mem.w_channel
    receive = channel.recv

    async def recv():
        beat = await receive()
        where = f"write beat {counts['beats']} (cycle {cycle_now()})"
        strobe = str(beat.wstrb)
        if any(bit not in "01" for bit in strobe + str(beat.wlast)):
            raise AssertionError(f"{where} with WSTRB {strobe} WLAST {beat.wlast}")
        strobe = int(strobe, 2)
        bits = str(beat.wdata)[::-1]
        data = 0
        unknown = []
        for lane in range(BEAT_BYTES):
            lane_bits = bits[8 * lane:8 * lane + 8]
            if all(bit in "01" for bit in lane_bits):
                data |= int(lane_bits[::-1], 2) << (8 * lane)
            elif (strobe >> lane) & 1:
                unknown.append(lane)
            else:
                counts["lanes"] += 1
        if unknown:
            raise AssertionError(f"{where} with WSTRB {strobe:#018x}: {len(unknown)} enabled bytes hold x, "
                                 f"first {unknown[:8]}")
        counts["beats"] += 1
        beat.wdata = data
        return beat

    channel.recv = recv


@cocotb.test()
async def test_gate_reset(dut):
    for name, value in IDLE.items():
        getattr(dut, name).value = value
    dut.clk.value = 0
    dut.rst_n.value = 1
    await Timer(CLOCK_PS // 4, "ps")
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
    await ClockCycles(dut.clk, RESET_CYCLES)
    await RisingEdge(dut.clk)
    await Timer(CLOCK_PS // 4, "ps")
    dut.rst_n.value = 1

    # sampled at the falling edge, half a cycle after the outputs settle
    unknown = {}
    qualified = {name: 0 for name in QUALIFIED}
    for cycle in range(RUN_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROLS:
            if not known(getattr(dut, name)):
                unknown.setdefault(name, []).append(cycle)
        for name, valid in QUALIFIED.items():
            if str(getattr(dut, valid).value) != "0":
                qualified[name] += 1
                if not known(getattr(dut, name)):
                    unknown.setdefault(name, []).append(cycle)

    dut._log.info("reset held for %d cycles, %d cycles checked after release", RESET_CYCLES, RUN_CYCLES)
    for name in CONTROLS + tuple(QUALIFIED):
        seen = unknown.get(name)
        if seen:
            dut._log.info("unknown  %s in %d cycles, first at cycle %d", name, len(seen), seen[0])
        elif name in QUALIFIED:
            dut._log.info("known    %s in the %d cycles with %s set", name, qualified[name], QUALIFIED[name])
        else:
            dut._log.info("known    %s", name)
    assert not unknown, f"outputs not 0 or 1 after reset: {', '.join(sorted(unknown))}"


async def run_jobs(dut, name, small_widths=(), read_latency=None):
    env = await orc.make_env(dut, name)
    if read_latency is not None:
        env.mem.set_latency(read=read_latency)
    counts = {"beats": 0, "lanes": 0}
    guard_write_data(env, counts)
    rng = env.rng

    data, _ = mixed_stream(rng, VALUES, 32)
    plain = env.job(data, VALUES, width=32, codec=CODEC_NONE, label=f"plain {VALUES} values")

    data, _ = mixed_stream(rng, VALUES, 64, signed=True)
    framed = chunks.frame(data, [(len(data), chunks.ZLIB)])
    packed = env.job(framed, VALUES, width=64, signed=True, codec=CODEC_ZLIB, label=f"zlib {VALUES} values")

    jobs = [plain, packed]
    for width in small_widths:
        data, _ = mixed_stream(rng, SMALL_VALUES, width)
        jobs.append(env.job(data, SMALL_VALUES, width=width, codec=CODEC_NONE,
                            label=f"plain {SMALL_VALUES} values at {width} bits"))

    await env.run(jobs, cycles=20_000)
    for job in jobs:
        assert job.expected.record.status == orc.STATUS_DONE, f"model says '{job.label}' fails"
    await env.finish()
    dut._log.info("%d write beats, %d disabled byte lanes held x", counts["beats"], counts["lanes"])


@cocotb.test()
async def test_gate_jobs(dut):
    await run_jobs(dut, "test_gate_jobs")


@cocotb.test()
async def test_gate_jobs_known_start(dut):
    # only on the known-start netlist, where every flop and macro word starts at 0 or 1; the
    # jobs are drawn from the seed of test_gate_jobs
    await run_jobs(dut, "test_gate_jobs")


@cocotb.test()
async def test_gate_four_jobs(dut):
    # One job in every slot, and reads slow enough that all four descriptors are loaded
    # before the first data arrives. The netlist's packer combines the widths of all slots,
    # and a slot that has never held a job is x there (test_gate_jobs).
    await run_jobs(dut, "test_gate_four_jobs", small_widths=(8, 16), read_latency=SLOW_READ_LATENCY)

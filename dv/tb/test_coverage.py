import cocotb
from cocotb.triggers import RisingEdge
from orcmodel import Err, chunks

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import direct_stream, repeat_stream

READS_MAX = 16
WRITES_MAX = 8
BITMAP_CLIENT = 9


def expect_code(job, code):
    assert job.expected.record.code == code, \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"


async def count_outstanding(dut, peak):
    reads = {}
    writes = 0
    while True:
        await RisingEdge(dut.clk)
        if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
            ident = int(dut.m_axi_arid.value)
            reads[ident] = reads.get(ident, 0) + 1
        if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1 and dut.m_axi_rlast.value == 1:
            reads[int(dut.m_axi_rid.value)] -= 1
        if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
            writes += 1
        if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
            writes -= 1
        if sum(reads.values()) > peak["reads"]:
            peak["reads"] = sum(reads.values())
            peak["clients"] = {ident: count for ident, count in reads.items() if count}
        peak["writes"] = max(peak["writes"], writes)
        if reads.get(BITMAP_CLIENT):
            peak["with_bitmap"] = max(peak["with_bitmap"], sum(reads.values()))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_outstanding_limits(dut):
    """eight engines on slow reads and slow write responses fill both outstanding limits and go no further"""
    env = await orc.make_env(dut, "test_outstanding_limits", enable=False)
    assert env.inf_enable, "the read limit needs the engines of an INF_ENABLE = 1 build"
    assert env.flt_enable, "the read limit needs the bitmap reader of an FLT_ENABLE = 1 build"
    env.mem.set_latency(read=400, write=600)
    # one landing slot is kept for the bitmap reader, so the limit needs a bitmap job still filtering
    # while the engines of the next job fetch; short repeats make its stream short and its bitmap long
    stream, values = repeat_stream(env.rng, 40000, 8)
    jobs = [env.job(stream, len(values), width=8, mode=2, label="bitmap in")]
    # random 64-bit values barely compress, so every engine keeps fetching
    data, values = direct_stream(env.rng, 30000, 64)
    plan = [(16000, chunks.ZLIB)] * (len(data) // 16000) + [(len(data) % 16000, chunks.ZLIB)]
    jobs.append(env.job(chunks.frame(data, plan), len(values), width=64, codec=CODEC_ZLIB, label="engines"))
    stream, values = direct_stream(env.rng, 12000, 64)
    jobs.append(env.job(stream, len(values), width=64, label="long direct"))
    peak = {"reads": 0, "writes": 0, "clients": {}, "with_bitmap": 0}
    counter = cocotb.start_soon(count_outstanding(dut, peak))
    await env.submit_all(jobs)
    await env.enable()
    for job in jobs:
        await env.wait_job(job, cycles=2_000_000)
        env.check(job)
        expect_code(job, Err.NONE)
    counter.cancel()
    dut._log.info(f"COVER outstanding reads {peak['reads']} (by client {peak['clients']}), "
                  f"{peak['with_bitmap']} with a bitmap read, writes {peak['writes']}")
    assert peak["reads"] <= READS_MAX and peak["writes"] <= WRITES_MAX, f"limits passed: {peak}"
    assert peak["reads"] == READS_MAX, f"read limit not reached: {peak['reads']} outstanding at most"
    assert peak["writes"] == WRITES_MAX, f"write limit not reached: {peak['writes']} outstanding at most"
    await env.finish()

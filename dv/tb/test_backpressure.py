from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles
from orcmodel import Err, Mode, Op

import orc_env as orc
from orc_env import WID_OUTPUT
from orc_mem import BEAT_BYTES
from orc_stim import direct_stream, mixed_stream

HOLD_CYCLES = 4000


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bitmap_out_held(dut):
    """a long refined bitmap with almost no selected rows backs up behind a held write port"""
    env = await orc.make_env(dut, "test_bitmap_out_held")
    assert env.flt_enable and orc.FILTER_BUILT, "the bitmap output needs a build with the filter"
    env.mem.set_latency(read=20, write=40)

    # 8-bit values equal to the bound are rare, so the bitmap beats far outnumber the output beats
    count = 40000
    data, values = direct_stream(env.rng, count, 8)
    seen = Counter(values)
    bound = min(range(256), key=lambda value: seen[value])
    job = env.job(data, count, width=8, mode=Mode.PRED, op_a=Op.EQ, bound_a=bound, op_b=Op.GE, bound_b=0,
                  bmo_enable=True, label="sparse selection, long bitmap")
    # the hold is longer than the whole job would take, so the bitmap path fills behind it
    env.mem.set_stall(aw=1.0)
    await env.submit(job)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    assert env.mem.stats["aw"] == 0 and job.record is None
    env.mem.set_stall(aw=0.0)

    await env.wait_job(job)
    env.check(job)
    assert job.expected.record.code == Err.NONE, f"model gives {job.expected.outcomes}"
    assert env.write_beats[WID_OUTPUT] * BEAT_BYTES < count // 8, "the selection is not sparse"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_pending_record(dut):
    """aborts of jobs whose records wait for the record writer are ignored, and every record says done"""
    env = await orc.make_env(dut, "test_abort_pending_record", enable=False)
    # B responses come back only after all four jobs have written their output, which takes
    # at most two bursts each and so stays within the eight outstanding writes
    env.mem.set_latency(read=20, write=1500)
    jobs = []
    for index in range(4):
        data, values = mixed_stream(env.rng, 100, 64)
        jobs.append(env.job(data, len(values), width=64, label=f"record held {index}"))
    await env.submit_all(jobs)
    output_beats = sum(-(-len(job.expected.output) // BEAT_BYTES) for job in jobs)
    await env.enable()

    async def output_written():
        while env.write_beats[WID_OUTPUT] < output_beats:
            await ClockCycles(dut.clk, 10)
    await env.watch(output_written(), 1200, "output of all four jobs")
    assert env.mem.stats["b"] == 0, "a B response came back before the port was held"

    # the records queue behind the held AW channel once the B responses are back
    env.mem.set_stall(aw=1.0)
    await ClockCycles(dut.clk, 2000)
    assert not env.records, "a record was written while AW was held"
    for job in jobs:
        await env.write_ok(orc.ABORT, job.index)
        info = await env.read(orc.ABORT_INFO)
        assert info == 1 | job.index << 4, f"ABORT_INFO {info:#x} after the abort of retiring ring {job.index}"
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_ABORT_IGNORED, "ignored abort not flagged"
    env.mem.set_stall(aw=0.0)

    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        assert job.expected.record.code == Err.NONE, f"model gives {job.expected.outcomes}"
    await env.finish()

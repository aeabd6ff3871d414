import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from orcmodel import Err

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_OUTPUT, WID_RECORD
from orc_stim import auto_stream, direct_stream, mixed_stream, stored_chunks


def good_jobs(env, number, values=300, label="job"):
    jobs = []
    for index in range(number):
        width = env.rng.choice((8, 16, 32, 64))
        signed = env.rng.random() < 0.5
        data, decoded = mixed_stream(env.rng, values, width, signed)
        jobs.append(env.job(data, len(decoded), width=width, signed=signed, label=f"{label} {index}"))
    return jobs


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_four_jobs_in_flight(dut):
    env = await orc.make_env(dut, "test_four_jobs_in_flight", enable=False)
    env.mem.set_latency(read=400, write=60)
    jobs = good_jobs(env, 9, values=700)
    await env.submit_all(jobs)
    await env.enable()

    busy_seen = set()

    async def sample():
        while True:
            status = await env.read(orc.STATUS)
            busy_seen.add(status >> 4 & 15)
            await ClockCycles(dut.clk, 16)

    sampler = cocotb.start_soon(sample())
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    sampler.cancel()
    assert max(busy_seen) <= 4, f"STATUS shows {max(busy_seen)} job slots in use"
    assert 4 in busy_seen, f"four job slots never in use at once (seen {sorted(busy_seen)})"
    await env.wait_idle()
    assert await env.read(orc.RING_DONE) == env.tail


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_irq_and_records(dut):
    env = await orc.make_env(dut, "test_irq_and_records", irq=orc.IRQ_RECORD | orc.IRQ_JOB_ERROR)
    data, values = direct_stream(env.rng, 50, 32)
    good = env.job(data, len(values), width=32, label="good")
    await env.submit(good)
    await env.watch(RisingEdge(dut.irq), orc.RECORD_TIMEOUT, "irq for a done record")
    await env.wait_job(good)
    env.check(good)
    assert await env.read(orc.IRQ_STATUS) == orc.IRQ_RECORD, "done record must set RECORD only"
    await env.write_ok(orc.IRQ_STATUS, orc.IRQ_RECORD)
    await ClockCycles(dut.clk, 2)
    assert dut.irq.value == 0, "irq still high after RW1C"

    bad = env.job(data, len(values) - 1, width=32, label="count over")
    await env.submit(bad)
    await env.watch(RisingEdge(dut.irq), orc.RECORD_TIMEOUT, "irq for an error record")
    await env.wait_job(bad)
    env.check(bad)
    assert bad.expected.record.code == Err.DEC_COUNT_OVER
    status = await env.read(orc.IRQ_STATUS)
    assert status == orc.IRQ_RECORD | orc.IRQ_JOB_ERROR, f"IRQ_STATUS {status:#x} after an error record"
    await env.wait_idle()
    assert await env.read(orc.RING_DONE) == 2


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rresp_error(dut):
    env = await orc.make_env(dut, "test_rresp_error", enable=False)
    env.mem.set_latency(read=80, read_jitter=40)
    before = good_jobs(env, 2, label="before")
    data, values = auto_stream(env.rng, 6000, 64)
    victim = env.job(data, len(values), label="read error")
    after = good_jobs(env, 2, label="after")
    jobs = before + [victim] + after
    await env.submit_all(jobs)
    victim.outcomes = [env.bus_error("BUS_READ")]
    window = victim.windows["stream"]
    bursts = []

    def fault(burst):
        if burst.ident == 0 and window.touches_beat(burst.address // 64 * 64):
            bursts.append(burst)
            if len(bursts) == 2:
                return env.rng.randrange(burst.beats)
        return None

    env.mem.read_fault = fault
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    assert len(bursts) >= 2, "the victim read fewer than two bursts"
    await env.finish()


async def bresp_case(dut, name, which):
    env = await orc.make_env(dut, name, enable=False)
    env.mem.set_latency(write=300 if which == "last" else 40)
    before = good_jobs(env, 2, label="before")
    data, values = direct_stream(env.rng, 3000, 32)
    victim = env.job(data, len(values), width=32, label=f"write error on {which} burst")
    after = good_jobs(env, 2, label="after")
    jobs = before + [victim] + after
    await env.submit_all(jobs)
    victim.outcomes = [env.bus_error("BUS_WRITE")]
    window = victim.windows[WID_OUTPUT]
    last_byte = window.address + len(victim.expected.output) - 1
    hit = []

    def fault(burst):
        if burst.ident != WID_OUTPUT or not window.holds(burst.address):
            return False
        end = burst.address + 64 * burst.beats
        chosen = burst.address <= last_byte < end if which == "last" else not hit
        if chosen:
            hit.append(burst)
            dut._log.info("BRESP error on output burst %#x of %d beats (last output byte %#x)",
                          burst.address, burst.beats, last_byte)
        return chosen

    env.mem.write_fault = fault
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    assert hit, "no output burst of the victim was answered with an error"
    assert len(victim.expected.output) > 4096, "victim output fits one burst"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bresp_error_first_burst(dut):
    await bresp_case(dut, "test_bresp_error_first_burst", "first")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bresp_error_last_burst(dut):
    await bresp_case(dut, "test_bresp_error_last_burst", "last")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bresp_error_record(dut):
    env = await orc.make_env(dut, "test_bresp_error_record", enable=False)
    jobs = good_jobs(env, 4)
    victim = jobs[1]
    await env.submit_all(jobs)
    env.mem.write_fault = lambda burst: burst.ident == WID_RECORD and burst.address == victim.record_addr
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_GLOBAL_ERR)
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    assert victim.record_fault and not any(job.record_fault for job in jobs if job is not victim)
    await env.wait_idle()
    await ClockCycles(dut.clk, 500)
    assert len(env.records) == len(jobs), "a record was written again"
    error = await env.read(orc.GLOBAL_ERR)
    assert error == 1 | victim.index << 4, f"GLOBAL_ERR {error:#x}, expected ring {victim.index} valid"
    status = await env.read(orc.IRQ_STATUS)
    assert status & orc.IRQ_GLOBAL_ERR, f"IRQ_STATUS {status:#x} lacks GLOBAL_ERR"
    assert dut.irq.value == 1, "irq low with GLOBAL_ERR pending and enabled"
    assert await env.read(orc.RING_DONE) == env.tail, "ring slot of the failed record not handed back"
    await env.write_ok(orc.GLOBAL_ERR, 1)
    assert await env.read(orc.GLOBAL_ERR) & 1 == 0

    # the next job is unaffected
    await env.run(good_jobs(env, 1, label="next"))
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_error_neighbours(dut):
    env = await orc.make_env(dut, "test_error_neighbours")
    env.mem.set_stall(aw=0.2, w=0.2, ar=0.2, r=0.2, b=0.2)
    jobs = []
    for index in range(6):
        data, values = mixed_stream(env.rng, 400, 16, True)
        jobs.append(env.job(data, len(values), width=16, signed=True, label=f"good {index}"))
        framed, _ = stored_chunks(env.rng, data)
        jobs.append(env.job(framed, len(values) + 3, width=16, signed=True, codec=CODEC_ZLIB,
                            label=f"short {index}"))
        jobs.append(env.job(data, len(values), width=8, signed=True, capacity=len(values) - 1,
                            label=f"narrow {index}"))
    await env.run(jobs)
    await env.finish()

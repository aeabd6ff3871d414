import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from orcmodel import Err, Mode, Op, chunks, deflate, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_mem import BEAT_BYTES, cycle_now
from orc_stim import direct_stream

ENGINES = 8
STREAM_ID = 0
STREAM_BURSTS_MAX = 12
LITLEN_286 = 0xC6


def expect(job, code=Err.NONE):
    codes = set().union(*(outcome.codes for outcome in job.expected.outcomes))
    assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


class EngineGate:
    # engine bursts of one group are answered together, hold cycles after the first of them;
    # with once set, only the first group waits
    def __init__(self, env, hold, once=False):
        self.hold = hold
        self.once = once
        self.release = None
        env.mem.read_fault = self.on_read

    def on_read(self, burst):
        if not 1 <= burst.ident <= ENGINES:
            return None
        now = cycle_now()
        if self.release is None or (now > self.release and not self.once):
            self.release = now + self.hold
        if now <= self.release:
            burst.due = max(burst.due, self.release)
        return None


class PortCount:
    # bursts in flight at the memory port, per read id, and write handshakes
    def __init__(self, dut):
        self.dut = dut
        self.reads = {}
        self.peak = {}
        self.aw = 0
        self.w_last = 0
        self.task = cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
                ident = int(dut.m_axi_arid.value)
                self.reads[ident] = self.reads.get(ident, 0) + 1
                self.peak[ident] = max(self.peak.get(ident, 0), self.reads[ident])
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1 and dut.m_axi_rlast.value == 1:
                self.reads[int(dut.m_axi_rid.value)] -= 1
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                self.aw += 1
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1 and dut.m_axi_wlast.value == 1:
                self.w_last += 1

    def stop(self):
        self.task.cancel()


def tiny_chunks(rng, data, sizes=(1, 1, 1, 2, 3)):
    cuts = []
    left = len(data)
    while left:
        size = min(left, rng.choice(sizes))
        cuts.append(size)
        left -= size
    return chunks.frame_stored(data, cuts)


def failing_body(literals):
    # a fixed-code block of zero literals that ends in the unused literal/length code 286
    bits = deflate.fixed_block()
    for _ in range(literals):
        deflate.fixed_literal(bits, 0)
    return bits.code(LITLEN_286, 8).bytes() + b"\0"


def failing_stream(literal_counts):
    return b"".join(chunks.header(len(body), False) + body for body in map(failing_body, literal_counts))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_stream_reads(dut):
    """a long codec-none stream on slow reads keeps the walker's bursts in flight up to its limit"""
    env = await orc.make_env(dut, "test_fill_stream_reads", enable=False)
    env.mem.set_latency(read=700)
    data, values = direct_stream(env.rng, 6000, 64)
    job = env.job(data, len(values), label="long stream, slow reads")
    port = PortCount(dut)
    await env.submit(job)
    await env.enable()
    await env.wait_job(job)
    port.stop()
    env.check(job)
    expect(job)
    peak = port.peak.get(STREAM_ID, 0)
    dut._log.info(f"stream bursts in flight at most {peak}")
    assert peak == STREAM_BURSTS_MAX, f"stream bursts in flight at most {peak}, {STREAM_BURSTS_MAX} expected"

    # the same stream again with the read data cut into gaps and interleaved across ids
    env.mem.set_latency(read=200, read_jitter=400)
    env.mem.read_interleave = True
    env.mem.set_stall(r=0.5)
    job = env.job(data, len(values), label="long stream, gaps in the read data")
    await env.run(job)
    expect(job)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_bypass_capped(dut):
    """a stored chunk behind a compressed chunk whose engine reads wait fills the bypass up to its page share"""
    env = await orc.make_env(dut, "test_fill_bypass_capped", enable=False)
    assert env.inf_enable, "the compressed head chunk needs an INF_ENABLE = 1 build"
    env.mem.set_latency(read=30)
    hold = 5000
    gate = EngineGate(env, hold, once=True)
    data, values = direct_stream(env.rng, 11000, 64)
    # one stored chunk far over the 32-page share of a producer that is not the head
    head = 2000
    stream = chunks.frame(data, [(head, chunks.ZLIB), (len(data) - head, chunks.STORED)])
    job = env.job(stream, len(values), codec=CODEC_ZLIB, label="stored chunk behind a waiting engine")
    read = []
    env.mem.read_observers.append(lambda burst: read.append((cycle_now(), burst.ident, burst.beats)))
    await env.submit(job)
    await env.enable()
    await env.wait_job(job)
    env.check(job)
    expect(job)

    # the walker must have stopped short of the stream end while the engine waited
    assert gate.release is not None, "the engine never read its chunk"
    before = sum(beats for cycle, ident, beats in read if ident == STREAM_ID and cycle < gate.release)
    dut._log.info(f"{before * BEAT_BYTES} of {len(stream)} stream bytes requested before the engine's data")
    assert before * BEAT_BYTES < len(stream) - 4096, "the stream reads never stopped behind the full bypass"
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_tiny_chunks(dut):
    """stored chunks of one to three bytes pile up in the run parser behind a held write address channel"""
    env = await orc.make_env(dut, "test_fill_tiny_chunks", enable=False)
    rng = env.rng
    env.mem.set_latency(read=20, write=20)
    encoder = rlev2.Encoder(False)
    for _ in range(220):
        encoder.short_repeat(rng.getrandbits(rng.choice((4, 8, 12))), 10)
    data, values = bytes(encoder.data), list(encoder.values)
    job = env.job(tiny_chunks(rng, data), len(values), codec=CODEC_ZLIB, label="tiny chunks, AW held")
    env.mem.set_stall(aw=1.0)
    await env.submit(job)
    await env.enable()
    await ClockCycles(dut.clk, 3000)
    assert env.mem.stats["aw"] == 0 and job.record is None
    env.mem.set_stall(aw=0.0)
    await env.wait_job(job)
    env.check(job)
    expect(job)

    # again with W held instead
    encoder = rlev2.Encoder(False)
    for _ in range(220):
        encoder.short_repeat(rng.getrandbits(rng.choice((4, 8, 12))), 10)
    data, values = bytes(encoder.data), list(encoder.values)
    job = env.job(tiny_chunks(rng, data, (1, 1, 2)), len(values), codec=CODEC_ZLIB, label="tiny chunks, W held")
    env.mem.set_stall(w=1.0)
    await env.submit(job)
    await ClockCycles(dut.clk, 3000)
    assert job.record is None
    env.mem.set_stall(w=0.0)
    await env.wait_job(job)
    env.check(job)
    expect(job)
    await env.finish()


async def behind_held_w(env, jobs, cycles=3000):
    # the jobs run with W held, and no write burst may complete before it opens again
    port = PortCount(env.dut)
    env.mem.set_stall(w=1.0)
    await env.submit_all(jobs)
    await ClockCycles(env.dut.clk, cycles)
    port.stop()
    assert port.w_last == 0 and all(job.record is None for job in jobs)
    env.mem.set_stall(w=0.0)
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    env.dut._log.info(f"{port.aw} write bursts accepted while W was held")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_write_queue(dut):
    """write bursts of four small bitmap jobs, then records and a long bitmap job, queue for a held W channel"""
    env = await orc.make_env(dut, "test_fill_write_queue")
    assert env.flt_enable and orc.FILTER_BUILT, "the bitmap output needs a build with the filter"
    rng = env.rng
    env.mem.set_latency(read=20, write=20)

    # single-beat output and bitmap bursts from four jobs, which fill all four job slots
    jobs = []
    for index in range(4):
        data, values = direct_stream(rng, 8, 64)
        jobs.append(env.job(data, len(values), mode=Mode.PRED, op_a=Op.GE, bound_a=0, op_b=Op.GE, bound_b=0,
                            bmo_enable=True, label=f"one output and one bitmap beat {index}"))
    await behind_held_w(env, jobs)
    for job in jobs:
        expect(job)

    # three rejected jobs ahead of a bitmap job of 5,000 rows, which writes two bitmap bursts
    jobs = []
    for index in range(3):
        data, values = direct_stream(rng, 3, 32)
        jobs.append(env.job(data, len(values), width=32, codec=2 + index % 2, label=f"codec {2 + index % 2}"))
    data, values = direct_stream(rng, 5000, 8)
    jobs.append(env.job(data, len(values), width=8, mode=Mode.PRED, op_a=Op.GE, bound_a=128, op_b=Op.GE,
                        bound_b=0, bmo_enable=True, label="predicate with bitmap"))
    await behind_held_w(env, jobs)
    for job in jobs[:3]:
        expect(job, Err.DESC_CODEC)
    expect(jobs[3])

    # many short jobs under a write data channel that is mostly held
    env.mem.set_stall(w=0.8, b=0.5)
    jobs = []
    for index in range(40):
        count = rng.randint(1, 300)
        data, values = direct_stream(rng, count, 16)
        if index % 5 == 4:
            jobs.append(env.job(data, count, width=16, codec=3, label=f"short {index} rejected"))
        elif index % 3 == 0:
            jobs.append(env.job(data, count, width=16, mode=Mode.PRED, op_a=Op.LT, bound_a=40000, op_b=Op.GE,
                                bound_b=0, bmo_enable=True, label=f"short {index} with bitmap"))
        else:
            jobs.append(env.job(data, count, width=16, label=f"short {index}"))
    await env.run(jobs)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_errors_together(dut):
    """compressed chunks that fail within a few cycles of each other make error reports wait for their grant"""
    env = await orc.make_env(dut, "test_fill_errors_together", enable=False)
    assert env.inf_enable, "the failing chunks need an INF_ENABLE = 1 build"
    rng = env.rng
    env.mem.set_latency(read=30, write=20)
    gate = EngineGate(env, 150)

    # eight chunks of one job, the fault moved earlier by a step per chunk so that later arrivals
    # can meet earlier ones
    jobs = []
    for step in (0, 1, 2, 3, 4, None):
        if step is None:
            counts = [rng.randint(0, 24) for _ in range(ENGINES)]
        else:
            counts = [40 - step * index for index in range(ENGINES)]
        jobs.append(env.job(failing_stream(counts), 16, codec=CODEC_ZLIB, label=f"eight failing chunks {counts}"))
    await env.enable()
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.INF_LITLEN_SYMBOL)

    # four jobs of two failing chunks each, all eight engines answered in the same group
    gate.hold = 600
    for _ in range(3):
        jobs = [env.job(failing_stream([rng.randint(0, 12) for _ in range(2)]), 16, codec=CODEC_ZLIB,
                        label=f"two failing chunks, job {index}") for index in range(4)]
        await env.submit_all(jobs)
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
            expect(job, Err.INF_LITLEN_SYMBOL)

    # a clean zlib job afterwards
    data, values = direct_stream(rng, 2000, 32)
    job = env.job(chunks.frame(data, [(len(data) // 2, chunks.ZLIB), (len(data) - len(data) // 2, chunks.ZLIB)]),
                  len(values), width=32, codec=CODEC_ZLIB, label="clean after the failures")
    await env.run(job)
    expect(job)
    await env.finish()

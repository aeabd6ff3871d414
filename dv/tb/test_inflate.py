import zlib
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from orcmodel import Err, chunks, deflate, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_mem import cycle_now
from orc_stim import auto_stream, mixed_stream

ENGINES = 8
LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99, 115, 131,
               163, 195, 227, 258)
LENGTH_EXTRA = (0,) * 8 + (1,) * 4 + (2,) * 4 + (3,) * 4 + (4,) * 4 + (5,) * 4 + (0,)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025, 1537, 2049,
             3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13)


def require_inflate(env):
    assert env.inf_enable, "inflate tests need an INF_ENABLE = 1 build"


def codes_of(job):
    return set().union(*(outcome.codes for outcome in job.expected.outcomes))


def expect(job, code=Err.NONE):
    assert code in codes_of(job), \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


def last_index(table, value):
    return max(index for index, base in enumerate(table) if base <= value)


def put_match(bits, length, distance):
    index = 28 if length == 258 else last_index(LENGTH_BASE, length)
    symbol = 257 + index
    if symbol <= 279:
        bits.code(symbol - 256, 7)
    else:
        bits.code(0xC0 + symbol - 280, 8)
    bits.put(length - LENGTH_BASE[index], LENGTH_EXTRA[index])
    index = last_index(DIST_BASE, distance)
    bits.code(index, 5)
    bits.put(distance - DIST_BASE[index], DIST_EXTRA[index])


def copy_body(prefix, copies, distance=None):
    # literals of the prefix, then matches that copy it again from the chunk's first byte
    distance = len(prefix) if distance is None else distance
    bits = deflate.fixed_block()
    for byte in prefix:
        deflate.fixed_literal(bits, byte)
    left = len(prefix) * copies
    while left:
        length = min(left, 258)
        if left - length in (1, 2):
            length -= 3
        put_match(bits, length, distance)
        left -= length
    bits.code(0, 7)
    return bits.bytes()


def plan_of(rng, size, kinds):
    plan = []
    left = size
    for amount, kind in kinds:
        take = min(left, amount)
        plan.append((take, kind))
        left -= take
    if left:
        plan.append((left, chunks.ZLIB))
    return [item for item in plan if item[0] or item[1] == chunks.STORED]


def engine_tracker(dut, env, stream_addr, stream):
    walked = chunks.walk(stream, 0x7F_FFFF)
    bodies = [(stream_addr + chunk.body_offset, stream_addr + chunk.body_offset + chunk.length)
              for chunk in walked.chunks if not chunk.stored and chunk.length]
    spans = {}
    open_bursts = {}

    def owner(burst):
        low = burst.address
        high = burst.address // 64 * 64 + 64 * burst.beats
        overlaps = [(min(high, end) - max(low, start), number) for number, (start, end) in enumerate(bodies)]
        size, number = max(overlaps)
        return number if size > 0 else None

    def on_read(burst):
        if 1 <= burst.ident <= ENGINES:
            number = owner(burst)
            if number is not None:
                span = spans.setdefault(number, [cycle_now(), None, set()])
                span[2].add(burst.ident)
                open_bursts.setdefault(burst.ident, deque()).append(number)

    async def sample():
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1 and dut.m_axi_rlast.value == 1:
                ident = int(dut.m_axi_rid.value)
                queue = open_bursts.get(ident)
                if queue:
                    spans[queue.popleft()][1] = cycle_now()

    env.mem.read_observers.append(on_read)
    task = cocotb.start_soon(sample())
    return bodies, spans, task


def most_overlapping(spans):
    points = []
    for start, end, _ in spans.values():
        points.append((start, 1))
        points.append((end if end is not None else 1 << 60, -1))
    busy = best = 0
    for _, step in sorted(points):
        busy += step
        best = max(best, busy)
    return best


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_inflate_engines_out_of_order(dut):
    env = await orc.make_env(dut, "test_inflate_engines_out_of_order", enable=False)
    require_inflate(env)
    env.mem.set_latency(read=300, read_jitter=100)
    env.mem.read_interleave = True
    rng = env.rng
    data, values = direct_stream_wide(rng, 30000)

    # the bodies barely compress, so an engine fetches for longer than the walker takes to hand out eight chunks
    kinds = [(len(data) // 4, chunks.ZLIB)]
    for index in range(9):
        kinds.append((rng.randint(14000, 18000), chunks.ZLIB))
        if index % 3 == 1:
            kinds.append((rng.randint(0, 300), chunks.STORED))
    stream = chunks.frame(data, plan_of(rng, len(data), kinds))
    job = env.job(stream, len(values), codec=CODEC_ZLIB, label="eight engines")
    bodies, spans, task = engine_tracker(dut, env, job.fields["stream_addr"], stream)
    assert len(bodies) >= 10
    await env.submit(job)
    await env.enable()
    await env.wait_job(job)
    task.cancel()
    env.check(job)
    expect(job)

    engines = set().union(*(span[2] for span in spans.values()))
    busy = most_overlapping(spans)
    ends = [spans[number][1] for number in sorted(spans)]
    later_first = any(ends[later] < ends[earlier] for earlier in range(len(ends)) for later in range(earlier + 1,
                                                                                                     len(ends)))
    dut._log.info("engines %s, at most %d chunks reading at once", sorted(engines), busy)
    assert len(spans) == len(bodies), f"reads seen for {len(spans)} of {len(bodies)} compressed chunks"
    assert engines == set(range(1, ENGINES + 1)), f"engines used: {sorted(engines)}"
    assert busy == ENGINES, f"at most {busy} compressed chunks were being read at once"
    assert later_first, "no later chunk finished its reads before an earlier one"
    await env.finish()


def mixed_jobs(env):
    rng = env.rng
    jobs = []
    for index in range(6):
        width = rng.choice((16, 32, 64))
        data, values = mixed_stream(rng, rng.choice((800, 2500, 4000)), width, index % 2 == 1)
        kinds = [(rng.randint(200, 3000), rng.choice((chunks.ZLIB, chunks.STORED))) for _ in range(8)]
        stream = chunks.frame(data, plan_of(rng, len(data), kinds), level=rng.choice((1, 6, 9)))
        jobs.append(env.job(stream, len(values), width=width, signed=index % 2 == 1, codec=CODEC_ZLIB,
                            label=f"mixed chunks {index}"))
        if index == 2:
            # codec none right behind a zlib job
            plain, plain_values = auto_stream(rng, 3000, 32)
            jobs.append(env.job(plain, len(plain_values), width=32, label="codec none behind zlib"))

    # a stored chunk of 24 pages, below the 32-page share of a producer that is not the head
    data, values = direct_stream_wide(rng, 3800)
    big = len(data) - 6000
    plan = [(3000, chunks.ZLIB), (big, chunks.STORED), (1500, chunks.ZLIB), (1500, chunks.ZLIB)]
    jobs.insert(3, env.job(chunks.frame(data, plan), len(values), codec=CODEC_ZLIB,
                           label=f"stored chunk of {big} bytes among compressed"))
    return jobs


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_inflate_four_jobs(dut):
    env = await orc.make_env(dut, "test_inflate_four_jobs", enable=False)
    require_inflate(env)
    env.mem.set_latency(read=60, read_jitter=60, write=40, write_jitter=40)
    env.mem.set_stall(r=0.1, aw=0.1, w=0.1, b=0.1)
    jobs = mixed_jobs(env)
    await env.submit_all(jobs)
    await env.enable()
    busy = set()

    async def sample():
        while True:
            busy.add((await env.read(orc.STATUS)) >> 4 & 15)
            await ClockCycles(dut.clk, 30)

    sampler = cocotb.start_soon(sample())
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        expect(job)
    sampler.cancel()
    assert 4 in busy, f"four jobs never in flight at once (STATUS showed {sorted(busy)})"
    await env.finish()


def direct_stream_wide(rng, count):
    encoder = rlev2.Encoder(False)
    for start in range(0, count, 512):
        encoder.direct([rng.getrandbits(63) for _ in range(min(512, count - start))])
    return bytes(encoder.data), list(encoder.values)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_inflate_stored_behind_engine_chunk(dut):
    env = await orc.make_env(dut, "test_inflate_stored_behind_engine_chunk")
    require_inflate(env)
    env.mem.set_latency(read=60, read_jitter=60, write=40, write_jitter=40)
    rng = env.rng

    # the stored chunk of the second job passes the 32-page share of a producer that is not the head
    for stored in (20_000, 40_000, 120_000):
        data, values = mixed_stream(rng, 3000, 32)
        head = env.job(chunks.frame(data, [(len(data), chunks.ZLIB)]), len(values), width=32, codec=CODEC_ZLIB,
                       label=f"one compressed chunk before {stored}")
        data, values = direct_stream_wide(rng, (stored + 6000) // 8 + 1)
        plan = [(3000, chunks.ZLIB), (len(data) - 6000, chunks.STORED), (1500, chunks.ZLIB), (1500, chunks.ZLIB)]
        behind = env.job(chunks.frame(data, plan), len(values), codec=CODEC_ZLIB,
                         label=f"stored chunk of {len(data) - 6000} bytes")
        await env.run([head, behind], cycles=60_000)
        expect(head)
        expect(behind)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_inflate_match_at_chunk_start(dut):
    env = await orc.make_env(dut, "test_inflate_match_at_chunk_start")
    require_inflate(env)
    rng = env.rng
    jobs = []
    for runs in (1, 3, 60):
        encoder = rlev2.Encoder(False)
        for _ in range(runs):
            encoder.direct([rng.getrandbits(12) for _ in range(rng.randint(1, 60))])
        prefix = bytes(encoder.data)
        copies = 3
        body = copy_body(prefix, copies)
        assert zlib.decompressobj(-15).decompress(body) == prefix * (copies + 1)
        head, head_values = mixed_stream(rng, 300, 64)
        count = len(head_values) + len(encoder.values) * (copies + 1)
        stream = chunks.frame(head, [(len(head), chunks.ZLIB)]) + chunks.header(len(body), False) + body
        jobs.append(env.job(stream, count, codec=CODEC_ZLIB, label=f"distance {len(prefix)} to the chunk start"))
        first = chunks.header(len(body), False) + body
        jobs.append(env.job(first, len(encoder.values) * (copies + 1), codec=CODEC_ZLIB,
                            label=f"distance {len(prefix)} in the first chunk"))

        # one byte further reaches into the previous chunk, which a raw inflate must refuse
        far = copy_body(prefix, copies, distance=len(prefix) + 1)
        stream = chunks.frame(head, [(len(head), chunks.ZLIB)]) + chunks.header(len(far), False) + far
        jobs.append(env.job(stream, count, codec=CODEC_ZLIB, label=f"distance {len(prefix) + 1} past the start"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.INF_DIST_FAR if "past" in job.label else Err.NONE)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_inflate_header_straddle(dut):
    env = await orc.make_env(dut, "test_inflate_header_straddle")
    require_inflate(env)
    env.mem.set_latency(read=20, read_jitter=30)
    encoder = rlev2.Encoder(True)
    encoder.direct([1, -2, 3])
    start = len(encoder.data)
    encoder.delta([-(1 << 62), -(1 << 62) + 1000] + [-(1 << 62) + 1000 + 7 * index for index in range(1, 30)])
    end = len(encoder.data)
    encoder.short_repeat(-5, 7)
    data = bytes(encoder.data)
    count = len(encoder.values)
    jobs = []
    for cut in range(start, min(end, start + 16)):
        for first, second in ((chunks.STORED, chunks.ZLIB), (chunks.ZLIB, chunks.STORED), (chunks.ZLIB, chunks.ZLIB)):
            stream = chunks.frame(data, [(cut, first), (len(data) - cut, second)])
            jobs.append(env.job(stream, count, signed=True, codec=CODEC_ZLIB, label=f"{first} to {second} at {cut}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


def bad_bodies(rng):
    good = chunks.deflate(b"")
    bodies = [(code, deflate.faulty_body(code)) for code in (
        Err.INF_BLOCK_TYPE, Err.INF_STORED_LEN, Err.INF_SYMBOL_COUNT, Err.INF_CLEN_CODE, Err.INF_REPEAT_FIRST,
        Err.INF_REPEAT_PAST, Err.INF_LITLEN_CODE, Err.INF_DIST_CODE, Err.INF_NO_EOB, Err.INF_LITLEN_SYMBOL,
        Err.INF_DIST_SYMBOL, Err.INF_DIST_FAR)]
    bodies.append((Err.INF_TRUNCATED, good[:1]))
    bodies.append((Err.INF_TRAILING, good + b"\x00\x01"))
    return bodies


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_inflate_bad_chunk_neighbours(dut):
    env = await orc.make_env(dut, "test_inflate_bad_chunk_neighbours", enable=False)
    require_inflate(env)
    env.mem.set_latency(read=80, read_jitter=80, write=30, write_jitter=30)
    rng = env.rng
    jobs = []
    faulty = []
    for code, body in bad_bodies(rng):
        data, values = mixed_stream(rng, 1500, 32)
        cut = len(data) // 2
        stream = (chunks.frame(data[:cut], [(cut, chunks.ZLIB)]) + chunks.header(len(body), False) + body
                  + chunks.frame(data[cut:], [(len(data) - cut, chunks.ZLIB)]))
        job = env.job(stream, len(values), width=32, codec=CODEC_ZLIB, label=f"bad chunk {code.name}")
        faulty.append((job, code))
        neighbour_data, neighbour_values = mixed_stream(rng, 1200, 64)
        plan = [(len(neighbour_data) // 2, chunks.ZLIB), (len(neighbour_data) - len(neighbour_data) // 2,
                                                          chunks.ZLIB)]
        jobs += [job, env.job(chunks.frame(neighbour_data, plan), len(neighbour_values), codec=CODEC_ZLIB,
                              label=f"after {code.name}")]

    # inflated size over the chunk-size limit
    data, values = mixed_stream(rng, 3000, 64)
    stream = chunks.frame(data, [(len(data), chunks.ZLIB)])
    over = env.job(stream, len(values), codec=CODEC_ZLIB, chunk_limit=len(data) - 1, label="inflated over limit")
    faulty.append((over, Err.INF_OVER_LIMIT))
    plain, plain_values = auto_stream(rng, 2000, 16)
    jobs += [over, env.job(plain, len(plain_values), width=16, label="codec none after")]
    await env.enable()
    await env.run(jobs)
    for job, code in faulty:
        expect(job, code)
    for job in jobs:
        if job.label.startswith(("after", "codec none")):
            expect(job)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_inflate_abort_head_reads(dut):
    env = await orc.make_env(dut, "test_inflate_abort_head_reads")
    require_inflate(env)
    env.mem.set_latency(read=2500)
    rng = env.rng
    data, values = mixed_stream(rng, 6000, 64)
    kinds = [(rng.randint(2000, 6000), chunks.ZLIB) for _ in range(12)]
    stream = chunks.frame(data, plan_of(rng, len(data), kinds))
    victim = env.job(stream, len(values), codec=CODEC_ZLIB, label="aborted with engine reads out")
    engine_read = Event()

    def on_read(burst):
        if 1 <= burst.ident <= ENGINES and victim.windows["stream"].touches_beat(burst.address // 64 * 64):
            engine_read.set()

    env.mem.read_observers.append(on_read)
    await env.submit(victim)
    await env.watch(engine_read.wait(), 20000, "first engine read of the victim")
    await ClockCycles(dut.clk, 10)
    assert env.mem.reads_outstanding > 0
    env.mem.set_latency(read=30, read_jitter=30)
    await env.write_ok(orc.ABORT, victim.index)
    victim.outcomes = [env.aborted()]

    # engines and staging pages are taken again at once, before the victim's reads return
    after = []
    for index in range(4):
        data, values = auto_stream(rng, 5000, 64)
        kinds = [(rng.randint(1000, 3000), rng.choice((chunks.ZLIB, chunks.ZLIB, chunks.STORED))) for _ in range(9)]
        after.append(env.job(chunks.frame(data, plan_of(rng, len(data), kinds)), len(values), codec=CODEC_ZLIB,
                             label=f"after the abort {index}"))
    await env.submit_all(after)
    await env.wait_job(victim)
    env.check(victim)
    for job in after:
        await env.wait_job(job)
        env.check(job)
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_inflate_doc_header_short(dut):
    env = await orc.make_env(dut, "test_inflate_doc_header_short")
    require_inflate(env)
    rng = env.rng
    header = bytes([0x00, 0xD0, 0x07])
    assert chunks.parse_header(header) == (256_000, False)
    data, values = mixed_stream(rng, 200, 32)
    lead = chunks.frame(data, [(len(data) // 2, chunks.STORED), (len(data) - len(data) // 2, chunks.ZLIB)])
    jobs = []
    for tail in (0, 1, 5000, 255_999):
        stream = lead + header + rng.randbytes(tail)
        jobs.append(env.job(stream, len(values), width=32, codec=CODEC_ZLIB, chunk_limit=0x7F_FFFF,
                            label=f"256000-byte chunk with {tail} bytes"))
    over = env.job(lead + header + rng.randbytes(100), len(values), width=32, codec=CODEC_ZLIB,
                   chunk_limit=255_999, label="256000-byte chunk over the limit")
    cut = env.job(lead + header[:2], len(values), width=32, codec=CODEC_ZLIB, label="header cut to two bytes")
    jobs += [over, cut]
    await env.run(jobs)
    for job in jobs[:4]:
        expect(job, Err.CHUNK_PAST_END)
        assert job.expected.stream_offset == len(lead)
    expect(over, Err.CHUNK_OVER_LIMIT)
    expect(cut, Err.CHUNK_PAST_END)
    await env.finish()

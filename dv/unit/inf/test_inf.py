import os
import random
import zlib

import cocotb

import inf_stim as stim
from inf_env import ADDR_W, BEAT_BYTES, ENGINES, LIMIT_MAX, SLOTS, InfEnv, Job, bits
from orcmodel.deflate import faulty_body
from orcmodel.desc import Err

SEED = int(os.environ.get("INF_SEED", "1"))
LEVELS = (0, 1, 6, 9)


def rng_for(name):
    return random.Random(f"{SEED}:{name}")


class Jobs:
    def __init__(self, env, limit=LIMIT_MAX):
        self.env = env
        self.limit = limit
        self.count = 0

    def new(self, name=None, limit=None, origin=0):
        job = Job(name or f"job{self.count}", self.count % SLOTS, limit or self.limit, origin)
        self.count += 1
        return job

    def single(self, body, name=None, limit=None, engine=None, exact=None, origin=0):
        job = self.new(name, limit, origin)
        job.compressed(body, engine, exact)
        return self.env.add(job)


def all_accepted(env):
    for job in env.jobs:
        for chunk in job.chunks:
            assert chunk.fault is None, f"stimulus: zlib rejects {chunk.name}, {chunk.describe()}"


async def finish(env, name, max_cycles):
    cycles = await env.run(max_cycles)
    await env.settle()
    env.log_cover(name)
    closed = [chunk for job in env.jobs for chunk in job.ticketed()]
    env.dut._log.info(f"PASS {name}: {len(closed)} chunks, "
                      f"{sum(len(chunk.data) for chunk in closed)} bytes out in {cycles} cycles")
    return cycles


def add_chunks(rng, env, jobs, sources, levels, strategies, sizes, per_job=3, flush=False):
    job = None
    for source in sources:
        for level in levels:
            for strategy in strategies:
                if job is None or len(job.chunks) >= per_job:
                    if job is not None:
                        env.add(job)
                    job = jobs.new(f"{source}-l{level}-{strategy}")
                if rng.random() < 0.3:
                    job.stored(rng.randbytes(rng.randrange(0, 300)))
                data = stim.SOURCES[source](rng, rng.randrange(*sizes))
                flushes = ()
                if flush and data:
                    modes = (zlib.Z_SYNC_FLUSH, zlib.Z_FULL_FLUSH, zlib.Z_PARTIAL_FLUSH, zlib.Z_BLOCK)
                    flushes = [(rng.randrange(len(data)), rng.choice(modes)) for _ in range(rng.randrange(1, 4))]
                job.compressed(stim.compress(data, level, strategy, flushes))
    env.add(job)


# whole streams from zlib

@cocotb.test()
async def test_stream_levels(dut):
    rng = rng_for("levels")
    env = InfEnv(dut, rng.randrange(1 << 30), pl_ready_rate=0.9)
    await env.reset()
    jobs = Jobs(env)
    add_chunks(rng, env, jobs, ("rle", "random", "repetitive"), LEVELS, ("default",), (1, 24000))
    add_chunks(rng, env, jobs, ("rle",), (6,), ("default",), (60000, 70000), per_job=1)
    all_accepted(env)
    await finish(env, "levels", 600000)


@cocotb.test()
async def test_stream_strategies(dut):
    rng = rng_for("strategies")
    env = InfEnv(dut, rng.randrange(1 << 30), pl_ready_rate=0.8, latency_jitter=40)
    await env.reset()
    jobs = Jobs(env)
    strategies = ("filtered", "huffman", "rle", "fixed")
    add_chunks(rng, env, jobs, ("rle", "repetitive"), (1, 9), strategies, (1, 12000))
    add_chunks(rng, env, jobs, ("rle", "random", "repetitive"), (1, 6), ("default", "fixed"), (100, 12000),
               flush=True)
    all_accepted(env)
    await finish(env, "strategies", 600000)


@cocotb.test()
async def test_stream_edges(dut):
    rng = rng_for("edges")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=30)
    await env.reset()
    jobs = Jobs(env)

    # empty output in several forms
    job = jobs.new("empty-out")
    job.compressed(stim.compress(b"", 6))
    job.compressed(stim.stored_block(b""))
    job.compressed(stim.FixedBlock().end().bytes())
    job.compressed(stim.stored_block(b"", final=False) + stim.FixedBlock().end().bytes())
    env.add(job)

    # line-size edges
    job = jobs.new("line-edges")
    for size in (1, 127, 128, 129, 255, 256, 257, 64 * 1024):
        job.compressed(stim.compress(rng.randbytes(size), rng.choice(LEVELS)))
    env.add(job)

    # stored blocks at full size, and after a fixed block that leaves a partial byte
    job = jobs.new("stored")
    job.compressed(stim.compress(rng.randbytes(150000), 0))
    for count in range(1, 9):
        bits = stim.FixedBlock(final=False).literals(b"xyz"[:count % 3 + 1] * count).end().bits
        job.compressed(stim.stored_after(bits, rng.randbytes(70)))
    job.compressed(stim.stored_block(b"", final=False) + stim.stored_block(rng.randbytes(65535)))
    env.add(job)

    # output exactly at the chunk-size limit is legal
    data = stim.repetitive_data(rng, 5000)
    jobs.single(stim.compress(data, 9), "at-limit", limit=len(data))
    data = bytes(300)
    jobs.single(stim.compress(data, 9), "small-limit", limit=len(data))
    all_accepted(env)
    await finish(env, "edges", 400000)


@cocotb.test()
async def test_stream_distance(dut):
    rng = rng_for("distance")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=60)
    await env.reset()
    jobs = Jobs(env)
    engine = rng.randrange(ENGINES)
    cases = [
        [("literal", b"a"), ("match", 10, 1)],
        [("literal", b"abc"), ("match", 3, 3), ("match", 258, 6)],
        [("literal", bytes(range(200))), ("match", 258, 200), ("match", 4, 458)],
        [("literal", b"0123456789abcdef"), ("match", 130, 16), ("match", 146, 146)],
    ]
    job = jobs.new("start")
    for operations in cases:
        body = stim.fixed_stream(operations)
        chunk = job.compressed(body, engine)
        assert chunk.fault is None and chunk.expected == stim.expand(operations)
    env.add(job)

    # the full 32 KiB window back to the first byte of the chunk
    head = rng.randbytes(32768)
    body = stim.stored_block(head, final=False) + stim.fixed_stream([("match", 258, 32768), ("match", 3, 32768)])
    job = jobs.new("window")
    chunk = job.compressed(body, engine)
    assert chunk.fault is None and chunk.expected == head + head[:258] + head[258:261]
    env.add(job)

    # the history of the previous chunk on the same engine must not be visible
    job = jobs.new("fresh-history")
    chunk = job.compressed(stim.fixed_stream([("match", 3, 1)]), engine)
    assert Err.INF_DIST_FAR in chunk.fault.codes
    env.add(job)
    job = jobs.new("one-past")
    chunk = job.compressed(stim.fixed_stream([("literal", b"abcd"), ("match", 5, 5)]), engine)
    assert Err.INF_DIST_FAR in chunk.fault.codes
    env.add(job)
    job = jobs.new("after")
    job.compressed(stim.fixed_stream([("literal", b"q"), ("match", 40, 1)]), engine)
    env.add(job)

    # zlib's own matches back to byte 0 of each chunk
    job = jobs.new("zlib-start")
    for _ in range(6):
        pattern = rng.randbytes(rng.randrange(3, 300))
        job.compressed(stim.compress(pattern * rng.randrange(2, 100), rng.choice((1, 6, 9))), engine)
    env.add(job)
    await finish(env, "distance", 300000)


def dynamic_cases(rng):
    cases = []

    # one distance code of one bit, an incomplete code that zlib allows
    cases.append(({97: 2, 98: 2, 256: 2, 257: 2}, {0: 1}, [("literal", b"ab"), ("match", 3, 1)]))

    # no distance code at all, and a single literal/length code
    cases.append(({97: 1, 256: 1}, {}, [("literal", b"aaaaa")]))
    cases.append(({256: 1}, {}, []))

    # literal codes of every length up to 15 bits
    lengths = {97 + index: index + 1 for index in range(15)}
    lengths[256] = 15
    cases.append((lengths, {}, [("literal", bytes(range(97, 112)))] * 3))

    # length and distance codes of every length up to 15 bits
    lengths = {97: 1, 256: 2, 257: 3}
    lengths.update({258 + index: 4 + index for index in range(12)})
    lengths[270] = 15
    distances = {index: index + 1 for index in range(15)}
    distances[15] = 15
    symbols = [("literal", b"a" * 200)]
    for code in range(16):
        symbols.append(("match", rng.choice((3, 4, 5, 10, 23)), stim.DIST_BASE[code]))
    cases.append((lengths, distances, symbols))

    # full alphabets, 286 literal/length and 30 distance codes
    lengths = {symbol: 8 if symbol < 226 else 9 for symbol in range(286)}
    distances = {code: 4 if code < 2 else 5 for code in range(30)}
    symbols = [("literal", bytes(range(256)))] + [("match", 258, 1)] * 128
    for code in range(29):
        symbols.append(("match", stim.LENGTH_BASE[code] + rng.randrange(1 << stim.LENGTH_EXTRA[code]), 1))
    for code in range(30):
        symbols.append(("match", 3, stim.DIST_BASE[code] + rng.randrange(1 << stim.DIST_EXTRA[code])))
    cases.append((lengths, distances, symbols))
    return cases


@cocotb.test()
async def test_stream_dynamic(dut):
    rng = rng_for("dynamic")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=100)
    await env.reset()
    jobs = Jobs(env)
    cases = dynamic_cases(rng)

    job = jobs.new("crafted")
    for literal_lengths, distance_lengths, symbols in cases:
        chunk = job.compressed(stim.dynamic_block(literal_lengths, distance_lengths, symbols).bytes())
        assert chunk.expected == stim.expand(symbols), f"stimulus: zlib and the reference differ on {chunk.name}"
    env.add(job)

    # several dynamic blocks in one chunk, each with its own tables
    job = jobs.new("tables")
    for _ in range(3):
        bits = None
        picks = [rng.choice(cases) for _ in range(rng.randrange(2, 6))]
        for index, (literal_lengths, distance_lengths, symbols) in enumerate(picks):
            bits = stim.dynamic_block(literal_lengths, distance_lengths, symbols, index == len(picks) - 1, bits)
        chunk = job.compressed(bits.bytes())
        assert chunk.expected == b"".join(stim.expand(pick[2]) for pick in picks)
    env.add(job)

    # deep trees from zlib
    longest = 0
    job = jobs.new("skewed")
    for level, strategy in ((6, "huffman"), (9, "default"), (6, "filtered")):
        body = stim.compress(stim.skewed_data(rng, 46367), level, strategy)
        longest = max(longest, stim.first_block_code_lengths(body)[0])
        job.compressed(body)
    env.add(job)
    all_accepted(env)
    await finish(env, "dynamic", 400000)
    dut._log.info(f"COVER dynamic: longest zlib literal/length code {longest} bits")


# engines

@cocotb.test()
async def test_engine_back_to_back(dut):
    rng = rng_for("back")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=150)
    await env.reset()
    jobs = Jobs(env)
    for index in range(SLOTS):
        job = jobs.new(f"spread{index}")
        for number in range(2 * ENGINES):
            source = rng.choice(("rle", "repetitive", "random"))
            data = stim.SOURCES[source](rng, rng.randrange(0, 1500))
            job.compressed(stim.compress(data, rng.choice(LEVELS)), number % ENGINES)
        env.add(job)
    job = jobs.new("one-engine")
    for _ in range(40):
        job.compressed(stim.compress(stim.rle_stream(rng, rng.randrange(1, 400)), 6), 5)
    env.add(job)
    all_accepted(env)
    await finish(env, "back to back", 400000)


@cocotb.test()
async def test_engine_all_busy(dut):
    rng = rng_for("busy")
    env = InfEnv(dut, rng.randrange(1 << 30))
    await env.reset()
    jobs = Jobs(env)
    for index in range(4):
        job = jobs.new(f"wide{index}")
        for _ in range(5):
            source = rng.choice(("rle", "repetitive"))
            job.compressed(stim.compress(stim.SOURCES[source](rng, rng.randrange(10000, 20000)), 6))
        env.add(job)
    all_accepted(env)
    await finish(env, "all busy", 600000)
    assert env.cover["engines_open"] == ENGINES, f"at most {env.cover['engines_open']} engines held chunks at once"


@cocotb.test()
async def test_engine_backpressure(dut):
    rng = rng_for("pressure")
    env = InfEnv(dut, rng.randrange(1 << 30), pl_ready_rate=0.25, single_line=True, req_ready_rate=0.4,
                 latency=80, latency_jitter=200, landing=4, ticket_rate=0.3)
    await env.reset()
    jobs = Jobs(env)
    for index in range(8):
        job = jobs.new()
        for _ in range(rng.randrange(1, 5)):
            source = rng.choice(("rle", "repetitive", "random"))
            data = stim.SOURCES[source](rng, rng.randrange(0, 9000))
            job.compressed(stim.compress(data, rng.choice(LEVELS), rng.choice(tuple(stim.STRATEGIES))))
        env.add(job)
    all_accepted(env)
    await finish(env, "backpressure", 600000)


@cocotb.test()
async def test_engine_fast_memory(dut):
    rng = rng_for("fast")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=1, landing=16, pl_ready_rate=0.95)
    await env.reset()
    jobs = Jobs(env)
    for index in range(6):
        job = jobs.new()
        for _ in range(4):
            data = stim.SOURCES[rng.choice(("rle", "random"))](rng, rng.randrange(0, 20000))
            job.compressed(stim.compress(data, rng.choice(LEVELS)))
        env.add(job)
    all_accepted(env)
    await finish(env, "fast memory", 400000)


# zlib decides on fuzzed chunks

def fuzz_bases(rng):
    bases = [
        stim.compress(stim.rle_stream(rng, 700), 6),
        stim.compress(stim.repetitive_data(rng, 900), 9, "fixed"),
        stim.compress(stim.repetitive_data(rng, 600), 1),
        stim.compress(rng.randbytes(120), 0),
        stim.compress(stim.rle_stream(rng, 500), 6, "huffman"),
        stim.compress(stim.repetitive_data(rng, 2000), 6, "default", [(700, zlib.Z_SYNC_FLUSH)]),
    ]
    return bases


async def fuzz_run(dut, name, bodies, seed, **options):
    env = InfEnv(dut, seed, latency=options.pop("latency", 40), **options)
    await env.reset()
    jobs = Jobs(env, limit=1 << 16)
    rejected = 0
    for body in bodies:
        chunk = jobs.single(body).chunks[0]
        rejected += chunk.fault is not None
    dut._log.info(f"{name}: zlib rejects {rejected} of {len(bodies)} chunks")
    await finish(env, name, 200 * len(bodies) + 100000)


@cocotb.test()
async def test_fuzz_flips(dut):
    rng = rng_for("flips")
    bodies = []
    for base in fuzz_bases(rng):
        for _ in range(40):
            bodies.append(stim.flip(rng, base, 1))
        for _ in range(25):
            bodies.append(stim.flip(rng, base, rng.randrange(2, 9)))
        # flips inside the block header, where a dynamic table is built
        for _ in range(15):
            body = bytearray(base)
            body[rng.randrange(min(len(base), 40))] ^= 1 << rng.randrange(8)
            bodies.append(bytes(body))
    await fuzz_run(dut, "flips", bodies, rng.randrange(1 << 30), pl_ready_rate=0.9)


@cocotb.test()
async def test_fuzz_truncate(dut):
    rng = rng_for("truncate")
    bodies = []
    small = [
        stim.compress(stim.rle_stream(rng, 200), 6),
        stim.compress(stim.repetitive_data(rng, 300), 6, "fixed"),
        stim.compress(rng.randbytes(20), 0),
    ]
    for base in small:
        for cut in range(len(base)):
            bodies.append(base[:cut])
    await fuzz_run(dut, "truncate", bodies, rng.randrange(1 << 30))


@cocotb.test()
async def test_fuzz_append(dut):
    rng = rng_for("append")
    bodies = []
    for base in fuzz_bases(rng):
        for count in (1, 1, 2, 3, 17, 64):
            bodies.append(base + rng.randbytes(count))
        bodies.append(base + b"\0")
        bodies.append(base + base)
        bodies.append(base[:-1] + rng.randbytes(3))
    await fuzz_run(dut, "append", bodies, rng.randrange(1 << 30), pl_ready_rate=0.7)


# hand-built faults

@cocotb.test()
async def test_error_headers(dut):
    rng = rng_for("headers")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=50)
    await env.reset()
    jobs = Jobs(env, limit=1 << 20)
    good = [stim.compress(stim.rle_stream(rng, 3000), 6) for _ in range(4)]
    expected = {}

    def faulty(name, body, code, limit=None, exact=None, origin=0):
        # every faulty chunk has its own job, with good jobs in the other slots alongside
        chunk = jobs.single(body, name, limit=limit, exact=exact, origin=origin).chunks[0]
        assert chunk.fault is not None and code in chunk.fault.codes, f"{name}: zlib says {chunk.describe()}"
        expected[name] = code
        jobs.single(rng.choice(good), f"good-after-{name}")

    for code in range(Err.INF_BLOCK_TYPE, Err.INF_DIST_FAR + 1):
        faulty(f"crafted-{code:#04x}", faulty_body(Err(code)), code, exact=0 if code == Err.INF_BLOCK_TYPE else None)
    body, offset = stim.bad_type_after_stored(rng.randbytes(40))
    faulty("type-after-stored", body, Err.INF_BLOCK_TYPE, exact=offset)

    whole = stim.compress(stim.repetitive_data(rng, 4000), 6)
    faulty("truncated", whole[:len(whole) // 2], Err.INF_TRUNCATED)
    faulty("truncated-final-byte", whole[:-1], Err.INF_TRUNCATED)
    faulty("empty-body", b"", Err.INF_TRUNCATED)
    faulty("not-final", stim.stored_block(b"abc", final=False), Err.INF_TRUNCATED)
    faulty("trailing", whole + b"\x5a", Err.INF_TRAILING, exact=len(whole))
    faulty("trailing-stored", stim.stored_block(b"abc") + bytes(5), Err.INF_TRAILING, exact=8)

    data = bytes(20000)
    body = stim.compress(data, 9)
    faulty("over-limit", body, Err.INF_OVER_LIMIT, limit=len(data) - 1)
    faulty("over-limit-far", body, Err.INF_OVER_LIMIT, limit=len(body) + 1)
    faulty("over-limit-by-one", stim.compress(bytes(1001), 6), Err.INF_OVER_LIMIT, limit=1000)
    body = stim.stored_block(rng.randbytes(400), final=False) + stim.fixed_stream([("match", 258, 400)])
    faulty("over-limit-match", body, Err.INF_OVER_LIMIT, limit=600)

    # offsets near the top of the 32-bit stream offset
    faulty("far-type", faulty_body(Err.INF_BLOCK_TYPE), Err.INF_BLOCK_TYPE, exact=0, origin=0xFFFF_FF00)
    faulty("far-trailing", whole + bytes(3), Err.INF_TRAILING, exact=len(whole), origin=0xFFFF_0000 - len(whole))

    # faults on every engine at once, in four jobs and then in one
    bad = faulty_body(Err.INF_DIST_FAR)
    for index in range(SLOTS):
        job = jobs.new(f"together{index}")
        job.compressed(bad)
        job.compressed(bad)
        env.add(job)
    job = jobs.new("one-job")
    for _ in range(ENGINES):
        job.compressed(rng.choice((bad, faulty_body(Err.INF_LITLEN_SYMBOL))))
    env.add(job)
    await finish(env, "headers", 400000)

    for job in env.jobs:
        if job.name in expected or job.name.startswith(("together", "one-job")):
            assert job.error is not None, f"{job.name}: no error reported"
            env.dut._log.info(f"{job.name}: code {job.error[0]:#04x} at stream byte {job.error[1]}, "
                              f"body starts at {job.chunks[0].body_start}")


# kill

@cocotb.test()
async def test_kill_mid_chunk(dut):
    rng = rng_for("kill")
    env = InfEnv(dut, rng.randrange(1 << 30), pl_ready_rate=0.8)
    await env.reset()
    jobs = Jobs(env)
    big = stim.compress(stim.rle_stream(rng, 60000), 6)
    small = stim.compress(stim.repetitive_data(rng, 5000), 6)
    for engine, (lines, cycles) in enumerate([(None, 3), (None, 100), (None, 400), (2, None), (40, None),
                                              (300, None), (None, 160), (1, None)]):
        job = jobs.new(f"victim{engine}")
        job.compressed(big, engine)
        job.compressed(big, (engine + 1) % ENGINES)
        job.abort_after_lines = lines
        job.abort_after_cycles = cycles
        env.add(job)
        job = jobs.new(f"next{engine}")
        job.compressed(small, engine)
        env.add(job)
    all_accepted(env)
    await finish(env, "kill", 600000)
    for job in env.jobs:
        if job.name.startswith("victim"):
            assert job.kill_raised, f"{job.name} finished before its kill"
            assert all(len(c.data) < len(c.expected) for c in job.ticketed()), f"{job.name} ran to its end"


@cocotb.test()
async def test_kill_random(dut):
    rng = rng_for("kills")
    env = InfEnv(dut, rng.randrange(1 << 30), pl_ready_rate=0.6, latency_jitter=100, kill_delay=(1, 40))
    await env.reset()
    jobs = Jobs(env, limit=1 << 18)
    bases = fuzz_bases(rng)
    for index in range(40):
        job = jobs.new()
        for _ in range(rng.randrange(1, 5)):
            pick = rng.random()
            if pick < 0.15:
                body = stim.flip(rng, rng.choice(bases), 1)
            else:
                data = stim.SOURCES[rng.choice(("rle", "repetitive"))](rng, rng.randrange(0, 12000))
                body = stim.compress(data, rng.choice(LEVELS))
            job.compressed(body)
        if rng.random() < 0.4:
            job.abort_after_cycles = rng.randrange(0, 3000)
        env.add(job)
    await finish(env, "random kills", 900000)


class WaitingRead:
    # the victim's first read request gets no rd_req_ready until its kill has been up for hold cycles
    def __init__(self, env, engine, victim, successor, wait=3, hold=64):
        self.env = env
        self.engine = engine
        self.victim = victim
        self.successor = successor
        self.wait = wait
        self.hold = hold
        self.request = None
        self.raised = None
        self.kill_cycle = None
        self.taken = None
        env.req_hold |= 1 << engine
        env.monitors.append(self.step)

    def port(self, name, width=1):
        return bits(int(getattr(self.env.dut, name).value), self.engine, width)

    def step(self):
        if self.taken is None:
            self.waiting()
        self.landed()

    def waiting(self):
        env = self.env
        dut = env.dut
        slot = self.victim.job.slot
        request = None
        if self.port("rd_req_valid"):
            request = (self.port("rd_req_addr", ADDR_W), self.port("rd_req_beats", 5), self.port("rd_req_slot", 2))
        if self.request is None:
            if request is None:
                return
            self.request = request
            self.raised = env.cycle

        address, beats, _ = self.request
        where = (f"engine {self.engine} read {address:#012x} x{beats} of {self.victim.name} (slot {slot}), "
                 f"raised in cycle {self.raised}")
        if self.kill_cycle is not None:
            where += f" and waiting since the kill in cycle {self.kill_cycle}"
        problems = []
        if request is None:
            problems.append("withdrawn")
        elif request[2] != slot:
            problems.append(f"now carries slot {request[2]}")
        elif request != self.request:
            problems.append(f"changed to {request[0]:#012x} x{request[1]}")
        if self.port("inf_idle"):
            problems.append(f"engine {self.engine} reports idle")
        if not (int(dut.inf_busy.value) >> slot) & 1:
            problems.append(f"inf_busy[{slot}] is low")
        if int(dut.tk_valid.value) and int(dut.tk_ready.value) and int(dut.tk_engine.value) == self.engine:
            problems.append(f"a ticket of slot {int(dut.tk_slot.value)} is taken for the engine")
        if problems:
            env.fail(f"{where}: {', '.join(problems)}")

        if self.port("rd_req_ready"):
            self.taken = env.cycle
        elif self.kill_cycle is None and env.cycle - self.raised >= self.wait:
            env.schedule_kill(self.victim.job, 0)
            self.kill_cycle = env.cycle + 1
        elif self.kill_cycle is not None and env.cycle >= self.kill_cycle + self.hold:
            env.req_hold &= ~(1 << self.engine)

    def landed(self):
        env = self.env
        if env.presented is None or self.successor.ticket_cycle is None:
            return
        engine, beat = env.presented
        if engine != self.engine or not self.port("rd_data_ready"):
            return
        if beat["address"] // BEAT_BYTES in self.victim.beat_range():
            env.fail(f"engine {engine} takes beat {beat['address']:#012x} of {self.victim.name} "
                     f"while {self.successor.name} is open")


@cocotb.test()
async def test_kill_waiting_request(dut):
    rng = rng_for("waiting")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=40)
    await env.reset()
    engine = rng.randrange(ENGINES)
    victim = Job("victim", 1)
    victim.compressed(stim.compress(stim.rle_stream(rng, 30000), 6), engine)
    env.add(victim)
    successor = Job("next", 2)
    successor.compressed(stim.compress(stim.repetitive_data(rng, 6000), 6), engine)
    env.add(successor)
    all_accepted(env)
    watch = WaitingRead(env, engine, victim.chunks[0], successor.chunks[0])
    await finish(env, "waiting request", 20000)

    assert watch.kill_cycle is not None, "stimulus: no read request of the victim before the kill"
    assert victim.kill_raised and victim.chunks[0].killed, "the victim finished before its kill"
    assert watch.taken is not None and watch.taken >= watch.kill_cycle + watch.hold, \
        f"the victim's read was taken in cycle {watch.taken}, before the hold ended"
    next_ticket = successor.chunks[0].ticket_cycle
    assert next_ticket > watch.taken, f"engine {engine} took its next ticket in cycle {next_ticket}, " \
        f"before the victim's read was taken in cycle {watch.taken}"
    dut._log.info(f"waiting request: raised in cycle {watch.raised}, kill in cycle {watch.kill_cycle}, "
                  f"taken in cycle {watch.taken}, next ticket in cycle {next_ticket}")

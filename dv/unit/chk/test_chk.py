import os
import random

import cocotb

from chk_env import BEAT_BYTES, LIMIT_MAX, SLOTS, ChkEnv, Job
from orcmodel import chunks, rlev2

SEED = int(os.environ.get("CHK_SEED", "1"))
BLOCK_SIZE = 256 * 1024


def rng_for(name):
    return random.Random(f"{SEED}:{name}")


class Column:
    # integer column bytes from the project's RLEv2 encoder, handed out in slices
    def __init__(self, rng, size):
        encoder = rlev2.Encoder(False)
        data = bytearray()
        while len(data) < size:
            count = rng.randint(1, 600)
            shape = rng.random()
            if shape < 0.3:
                values = [rng.getrandbits(rng.randint(1, 40))] * count
            elif shape < 0.6:
                start = rng.getrandbits(20)
                step = rng.randint(0, 50)
                values = [start + step * index for index in range(count)]
            else:
                values = [rng.getrandbits(rng.randint(1, 64)) for _ in range(count)]
            data += encoder.auto(values)
        self.data = bytes(data)
        self.rng = rng

    def take(self, size):
        start = self.rng.randrange(0, len(self.data) - size + 1)
        return self.data[start:start + size]


class Stream:
    def __init__(self, column, level=6):
        self.column = column
        self.level = level
        self.data = bytearray()

    def stored(self, size):
        self.data += chunks.frame(self.column.take(size), [(size, chunks.STORED)])
        return self

    def compressed(self, size, level=None):
        plan = [(size, chunks.ZLIB, self.level if level is None else level)]
        self.data += chunks.frame(self.column.take(size), plan)
        return self

    def body(self, body):
        self.data += chunks.frame(b"", [(bytes(body), chunks.RAW)])
        return self

    def exact(self, size):
        # a compressed body of exactly size bytes, from stored Deflate blocks
        count = size - 5
        for _ in range(20):
            body = chunks.deflate(self.column.take(count) if count else b"", 0)
            if len(body) == size:
                return self.body(body)
            count += size - len(body)
        raise AssertionError(f"stimulus: no stored Deflate body of {size} bytes")

    def header(self, length, original):
        self.data += chunks.header(length, original)
        return self

    def bytes(self):
        return bytes(self.data)


class Slots:
    def __init__(self):
        self.count = 0

    def job(self, name, stream, zlib=True, limit=LIMIT_MAX, offset=0, slot=None):
        if slot is None:
            slot = self.count % SLOTS
        self.count += 1
        return Job(name, slot, stream, zlib, limit, offset)


async def bench(dut, name, column_bytes, **settings):
    rng = rng_for(name)
    env = ChkEnv(dut, rng.randrange(1 << 30), **settings)
    await env.reset()
    return rng, env, Column(rng, column_bytes), Slots()


async def finish(env, name):
    cycles = await env.run()
    await env.settle()
    env.log_cover(name)
    chunk_total = sum(job.chunk_count for job in env.jobs)
    env.dut._log.info(f"PASS {name}: {len(env.jobs)} jobs, {chunk_total} chunks in {cycles} cycles")
    return cycles


def mixed(rng, column, count, sizes=(0, 400), compressed=0.5):
    stream = Stream(column, rng.choice([1, 6, 9]))
    for _ in range(count):
        size = rng.randint(*sizes)
        if rng.random() < compressed:
            stream.compressed(size)
        else:
            stream.stored(size)
    return stream


@cocotb.test()
async def test_header_offsets(dut):
    """chunk headers at every byte of a beat and across beats, codec none at every address offset"""
    rng, env, column, slots = await bench(dut, "offsets", 40000, latency=40, jitter=20, foreign_rate=0.2)

    # a 65-byte step moves the next header one byte on
    for offset in (0, 1, 37, 62, 63):
        stream = Stream(column)
        for _ in range(BEAT_BYTES):
            stream.stored(62)
        env.add(slots.job(f"stored_step_{offset}", stream.bytes(), offset=offset))

    # a stored chunk of 0 to 63 bytes puts each compressed header on the next offset
    for offset in (0, 2, 61):
        stream = Stream(column)
        for target in range(BEAT_BYTES):
            pad = (target - offset - len(stream.data) - 3) % BEAT_BYTES
            stream.stored(pad)
            stream.compressed(rng.randint(0, 300), rng.choice([0, 1, 6]))
        env.add(slots.job(f"compressed_step_{offset}", stream.bytes(), offset=offset))

    # three-byte stored chunks and headers straddling every beat edge
    for offset in range(0, BEAT_BYTES, 7):
        stream = Stream(column)
        for _ in range(40):
            stream.stored(rng.choice([0, 1, 2, 3, 61, 62, 63, 64, 125, 126]))
        env.add(slots.job(f"short_{offset}", stream.bytes(), offset=offset))

    for offset in range(BEAT_BYTES):
        data = column.take(rng.choice([1, 2, 63, 64, 65, 127, 128, 129, rng.randint(1, 700)]))
        env.add(slots.job(f"none_{offset}", data, zlib=False, offset=offset))

    await finish(env, "header offsets")
    assert len(env.header_offsets) == BEAT_BYTES, f"headers on {len(env.header_offsets)} beat offsets"


@cocotb.test()
async def test_chunk_lengths(dut):
    """lengths 0, 1, the limit and one above it, stored and compressed, at limits 1, 1,000 and 256 KiB"""
    rng, env, column, slots = await bench(dut, "lengths", BLOCK_SIZE + 80000, latency=60, foreign_rate=0.1,
                                          bp=dict(rate=0.9), oq=dict(rate=0.8))

    for limit in (1, 1000, BLOCK_SIZE):
        stream = Stream(column).stored(0).stored(1).body(b"\x03")
        if limit >= 5:
            stream.exact(5).exact(limit).stored(limit).compressed(min(limit, 900)).stored(0)
        stream.stored(min(limit, 2)).body(column.take(1))
        env.add(slots.job(f"at_limit_{limit}", stream.bytes(), limit=limit, offset=rng.randrange(BEAT_BYTES)))

        stream = Stream(column).stored(1).stored(0)
        stream.header(limit + 1, True).data += column.take(limit + 1)
        env.add(slots.job(f"stored_over_{limit}", stream.bytes(), limit=limit, offset=rng.randrange(BEAT_BYTES)))

        stream = Stream(column).stored(min(limit, 3)).body(b"\x03")
        stream.header(limit + 1, False).data += column.take(limit + 1)
        env.add(slots.job(f"compressed_over_{limit}", stream.bytes(), limit=limit, offset=rng.randrange(BEAT_BYTES)))

    # the largest limit, and a length field of all ones
    stream = Stream(column).stored(1000).compressed(3000).stored(0)
    env.add(slots.job("limit_max", stream.bytes(), limit=LIMIT_MAX))
    stream = Stream(column).stored(10).header(LIMIT_MAX, True)
    env.add(slots.job("length_max_over", stream.bytes(), limit=LIMIT_MAX - 1))
    env.add(slots.job("length_max_past", stream.bytes(), limit=LIMIT_MAX))

    # codec none of 0, 1 and the block size
    for size in (0, 1, 128, 129, BLOCK_SIZE):
        env.add(slots.job(f"none_{size}", column.take(size), zlib=False, offset=rng.randrange(BEAT_BYTES)))
    env.add(slots.job("zlib_empty", b"", offset=rng.randrange(BEAT_BYTES)))

    await finish(env, "chunk lengths")


@cocotb.test()
async def test_stream_ends(dut):
    """streams that end inside a header or a body, on a chunk end, and the order of the header checks"""
    rng, env, column, slots = await bench(dut, "ends", 30000, latency=50, jitter=30, foreign_rate=0.2)

    for last in ("stored", "compressed"):
        for offset in (0, 30, 61, 62, 63):
            stream = mixed(rng, column, rng.randint(0, 4))
            head = len(stream.data)
            if last == "stored":
                stream.stored(rng.randint(2, 300))
            else:
                stream.compressed(rng.randint(2, 300))
            whole = stream.bytes()
            body_end = len(whole) - head
            # cut inside the header, on the first body byte, one short and at the chunk end
            for keep in (0, 1, 2, 3, 4, body_end - 1, body_end):
                name = f"{last}_{offset}_cut_{keep}"
                env.add(slots.job(name, whole[:head + keep], offset=(offset + keep * 13) % BEAT_BYTES))
            env.add(slots.job(f"{last}_{offset}_clean", mixed(rng, column, 3).bytes(), offset=offset))

    # one byte past the end, with and without the limit check ahead of it
    stream = Stream(column).stored(20).header(40, True)
    stream.data += column.take(39)
    env.add(slots.job("past_by_one", stream.bytes(), limit=100))
    env.add(slots.job("past_and_over", stream.bytes(), limit=39))
    env.add(slots.job("over_not_past", Stream(column).stored(50).compressed(60).bytes(), limit=45))
    env.add(slots.job("none_after_errors", column.take(300), zlib=False, offset=5))

    await finish(env, "stream ends")


@cocotb.test()
async def test_tiny_chunks(dut):
    """long runs of chunks of 0 to 3 bytes, stored and compressed"""
    rng, env, column, slots = await bench(dut, "tiny", 10000, latency=40, engine_time=(1, 6))
    headers = 0
    for index, count in enumerate((1500, 300, 300, 300)):
        stream = Stream(column)
        for _ in range(count):
            size = rng.randint(0, 3)
            if rng.random() < 0.3:
                stream.compressed(size, rng.choice([0, 6]))
            else:
                stream.stored(size)
        headers += count
        env.add(slots.job(f"tiny_{index}", stream.bytes(), offset=rng.randrange(BEAT_BYTES)))
    cycles = await finish(env, "tiny chunks")
    dut._log.info(f"RATE tiny chunks: {cycles / headers:.2f} cycles per chunk header")


@cocotb.test()
async def test_engines_busy(dut):
    """every engine busy for long stretches, ticket stalls, stalls on the order queue and bypass"""
    rng, env, column, slots = await bench(dut, "busy", 60000, latency=80, jitter=40, foreign_rate=0.3,
                                          blocked_rate=0.1, engine_time=(300, 2500),
                                          tk=dict(rate=0.7, stall_chance=0.01, stall=(5, 40)),
                                          oq=dict(rate=0.6, stall_chance=0.005, stall=(50, 600)),
                                          bp=dict(rate=0.5, stall_chance=0.005, stall=(100, 800)))
    for index in range(6):
        stream = mixed(rng, column, rng.randint(12, 24), sizes=(0, 3000), compressed=0.7)
        env.add(slots.job(f"busy_{index}", stream.bytes(), offset=rng.randrange(BEAT_BYTES)))
    await finish(env, "engines busy")
    assert env.cover["engines_full"] > 1000, "the engines were never all busy for long"


@cocotb.test()
async def test_stored_stalls(dut):
    """large stored chunks and codec none under bypass stalls, shared read data and read latency jitter"""
    rng, env, column, slots = await bench(dut, "stalls", 70000, latency=120, jitter=120, grant_rate=0.7,
                                          foreign_rate=0.4, blocked_rate=0.2, landing=3, oq=dict(rate=0.5),
                                          bp=dict(rate=0.7, stall_chance=0.003, stall=(50, 1500)))
    for index in range(6):
        stream = mixed(rng, column, rng.randint(3, 8), sizes=(1, 12000), compressed=0.2)
        env.add(slots.job(f"stored_{index}", stream.bytes(), offset=rng.randrange(BEAT_BYTES)))
        env.add(slots.job(f"none_{index}", column.take(rng.randint(1, 60000)), zlib=False,
                          offset=rng.randrange(BEAT_BYTES)))
    await finish(env, "stored stalls")


@cocotb.test()
async def test_kills(dut):
    """kills at a sweep of points in each job phase, queued aborts, the neighbours and the slot's next job exact"""
    rng = rng_for("kills")
    column = Column(rng, 60000)
    settings = [
        dict(step=12, latency=40, engine_time=(4, 40)),
        dict(step=30, latency=90, jitter=40, foreign_rate=0.3, engine_time=(200, 900),
             bp=dict(rate=0.5, stall_chance=0.01, stall=(20, 200)), oq=dict(rate=0.6)),
        # order-queue and ticket stalls, so that kills meet waiting entries and tickets
        dict(step=20, latency=60, jitter=60, grant_rate=0.6, engine_time=(20, 300),
             oq=dict(rate=0.3, stall_chance=0.02, stall=(10, 120)),
             tk=dict(rate=0.4, stall_chance=0.02, stall=(5, 30))),
    ]
    for round_index, setting in enumerate(settings):
        step = setting.pop("step")
        env = ChkEnv(dut, rng.randrange(1 << 30), **setting)
        if round_index == 0:
            await env.reset()
        slots = Slots()
        for victim in range(24):
            delay = victim * step + rng.randrange(step)
            stream = mixed(rng, column, rng.randint(3, 10), sizes=(0, 1500), compressed=0.5)
            job = slots.job(f"r{round_index}_victim_{victim}", stream.bytes(), offset=rng.randrange(BEAT_BYTES))
            job.kill_after = delay
            env.add(job)
            if victim % 6 == 5:
                queued = env.add(slots.job(f"r{round_index}_queued_{victim}", mixed(rng, column, 3).bytes()))
                queued.abort_queued = True
            neighbour = slots.job(f"r{round_index}_next_{victim}", mixed(rng, column, rng.randint(1, 5)).bytes(),
                                  zlib=rng.random() < 0.8, offset=rng.randrange(BEAT_BYTES))
            env.add(neighbour)
        # codec none killed mid-body
        for victim in range(6):
            job = env.add(slots.job(f"r{round_index}_none_{victim}", column.take(rng.randint(2000, 20000)),
                                    zlib=False, offset=rng.randrange(BEAT_BYTES)))
            job.kill_after = rng.randint(60, 400)
            env.add(slots.job(f"r{round_index}_none_next_{victim}", column.take(rng.randint(1, 3000)), zlib=False))
        await finish(env, f"kills round {round_index}")


@cocotb.test()
async def test_back_to_back(dut):
    """jobs back to back in all four slots, codec none and zlib, with framing errors and kills among them"""
    rng, env, column, slots = await bench(dut, "back", 60000, latency=70, jitter=60, foreign_rate=0.25,
                                          blocked_rate=0.1, engine_time=(10, 400), tk=dict(rate=0.8),
                                          oq=dict(rate=0.7, stall_chance=0.002, stall=(20, 300)),
                                          bp=dict(rate=0.8, stall_chance=0.002, stall=(20, 300)))
    for index in range(40):
        kind = rng.random()
        limit = rng.choice([LIMIT_MAX, 2000, 600])
        if kind < 0.2:
            job = slots.job(f"none_{index}", column.take(rng.randint(0, 5000)), zlib=False)
        else:
            stream = mixed(rng, column, rng.randint(0, 12), sizes=(0, 1200))
            data = stream.bytes()
            if kind > 0.85 and data:
                data = data[:rng.randrange(len(data))]
            job = slots.job(f"zlib_{index}", data, limit=limit)
            if 0.75 < kind < 0.8:
                job.kill_after = rng.randint(0, 300)
        job.offset = rng.randrange(BEAT_BYTES)
        job.gap = rng.choice([0, 0, 0, 1, 5])
        env.add(job)
    await finish(env, "back to back")
    failed = sum(1 for job in env.jobs if job.fault is not None)
    assert failed >= 4, f"only {failed} jobs with a framing error"


@cocotb.test()
async def test_kill_sweep(dut):
    """one job killed at every cycle of its life, with and without order-queue and bypass stalls"""
    rng = rng_for("sweep")
    column = Column(rng, 20000)
    stream = Stream(column).stored(300).compressed(200).stored(130).compressed(40).stored(0).stored(1).bytes()
    stalls = dict(oq=dict(rate=0.5, stall_chance=0.05, stall=(2, 12)), bp=dict(rate=0.5))
    for round_index, setting in enumerate((dict(), stalls)):
        env = ChkEnv(dut, rng.randrange(1 << 30), latency=30, engine_time=(2, 20), **setting)
        if round_index == 0:
            await env.reset()
        slots = Slots()
        for delay in range(0, 100 + 60 * round_index):
            victim = slots.job(f"victim_{delay}", stream, offset=delay % BEAT_BYTES, slot=0)
            victim.kill_after = delay
            env.add(victim)
            env.add(slots.job(f"next_{delay}", mixed(rng, column, 2).bytes(), offset=rng.randrange(BEAT_BYTES), slot=1))
        await finish(env, f"kill sweep round {round_index}")
        killed = sum(1 for job in env.jobs if job.killed)
        assert killed >= 80, f"only {killed} of the swept jobs were killed before their end"

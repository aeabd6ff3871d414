import json
import os
import random
import zlib
from collections import Counter, defaultdict

import cocotb
from orcmodel import Record, Status, chunks, deflate, rlev2
from orcmodel.desc import bytes_of

import orc_env as orc
from orc_env import CODEC_NONE, CODEC_ZLIB, WID_BITMAP, WID_OUTPUT
from orc_mem import BEAT_BYTES
from orc_stim import column_stream, mixed_stream, shaped_values, stored_chunks

TOP = 1 << 40
JOB_WATCHDOG = 80_000
CHUNK_LIMIT = 0x1_0000

HEADER_BYTES = {rlev2.RunType.SHORT_REPEAT: 1, rlev2.RunType.DIRECT: 2, rlev2.RunType.PATCHED_BASE: 4,
                rlev2.RunType.DELTA: 2}


# HOSTILE_SEED gives other seeds and memory timings for extra campaigns
async def hostile_env(dut, name):
    campaign = os.environ.get("HOSTILE_SEED")
    seed = zlib.crc32(name.encode()) if campaign is None else int(campaign) ^ zlib.crc32(name.encode())
    env = orc.OrcEnv(dut, name, seed=seed)
    await env.start()
    env.mem.set_latency(read=40, read_jitter=60, write=30, write_jitter=50)
    env.mem.read_interleave = env.rng.random() < 0.5
    stall = (0.1, 0.15)
    if campaign is not None:
        timing = random.Random(seed)
        env.mem.set_latency(read=timing.choice((4, 40, 150, 400)), read_jitter=timing.choice((0, 60, 300)),
                            write=timing.choice((4, 30, 300)), write_jitter=timing.choice((0, 50, 300)))
        stall = (timing.choice((0.0, 0.1, 0.3)), timing.choice((0.0, 0.15, 0.5)))
    env.mem.set_stall(ar=stall[0], r=stall[1], aw=stall[0], w=stall[1], b=stall[0])
    dut._log.info("seed %d, read latency %d + %d, write latency %d + %d, stalls %s", seed, env.mem.read_latency,
                  env.mem.read_jitter, env.mem.write_latency, env.mem.write_jitter, stall)
    WriteGuard(env)
    await env.enable()
    return env


class WriteGuard:
    # every output or bitmap byte must be the model's byte of the job whose window holds it, so a
    # failing job that writes into its neighbour's window is caught even if the neighbour overwrites it
    def __init__(self, env):
        self.env = env
        env.mem.write_observers.append(self.on_write)

    def on_write(self, burst, beats):
        if burst.ident not in (WID_OUTPUT, WID_BITMAP):
            return
        for address, data, strobe in beats:
            for lane in range(BEAT_BYTES):
                if strobe >> lane & 1:
                    self.check_byte(burst.ident, address + lane, data[lane])

    def check_byte(self, ident, byte, value):
        for job in self.env.live:
            window = job.windows.get(ident)
            if window is None or not window.holds(byte):
                continue
            result = job.expected.output if ident == WID_OUTPUT else (job.expected.bitmap or b"")
            offset = byte - window.address
            if ident == WID_BITMAP and job.expected.bitmap_mask(offset) != 0xFF:
                # a byte with rows the job never reached may change only in the bits of rows it did
                old = self.env.old_bytes(job, ident, byte, 1)[0]
                rule = orc.WindowByte(job.expected, ident, offset, old, exact=False)
                if not rule.accepts(value):
                    raise AssertionError(
                        f"write of {value:#04x} at {byte:#x} (AWID {ident}) into '{job.label}' (ring {job.index}) "
                        f"bitmap byte {offset}: model allows {rule}")
                return
            if offset >= len(result) or result[offset] != value:
                wanted = f"{result[offset]:#04x}" if offset < len(result) else "no write"
                raise AssertionError(
                    f"write of {value:#04x} at {byte:#x} (AWID {ident}) into '{job.label}' (ring {job.index}) "
                    f"byte {offset}: model has {wanted} ({len(result)} result bytes)")
            return


async def run_pairs(env, jobs, tally):
    await env.run(jobs, cycles=JOB_WATCHDOG, check=False)
    problems = []
    for job in jobs:
        try:
            outcome = env.check(job)
        except AssertionError as error:
            problems.append(str(error) + inflate_case(env, job))
            continue
        tally[job.kind][outcome.record.code_name if outcome.record.status == Status.ERROR else "done"] += 1
        if job.kind == "clean":
            assert outcome.record.status == Status.DONE, f"clean '{job.label}' did not finish"
    await env.finish()
    if problems:
        raise AssertionError("\n".join(problems))
    assert await env.read(orc.GLOBAL_ERR) == 0, "GLOBAL_ERR set without a record write error"


def inflate_case(env, job):
    # a mismatch where the model expects an engine fault, stated for the inflate designer
    engine = [outcome for outcome in job.expected.outcomes if outcome.unit == "hw_inf"]
    if not engine or job.record is None:
        return ""
    seen = Record.unpack(bytes_of(job.record))
    lines = [f"\n  inflate case: seed {env.seed}, job '{job.label}' (ring {job.index}), block reports "
             f"{seen.code_name} at stream byte {seen.stream_offset}"]
    lines += [f"  zlib's byte {outcome.record.stream_offset} for {outcome.record.code_name} "
              f"({outcome.record.stream_offset - seen.stream_offset:+d} from the block's), {outcome.rule}"
              for outcome in engine]
    return "\n".join(lines)


def log_tally(dut, tally):
    for kind in sorted(tally):
        dut._log.info("%s: %s", kind, ", ".join(f"{name} {count}" for name, count in sorted(tally[kind].items())))


def clean_job(env, label):
    rng = env.rng
    width = rng.choice((8, 16, 32, 64))
    signed = rng.random() < 0.5
    data, values = mixed_stream(rng, rng.choice((40, 300, 900)), width, signed)
    codec = CODEC_NONE
    chunk_limit = None
    if rng.random() < 0.6:
        codec = CODEC_ZLIB
        if env.inf_enable and rng.random() < 0.6:
            cut = rng.randrange(len(data) + 1)
            data = chunks.frame(data, [(cut, chunks.ZLIB), (len(data) - cut, chunks.STORED)])
        else:
            data, _ = stored_chunks(rng, data, largest=700)
        chunk_limit = CHUNK_LIMIT
    job = env.job(data, len(values), width=width, signed=signed, codec=codec, chunk_limit=chunk_limit,
                  label=f"clean beside {label}")
    job.kind = "clean"
    return job


def with_neighbours(env, bad_jobs):
    jobs = []
    for job in bad_jobs:
        jobs += [job, clean_job(env, job.label)]
    return jobs


# deflate fields
def deflate_fields(body):
    # bit spans of the fields of a good raw deflate body: (kind, first bit, end bit)
    reader = deflate.BitReader(body)
    fields = []
    final = 0
    while not final:
        start = reader.position
        final = reader.bits(1)
        kind = reader.bits(2)
        fields.append(("block header", start, reader.position))
        if kind == 0:
            reader.position = (reader.position + 7) & ~7
            start = reader.position
            length = reader.bits(16)
            reader.bits(16)
            fields.append(("stored length", start, reader.position))
            reader.position += 8 * length
            continue
        if kind == 1:
            literals, distances = deflate.FIXED_TABLES
        else:
            start = reader.position
            literal_count = reader.bits(5) + 257
            distance_count = reader.bits(5) + 1
            order_count = reader.bits(4) + 4
            fields.append(("table sizes", start, reader.position))
            start = reader.position
            order = [0] * 19
            for index in range(order_count):
                order[deflate.CL_ORDER[index]] = reader.bits(3)
            fields.append(("code-length code", start, reader.position))
            table = deflate.huffman(order)
            start = reader.position
            lengths = []
            while len(lengths) < literal_count + distance_count:
                symbol = reader.symbol(table)
                if symbol < 16:
                    lengths.append(symbol)
                elif symbol == 16:
                    lengths += [lengths[-1]] * (3 + reader.bits(2))
                elif symbol == 17:
                    lengths += [0] * (3 + reader.bits(3))
                else:
                    lengths += [0] * (11 + reader.bits(7))
            fields.append(("code lengths", start, reader.position))
            literals = deflate.huffman(lengths[:literal_count])
            distances = deflate.huffman(lengths[literal_count:])
        while True:
            start = reader.position
            symbol = reader.symbol(literals)
            if symbol == 256:
                fields.append(("end of block", start, reader.position))
                break
            if symbol < 256:
                fields.append(("literal", start, reader.position))
                continue
            reader.bits(deflate.LENGTH_EXTRA[symbol - 257])
            fields.append(("length", start, reader.position))
            start = reader.position
            reader.bits(deflate.DISTANCE_EXTRA[reader.symbol(distances)])
            fields.append(("distance", start, reader.position))
    return fields


def compress(rng, data):
    level = rng.choice((0, 1, 6, 9))
    strategy = rng.choice((zlib.Z_DEFAULT_STRATEGY, zlib.Z_DEFAULT_STRATEGY, zlib.Z_FIXED))
    engine = zlib.compressobj(level, zlib.DEFLATED, -15, 8, strategy)
    out = bytearray()
    position = 0
    # flushes put empty stored blocks and block boundaries inside the body
    for cut in sorted(rng.sample(range(len(data) + 1), rng.choice((0, 0, 1, 2)))):
        out += engine.compress(data[position:cut])
        out += engine.flush(rng.choice((zlib.Z_SYNC_FLUSH, zlib.Z_FULL_FLUSH)))
        position = cut
    out += engine.compress(data[position:]) + engine.flush()
    return bytes(out), f"level {level}{' fixed' if strategy == zlib.Z_FIXED else ''}"


# fields and how often each is picked
DEFLATE_TARGETS = {"block header": 2, "stored length": 2, "table sizes": 2, "code-length code": 2, "code lengths": 3,
                   "distance": 3, "length": 1, "end of block": 1, "literal": 1}


def damage_deflate(rng, body, fields):
    present = [kind for kind in DEFLATE_TARGETS if any(field[0] == kind for field in fields)]
    kind = rng.choices(present, [DEFLATE_TARGETS[kind] for kind in present])[0]
    _, first, end = rng.choice([field for field in fields if field[0] == kind])
    body = bytearray(body)
    action = rng.choice(("flip", "flip", "flip", "truncate", "insert"))
    if kind == "stored length" and rng.random() < 0.5:
        # LEN and NLEN changed together, so only the length disagrees with the body
        where = first // 8
        length = int.from_bytes(body[where:where + 2], "little")
        length = (length + rng.choice((-3, -1, 1, 2, 700))) & 0xFFFF
        body[where:where + 4] = length.to_bytes(2, "little") + (length ^ 0xFFFF).to_bytes(2, "little")
        return bytes(body), f"{kind} set to {length}"
    if action == "flip":
        bits = sorted({rng.randrange(first, end) for _ in range(rng.choice((1, 1, 2)))})
        for bit in bits:
            body[bit >> 3] ^= 1 << (bit & 7)
        return bytes(body), f"{kind} bits {bits} flipped"
    where = rng.randrange(first >> 3, ((end - 1) >> 3) + 1)
    if action == "truncate":
        return bytes(body[:where + rng.choice((0, 1))]), f"{kind} cut at byte {where}"
    body[where:where] = bytes([rng.randrange(256)])
    return bytes(body), f"{kind} byte inserted at {where}"


def split_stored(data, largest):
    sizes = [largest] * (len(data) // largest) + [len(data) % largest]
    return chunks.frame_stored(data, sizes)


def damaged_chunk(rng, data):
    body, how = compress(rng, data)
    damaged, what = damage_deflate(rng, body, deflate_fields(body))
    length = len(damaged) if rng.random() < 0.85 else len(body)
    return chunks.header(length, False) + damaged, f"{how} {what}"


def deflate_job(env, number):
    rng = env.rng
    signed = rng.random() < 0.5
    data, values = column_stream(rng, rng.choice((300, 1200, 3000)), signed)
    first, second = sorted(rng.sample(range(1, len(data)), 2))
    target, what = damaged_chunk(rng, data[first:second])
    limit = CHUNK_LIMIT
    shape = rng.random()
    if shape < 0.15:
        # inflated size at the chunk-size limit or one byte over it
        limit = max(1, second - first + rng.choice((-1, 0, 0, 1)))
        lead = split_stored(data[:first], limit)
        tail = split_stored(data[second:], limit)
    elif shape < 0.35:
        # a damaged chunk ahead of the first
        lead, more = damaged_chunk(rng, data[:first])
        tail = chunks.frame(data[second:], [(len(data) - second, chunks.STORED)])
        what += f", then {more}"
    else:
        lead = chunks.frame(data[:first], [(first, rng.choice((chunks.STORED, chunks.ZLIB)))])
        tail = chunks.frame(data[second:], [(len(data) - second, rng.choice((chunks.STORED, chunks.ZLIB)))])
    job = env.job(lead + target + tail, len(values), signed=signed, codec=CODEC_ZLIB, chunk_limit=limit,
                  label=f"deflate {number} {what} at chunk {len(lead)} limit {limit}")
    job.kind = "deflate"
    return job


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_hostile_deflate(dut):
    env = await hostile_env(dut, "test_hostile_deflate")
    assert env.inf_enable, "deflate faults need an INF_ENABLE = 1 build"
    tally = defaultdict(Counter)
    for _ in range(3):
        jobs = with_neighbours(env, [deflate_job(env, number) for number in range(16)])
        await run_pairs(env, jobs, tally)
    log_tally(dut, tally)


# chunk framing
def framed_stream(env, signed):
    rng = env.rng
    data, values = mixed_stream(rng, rng.choice((200, 600)), 64, signed)
    plan = []
    left = len(data)
    while left:
        take = min(left, rng.choice((0, 1, 40, 300, 900)))
        kind = chunks.ZLIB if env.inf_enable and take and rng.random() < 0.5 else chunks.STORED
        plan.append((take, kind))
        left -= take
    stream = chunks.frame(data, plan)
    return stream, values, chunks.walk(stream, chunks.CHUNK_LIMIT_MAX).chunks


def set_length(stream, chunk, length, original=None):
    stream = bytearray(stream)
    original = chunk.stored if original is None else original
    stream[chunk.header_offset:chunk.header_offset + 3] = chunks.header(length, original)
    return bytes(stream)


def chunk_job(env, number):
    rng = env.rng
    signed = rng.random() < 0.5
    stream, values, walked = framed_stream(env, signed)
    limit = max(chunk.length for chunk in walked) + rng.choice((0, 0, 1, 100))
    chunk = rng.choice(walked)
    left = len(stream) - chunk.body_offset
    stream_len = None
    kind = rng.choice(("past end", "past end", "over limit", "over limit", "cut header", "short length",
                       "flip original", "empty compressed", "largest length", "header byte"))
    if kind == "past end":
        length = left + rng.choice((1, 2, 64, 5000))
        limit = max(limit, length)
        stream = set_length(stream, chunk, length)
    elif kind == "over limit":
        stream = set_length(stream, chunk, limit + rng.choice((1, 2, 4096)))
    elif kind == "cut header":
        stream += chunks.header(rng.randrange(64), True)[:rng.choice((1, 2))]
    elif kind == "short length":
        stream_len = rng.randrange(chunk.header_offset, len(stream))
    elif kind == "flip original":
        stream = set_length(stream, chunk, chunk.length, not chunk.stored)
    elif kind == "empty compressed":
        stream = stream[:chunk.header_offset] + chunks.header(0, False) + stream[chunk.header_offset:]
    elif kind == "largest length":
        limit = 0x7F_FFFF
        stream = set_length(stream, chunk, limit)
    else:
        stream = bytearray(stream)
        stream[chunk.header_offset + rng.randrange(3)] ^= 1 << rng.randrange(8)
        stream = bytes(stream)
    job = env.job(stream, len(values), signed=signed, codec=CODEC_ZLIB, chunk_limit=limit, stream_len=stream_len,
                  label=f"chunk {number} {kind} at {chunk.header_offset} limit {limit}")
    job.kind = "chunk"
    return job


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_hostile_chunks(dut):
    env = await hostile_env(dut, "test_hostile_chunks")
    tally = defaultdict(Counter)
    for _ in range(3):
        jobs = with_neighbours(env, [chunk_job(env, number) for number in range(14)])
        await run_pairs(env, jobs, tally)
    log_tally(dut, tally)


# run headers
def varint_bytes(data, position):
    end = position
    while data[end] & 0x80:
        end += 1
    return end + 1 - position


def long_varint(rng, word):
    # ten bytes or more: with the tenth byte continued the varint is too long
    size = rng.choice((10, 10, 11, 14))
    groups = [(word >> 7 * index) & 0x7F for index in range(size)]
    if size == 10 and rng.random() < 0.5:
        groups[9] |= rng.randrange(0x80) & 0x7E
        return bytes([0x80 | group for group in groups[:9]] + [groups[9]])
    return bytes(0x80 | group for group in groups[:-1]) + bytes([0x80 | groups[-1]]) + b"\x01"


def patched_run(rng, kind):
    data = [rng.getrandbits(5) for _ in range(rng.choice((8, 40, 300)))]
    count = len(data)
    if kind == "filler end":
        entries = [rng.randrange(min(count, 255)) << 8 | rng.randrange(1, 256)] if rng.random() < 0.5 else []
        entries += [255 << 8] * rng.choice((1, 2))
        return rlev2.patched_base_run(5, rng.randrange(1 << 20), data, 8, 8, entries), count
    gap_width = rng.randrange(1, 9)
    if kind == "patch index":
        # a repeated index, or one at or past the run length
        first = rng.randrange(min(count, 1 << gap_width))
        second = 0 if rng.random() < 0.5 else min(count - first + rng.randrange(3), (1 << gap_width) - 1)
        entries = [first << 12 | rng.getrandbits(12), second << 12 | rng.getrandbits(12)]
        return rlev2.patched_base_run(5, 9, data, 12, gap_width, entries), count
    if kind == "patch width":
        entries = [rng.getrandbits(64) for _ in range(rng.randint(1, 3))]
        return rlev2.patched_base_run(5, 9, data, 64, gap_width, entries), count
    patch_width = rng.choice((40, 48, 56))
    gaps = [rng.randrange(1, max(2, min(count // 2, 1 << gap_width))) for _ in range(2)]
    entries = [gap << patch_width | rng.getrandbits(patch_width) for gap in gaps]
    return rlev2.patched_base_run(5, 9, data, patch_width, gap_width, entries), count


def runs_stream(rng, signed):
    encoder = rlev2.Encoder(signed)
    encoder.auto(shaped_values(rng, rng.choice((20, 200)), 64, signed))
    encoder.short_repeat(rng.randrange(-50, 50) if signed else rng.randrange(100), rng.randint(3, 10))
    encoder.delta([rng.randrange(1 << 40) + 17 * index for index in range(rng.randint(3, 60))])
    encoder.direct([rng.getrandbits(20) for _ in range(rng.randint(1, 80))])
    values = [rng.getrandbits(4) for _ in range(rng.randint(30, 200))]
    values[rng.randrange(len(values))] = 1 << 33
    encoder.patched_base(values)
    encoder.delta([rng.randrange(1 << 30)] * rng.randint(11, 40))
    return encoder


def runs_job(env, number):
    rng = env.rng
    signed = rng.random() < 0.5
    encoder = runs_stream(rng, signed)
    data = bytearray(encoder.data)
    count = len(encoder.values)
    kind = rng.choice(("header bits", "header bits", "long varint", "long varint", "filler end", "patch width",
                       "wide entry", "patch index", "cut run", "cut run", "count", "count", "garbage", "byte slip"))
    run = rng.choice(encoder.runs)
    where = run.offset
    if kind == "header bits":
        for _ in range(rng.choice((1, 2))):
            data[where + rng.randrange(HEADER_BYTES[run.kind])] ^= 1 << rng.randrange(8)
    elif kind == "long varint":
        run = rng.choice([item for item in encoder.runs if item.kind == rlev2.RunType.DELTA])
        where = run.offset + 2
        if rng.random() < 0.5:
            where += varint_bytes(data, where)
        size = varint_bytes(data, where)
        data[where:where + size] = long_varint(rng, rng.getrandbits(64))
    elif kind in ("filler end", "patch width", "wide entry", "patch index"):
        inserted, values = patched_run(rng, kind)
        data[where:where] = inserted
        count += values
        if rng.random() < 0.3:
            data = data[:where + len(inserted) - rng.randrange(1, 3)]
    elif kind == "cut run":
        data = data[:rng.randrange(run.offset, run.end)]
    elif kind == "count":
        count = rng.choice((0, 1, max(0, count - rng.randint(1, 30)), count + rng.randint(1, 30), 1 << 31))
    elif kind == "garbage":
        first = rng.randrange(where, run.end)
        for offset in range(first, min(len(data), first + rng.randint(1, 12))):
            data[offset] = rng.randrange(256)
    else:
        position = rng.randrange(where, run.end)
        if rng.random() < 0.5:
            del data[position]
        else:
            data[position:position] = bytes([rng.randrange(256)])
    data = bytes(data)
    width = 64 if rng.random() < 0.85 else 32
    codec = CODEC_NONE
    chunk_limit = None
    if rng.random() < 0.5:
        codec = CODEC_ZLIB
        chunk_limit = CHUNK_LIMIT
        if env.inf_enable and rng.random() < 0.5:
            cut = rng.randrange(len(data) + 1)
            data = chunks.frame(data, [(cut, rng.choice((chunks.ZLIB, chunks.STORED))),
                                       (len(data) - cut, chunks.ZLIB)])
        else:
            data, _ = stored_chunks(rng, data, largest=300)
    capacity = min(count, 5000) * width // 8
    job = env.job(data, count, width=width, signed=signed, codec=codec, chunk_limit=chunk_limit, capacity=capacity,
                  label=f"runs {number} {kind} in {run.kind.name.lower()} at {where}"
                        f"{' zlib' if codec else ''} w{width}{'s' if signed else 'u'}")
    job.kind = "runs"
    return job


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_hostile_runs(dut):
    env = await hostile_env(dut, "test_hostile_runs")
    tally = defaultdict(Counter)
    for _ in range(3):
        jobs = with_neighbours(env, [runs_job(env, number) for number in range(16)])
        await run_pairs(env, jobs, tally)
    log_tally(dut, tally)


# windows at the end of the address space
def top_jobs(env, round_number):
    # one window kind sits at the top in each round, because a stream, an output window and a
    # record that all end at 2^40 would overlap
    rng = env.rng
    jobs = []

    def add(label, data, count, **fields):
        fields.setdefault("width", 32)
        job = env.job(data, count, label=f"top {round_number} {label}", **fields)
        job.kind = "top"
        jobs.append(job)

    # counts of whole beats at 32-bit output, so an exact output window can end at 2^40
    data, values = mixed_stream(rng, rng.choice((48, 400)), 32)
    count = len(values)
    size = 4 * count
    cut = data[:rng.randrange(1, len(data))]
    shape, variant = round_number % 3, round_number // 3 % 3
    if shape == 0 and variant == 0:
        add("stream ends at 2^40", data, count, stream_addr=TOP - len(data))
    elif shape == 0 and variant == 1:
        stream = cut + rng.randbytes(rng.choice((0, 0, 1, 30)))
        add("cut stream ends at 2^40", stream, count, stream_addr=TOP - len(stream))
    elif shape == 0:
        framed, _ = stored_chunks(rng, data, largest=200)
        add("chunk body past 2^40", framed[:-1], count, codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT,
            stream_addr=TOP - len(framed) + 1)
    elif shape == 1 and variant == 0:
        add("output ends at 2^40", data, count, out_addr=TOP - size, capacity=size)
    elif shape == 1 and variant == 1:
        room = 64 * (size // 128 + 1)
        add("output over capacity at 2^40", data, count, out_addr=TOP - room, capacity=room - rng.choice((0, 1, 3)))
    elif shape == 1:
        add("count over with the output at 2^40", data, count - 1, out_addr=TOP - size, capacity=size)
        add("output address low bits set", data, count, out_addr=TOP - 4 * size + 63, capacity=size)
    elif variant == 0:
        add("record at 2^40 - 64", data, count, record_addr=TOP - 64)
    elif variant == 1:
        add("count short with the record at 2^40 - 64", data, count + 3, record_addr=TOP - 64)
    else:
        add("rejected with the record at 2^40 - 64", b"", count, stream_addr=TOP - 8, stream_len=9,
            record_addr=TOP - 64)
    if shape != 0:
        add("cut stream", cut, count)

    # rejected descriptors write their record only; their streams are not placed, so that the
    # bytes at the top of the space stay those of the jobs above
    def reject(label, **fields):
        fields.setdefault("stream_len", 64)
        fields.setdefault("stream_addr", TOP - fields["stream_len"])
        add(label, b"", 4096, **fields)

    reject("stream one past 2^40", stream_addr=TOP - 1, stream_len=2)
    reject("stream length carry", stream_addr=TOP - rng.choice((1, 64, 4096)), stream_len=0xFFFF_FFFF)
    reject("output capacity carry", out_addr=TOP - 64, capacity=0xFFFF_FFFF - rng.randrange(64))
    reject("output one past 2^40", out_addr=TOP - 128, capacity=129)
    if env.flt_enable and orc.FILTER_BUILT:
        # a bitmap of 4096 rows is 512 bytes
        reject("bitmap-in past 2^40", mode=rng.choice((2, 3)), bmi_addr=TOP - 64 * rng.randint(1, 7),
               bmo_addr=TOP - 8192)
        reject("bitmap-out past 2^40", mode=rng.choice((1, 3)), bmo_enable=True,
               bmo_addr=TOP - 64 * rng.randint(1, 7), bmi_addr=TOP - 8192)
    return jobs


def bitmap_jobs(env, round_number):
    # 505 to 509 rows fill a 64-byte bitmap, so a bitmap window at 2^40 - 64 ends at 2^40
    rng = env.rng
    jobs = []
    rows = rng.randint(505, 509)
    data, values = mixed_stream(rng, rows, 32)
    low, high = sorted(rng.sample(values, 2))
    fields = dict(width=32, bound_a=low, bound_b=high, op_a=rng.choice((2, 3, 5)), op_b=rng.choice((0, 1, 5)))

    def add(label, stream, count, **extra):
        job = env.job(stream, count, label=f"top bitmap {round_number} {label}", **fields, **extra)
        job.kind = "top"
        jobs.append(job)

    if round_number == 0:
        # the second job refines the bitmap that the first writes
        add("bitmap-out ends at 2^40", data, rows, mode=1, bmo_enable=True, bmo_addr=TOP - 64)
        add("bitmap-in at 2^40, bitmap-out below", data, rows, mode=3, bmi_addr=TOP - 64, bmo_addr=TOP - 128)
    elif round_number == 1:
        add("bitmap-in ends at 2^40", data, rows, mode=2, bmi_addr=TOP - 64, bitmap_in=rng.randbytes(64))
        add("count short, bitmap-in at 2^40", data, rows + 3, mode=3, bmi_addr=TOP - 64, bmo_addr=TOP - 192)
    else:
        add("cut stream, bitmap-out at 2^40", data[:rng.randrange(len(data))], rows, mode=1, bmo_enable=True,
            bmo_addr=TOP - 64)
        add("count over, bitmap-out below", data, rows - rng.randint(1, 200), mode=3, bmi_addr=TOP - 8192,
            bmo_addr=TOP - 128)
    return jobs


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_hostile_windows(dut):
    env = await hostile_env(dut, "test_hostile_windows")
    tally = defaultdict(Counter)
    # a round is made only when the one before has finished, because rounds share the top addresses
    rounds = [(top_jobs, number) for number in range(9)]
    if env.flt_enable and orc.FILTER_BUILT:
        rounds += [(bitmap_jobs, number) for number in range(3)]
    for maker, number in rounds:
        jobs = []
        for job in maker(env, number):
            jobs += [job, clean_job(env, job.label)]
        await run_pairs(env, jobs, tally)
    log_tally(dut, tally)


# stored cases
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_hostile_cases(dut):
    env = await hostile_env(dut, "test_hostile_cases")
    names = sorted(name for name in os.listdir(CASES) if name.endswith(".json"))
    assert names, f"no case files in {CASES}"
    tally = defaultdict(Counter)
    for name in names:
        with open(os.path.join(CASES, name)) as handle:
            case = json.load(handle)
        jobs = []
        for item in case["jobs"]:
            fields = {key: value for key, value in item.items() if key not in ("label", "stream")}
            fields["width"] = fields.get("width", 64)
            job = env.job(bytes.fromhex(item["stream"]), label=f"{name}: {item['label']}", **fields)
            job.kind = name
            jobs.append(job)
        await run_pairs(env, with_neighbours(env, jobs), tally)
    log_tally(dut, tally)

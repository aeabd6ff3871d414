import zlib
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles
from orcmodel import Err, Mode, Op, chunks, deflate, rlev2
from orcmodel import model as orcmodel

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_OUTPUT
from orc_mem import BEAT_BYTES, PAGE_BYTES
from orc_stim import (DISTANCE_BASE, DISTANCE_EXTRA, LENGTH_BASE, LENGTH_EXTRA, balanced_lengths, bounds,
                      dynamic_deflate, fixed_deflate, length_runs, mixed_stream, stored_split)

MASK64 = (1 << 64) - 1
SIGN64 = 1 << 63
WIDTHS = (8, 16, 32, 64)


def codes_of(job):
    return set().union(*(outcome.codes for outcome in job.expected.outcomes))


def expect(job, code=Err.NONE):
    assert code in codes_of(job), \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


def narrowest(values, signed):
    for width in WIDTHS:
        low, high = bounds(width, signed)
        if all(low <= value <= high for value in values):
            return width
    return 64


def model_expected(env, job, **changes):
    return orcmodel.run_job(replace(job.descriptor, **changes), env.mem.memory.read,
                            inf_enable=bool(env.inf_enable), flt_enable=bool(env.flt_enable),
                            filter_built=job.filter_built, pb_built=orc.PB_BUILT)


# short repeats
def repeat_cases():
    cases = []
    for signed in (False, True):
        runs = []
        for size in range(1, 9):
            top = 8 * size
            if signed:
                # zigzag codes at the top and bottom of each byte count
                codes = [(1 << top) - 1, (1 << top) - 2, 1 << (top - 8) if size > 1 else 1, 0]
                values = [rlev2.to_signed(rlev2.unzigzag(code) & MASK64) for code in codes]
            else:
                values = [(1 << top) - 1, 1 << (top - 8) if size > 1 else 1, 0]
            for value in values:
                for count in (3, 10):
                    runs.append((value, count, size))
                    runs.append((value & 0x7F if not signed else (value % 50) - 25, count, 8))
        for width in WIDTHS:
            encoder = rlev2.Encoder(signed)
            for value, count, size in runs:
                low, high = bounds(width, signed)
                if low <= value <= high:
                    encoder.short_repeat(value, count, size=size)
            cases.append((f"repeats {'signed' if signed else 'unsigned'} w{width}", bytes(encoder.data),
                          len(encoder.values), dict(width=width, signed=signed)))
    return cases


# direct and delta runs of 1 to 512 values
def delta_words(rng, count, width, delta_base):
    packed = [rng.getrandbits(width) for _ in range(max(0, count - 2))]
    if packed:
        packed[rng.randrange(len(packed))] = (1 << width) - 1
    words = [rng.getrandbits(64)]
    if count > 1:
        words.append((words[0] + delta_base) & MASK64)
    for step in packed:
        words.append((words[-1] + (step if delta_base >= 0 else -step)) & MASK64)
    return words


def delta_count_header(code, count, base, delta_base):
    # hand-made so that a run of one or two values can carry any width code and delta base
    header = (3 << 14 | code << 9 | (count - 1)).to_bytes(2, "big")
    return header + rlev2.varint(base) + rlev2.varint(rlev2.zigzag(delta_base))


def run_length_cases(rng):
    cases = []

    # direct: one value at every width code, 512 values at the aligned widths
    for signed in (False, True):
        encoder = rlev2.Encoder(signed)
        for width in rlev2.WIDTHS:
            top = (1 << width) - 1
            encoder.direct([rlev2.unzigzag(top) if signed else top], width=width)
        cases.append((f"direct x1 every width {'signed' if signed else 'unsigned'}", bytes(encoder.data),
                      len(encoder.values), dict(signed=signed)))
        for width in (1, 2, 4, 24, 64):
            encoder = rlev2.Encoder(signed)
            codes = [rng.getrandbits(width) for _ in range(512)]
            codes[0] = (1 << width) - 1
            codes[511] = 0
            values = [rlev2.unzigzag(code) if signed else code for code in codes]
            encoder.direct(values, width=width)
            cases.append((f"direct x512 width {width} {'signed' if signed else 'unsigned'}", bytes(encoder.data),
                          512, dict(signed=signed)))

    # delta at every width code, the largest and smallest delta bases
    bases = (0, 1, -1, SIGN64 - 1, -SIGN64, 12345, -987654321)
    for count in (3, 4, 512):
        encoder = rlev2.Encoder(False)
        for number, width in enumerate(rlev2.WIDTHS[1:]):
            delta_base = bases[number % len(bases)]
            encoder.delta(delta_words(rng, count, width, delta_base), width=width)
        cases.append((f"delta x{count} every width", bytes(encoder.data), len(encoder.values), {}))
    encoder = rlev2.Encoder(True)
    for number, width in enumerate(rlev2.WIDTHS[1:]):
        words = delta_words(rng, 40, width, bases[(number + 3) % len(bases)])
        encoder.delta([rlev2.to_signed(word) for word in words], width=width)
    cases.append(("delta x40 every width signed", bytes(encoder.data), len(encoder.values), dict(signed=True)))

    # fixed delta at the signed extremes of the step
    for signed in (False, True):
        encoder = rlev2.Encoder(signed)
        for delta_base in bases:
            for count in (2, 3, 512):
                start = rng.getrandbits(64)
                words = [(start + delta_base * index) & MASK64 for index in range(count)]
                encoder.delta([rlev2.to_signed(word) if signed else word for word in words], width=0)
        cases.append((f"fixed delta extremes {'signed' if signed else 'unsigned'}", bytes(encoder.data),
                      len(encoder.values), dict(signed=signed)))

    # one and two values with a width code and a ten-byte delta base
    stream = b""
    count = 0
    for code in (0, 1, 17, 31):
        for values in (1, 2):
            for delta_base in (-SIGN64, SIGN64 - 1, -1):
                stream += delta_count_header(code, values, rng.getrandbits(64), delta_base)
                count += values
    cases.append(("delta of one and two values", stream, count, {}))
    return cases


# patched base at its widest
def patched_cases(rng):
    cases = []

    def add(label, width, base, data, patch_width, gap_width, entries, signed=False, base_bytes=None):
        run = rlev2.patched_base_run(width, base, data, patch_width, gap_width, entries, base_bytes=base_bytes)
        cases.append((label, run, len(data), dict(signed=signed)))

    # patches that reach or pass bit 63
    for width, patch_width in ((64, 8), (48, 24), (40, 24), (56, 8), (32, 32), (24, 40)):
        data = [rng.getrandbits(width) for _ in range(100)]
        entries = [(index and 9) << patch_width | rng.getrandbits(patch_width) | 1 << (patch_width - 1)
                   for index in range(11)]
        add(f"data {width} patch {patch_width}", width, rng.getrandbits(20), data, patch_width, 4, entries)

    # sign-magnitude bases of eight bytes
    for base in (SIGN64 - 1, -(SIGN64 - 1), -1, 0):
        data = [rng.getrandbits(8) for _ in range(64)]
        entries = [3 << 12 | 0xFFF, 60 << 12 | 0x800]
        add(f"base {base}", 8, base, data, 12, 6, entries, signed=True, base_bytes=8)
        add(f"base {base} unsigned", 8, base, data, 12, 6, entries, base_bytes=8)

    # count 1 patched at index 0, and 64-bit entries out to index 511
    add("count 1 patched at 0", 4, 5, [3], 56, 8, [0 << 56 | (1 << 56) - 1])
    add("patch and gap widths of 1", 3, 9, [rng.getrandbits(3) for _ in range(40)], 1, 1,
        [1] + [1 << 1 | 1] * 20 + [1 << 1] * 10)
    add("patches of zero", 6, 100, [rng.getrandbits(6) for _ in range(50)], 4, 3, [0, 5 << 4, 3 << 4 | 9, 7 << 4])
    data = [rng.getrandbits(8) for _ in range(512)]
    entries = [255 << 56, 255 << 56, 1 << 56 | (1 << 56) - 1]
    add("64-bit entries to index 511", 8, 0, data, 56, 8, entries)
    entries = [(index and 16) << 56 | rng.getrandbits(56) for index in range(31)]
    add("31 entries of 64 bits", 8, -77, data, 56, 8, entries, signed=True)

    # the longest run of all: 512 values of 64 bits, an eight-byte base and 31 entries of 64 bits
    data = [rng.getrandbits(64) for _ in range(512)]
    entries = [(index and 17) << 56 | rng.getrandbits(56) for index in range(31)]
    run = rlev2.patched_base_run(64, -(SIGN64 - 1), data, 56, 8, entries, base_bytes=8)
    assert len(run) == 4 + 8 + 512 * 8 + 31 * 8
    cases.append(("longest patched run, three times", run * 3, 3 * 512, {}))
    return cases


# counts that end inside a run
def cut_stream(rng):
    encoder = rlev2.Encoder(False)
    encoder.short_repeat(7, 10)
    encoder.direct([rng.getrandbits(12) for _ in range(40)])
    encoder.delta([100 + 3 * index for index in range(30)], width=0)
    encoder.delta([5000 - index * index for index in range(25)])
    values = [rng.getrandbits(6) for _ in range(60)]
    values[13] = 1 << 30
    encoder.patched_base(values, width=6)
    encoder.short_repeat(300, 4)
    return encoder


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_repeats(dut):
    env = await orc.make_env(dut, "test_edge_repeats")
    jobs = [env.job(stream, count, label=label, **fields) for label, stream, count, fields in repeat_cases()]
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_run_lengths(dut):
    env = await orc.make_env(dut, "test_edge_run_lengths")
    jobs = [env.job(stream, count, label=label, **fields)
            for label, stream, count, fields in run_length_cases(env.rng)]
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_patched(dut):
    env = await orc.make_env(dut, "test_edge_patched")
    jobs = [env.job(stream, count, label=label, **fields)
            for label, stream, count, fields in patched_cases(env.rng)]
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_count_cut(dut):
    env = await orc.make_env(dut, "test_edge_count_cut")
    encoder = cut_stream(env.rng)
    stream = bytes(encoder.data)
    total = len(encoder.values)
    jobs = []
    for run in encoder.runs:
        for count in sorted({run.first + 1, run.first + run.count // 2, run.first + run.count - 1,
                             run.first + run.count}):
            jobs.append(env.job(stream, count, width=32, label=f"{run.kind.name} run, count {count} of {total}"))

    # the value at the count is not width-checked, the one before it is
    wide = rlev2.Encoder(True)
    wide.direct([1, -2, 3])
    wide.direct([4, 1 << 20, 5])
    late = rlev2.Encoder(True)
    late.direct([1, -2, 3])
    late.delta([124, 125, 126, 127, 128])
    checks = ((wide, 4, 8, Err.DEC_COUNT_OVER), (wide, 5, 8, Err.DEC_WIDTH), (wide, 5, 16, Err.DEC_WIDTH),
              (wide, 6, 16, Err.DEC_WIDTH), (wide, 5, 32, Err.DEC_COUNT_OVER), (wide, 6, 32, Err.NONE),
              (late, 7, 8, Err.DEC_COUNT_OVER), (late, 8, 8, Err.DEC_WIDTH), (late, 8, 16, Err.NONE))
    width_jobs = []
    for source, count, width, code in checks:
        label = f"{len(source.values)} values, first too wide at {4 if source is wide else 7}, count {count} w{width}"
        width_jobs.append((env.job(bytes(source.data), count, width=width, signed=True, label=label), code))
    await env.run(jobs + [job for job, _ in width_jobs])
    for job in jobs:
        expect(job, Err.NONE if job.descriptor.count == total else Err.DEC_COUNT_OVER)
    for job, code in width_jobs:
        expect(job, code)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_predicate(dut):
    env = await orc.make_env(dut, "test_edge_predicate")
    assert env.flt_enable and orc.FILTER_BUILT, "the predicate tests need a build with the filter"
    rng = env.rng
    jobs = []
    for signed in (False, True):
        kind = "signed" if signed else "unsigned"
        for width in WIDTHS:
            low, high = bounds(width, signed)
            values = [low, high, 0, 5, 1, high - 1, low + 1] + [rng.randint(low, high) for _ in range(30)]
            encoder = rlev2.Encoder(signed)
            encoder.direct(values)
            encoder.short_repeat(5, 7)
            stream = bytes(encoder.data)
            count = len(encoder.values)

            # bounds whose low bits name a value in the stream but whose upper bits do not
            far = [(1 << width) | 5, (1 << 40) + 5, high + 1, (1 << width) - 1, SIGN64 | 5]
            if signed:
                far += [low - 1, -(1 << width) + 5, (1 << width) - 1]
            for bound in far:
                for op in Op:
                    jobs.append(env.job(stream, count, width=width, signed=signed, mode=Mode.PRED, op_a=op,
                                        bound_a=bound, op_b=Op.NE, bound_b=high + 7,
                                        label=f"w{width} {kind} {op.name} {bound:#x}"))

            # equal bounds, and bounds that cross
            for bound_a, bound_b in ((5, 5), (high, high), (low, low), (6, 4), (high, low)):
                for op_a, op_b in ((Op.GE, Op.LE), (Op.GT, Op.LT), (Op.LE, Op.GE), (Op.EQ, Op.EQ)):
                    jobs.append(env.job(stream, count, width=width, signed=signed, mode=Mode.PRED, op_a=op_a,
                                        bound_a=bound_a, op_b=op_b, bound_b=bound_b, bmo_enable=True,
                                        label=f"w{width} {kind} {op_a.name} {bound_a} {op_b.name} {bound_b}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_bitmap_capacity(dut):
    env = await orc.make_env(dut, "test_edge_bitmap_capacity")
    assert env.flt_enable and orc.FILTER_BUILT, "the bitmap tests need a build with the filter"
    rng = env.rng
    jobs = []

    # every bit set and none, counts around a byte, unused bits of the last byte set
    for count in range(17, 25):
        data, values = mixed_stream(rng, count, 16)
        for fill in (0x00, 0xFF):
            length = (count + 7) // 8
            for mode in (Mode.BITMAP, Mode.PRED_BITMAP):
                bitmap_out = env.allocate(128, align=64)
                env.mem.memory.write(bitmap_out, bytes([0xFF ^ fill]) * 128)
                jobs.append(env.job(data, count, width=16, mode=mode, bitmap_in=bytes([fill]) * length,
                                    bmo_addr=bitmap_out, op_a=Op.GE, bound_a=0, op_b=Op.LE, bound_b=MASK64,
                                    label=f"{mode.name} all {fill:#04x} x{count}"))
            bitmap_out = env.allocate(128, align=64)
            env.mem.memory.write(bitmap_out, bytes([0xFF ^ fill]) * 128)
            jobs.append(env.job(data, count, width=16, mode=Mode.PRED, bmo_enable=True, bmo_addr=bitmap_out,
                                op_a=Op.LT if fill else Op.GT, bound_a=MASK64 if fill else MASK64,
                                label=f"PRED {'all' if fill else 'none'} x{count}"))

    # capacity equal to the selected bytes and one byte short
    for width in WIDTHS:
        for mode in (Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP):
            data, values = mixed_stream(rng, 300, width)
            ordered = sorted(values)
            fields = dict(width=width, mode=mode, op_a=Op.GE, bound_a=ordered[100], op_b=Op.LE,
                          bound_b=ordered[250], bmo_enable=True)
            bitmap_in = rng.randbytes(38) if mode != Mode.PRED else None
            probe = env.job(data, 300, bitmap_in=bitmap_in, capacity=300 * width // 8, **fields)
            exact = model_expected(env, probe).rows * width // 8
            for capacity, note in ((exact, "exact"), (exact - 1, "one byte short")):
                if capacity < 0:
                    continue
                jobs.append(env.job(data, 300, bitmap_in=bitmap_in, capacity=capacity, **fields,
                                    label=f"{mode.name} w{width} capacity {note} ({capacity})"))

    # bitmap and output windows across a 4 KiB page boundary
    for count in (1000, 1001, 8 * 64 + 3):
        data, values = mixed_stream(rng, count, 64)
        length = (count + 7) // 8
        bitmap_in = env.allocate(2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - 64
        bitmap_out = env.allocate(2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - 64
        output = env.allocate(count * 8 + 2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - 128
        jobs.append(env.job(data, count, mode=Mode.PRED_BITMAP, bitmap_in=rng.randbytes(length), bmi_addr=bitmap_in,
                            bmo_addr=bitmap_out, out_addr=output, op_a=Op.NE, bound_a=values[5],
                            op_b=Op.NE, bound_b=values[6], label=f"bitmaps across a page x{count}"))

    # nothing selected into a capacity of 0
    data, values = mixed_stream(rng, 500, 32)
    jobs.append(env.job(data, 500, width=32, capacity=0, mode=Mode.PRED, op_a=Op.LT, bound_a=0,
                        bmo_enable=True, label="nothing selected, capacity 0"))
    jobs.append(env.job(data, 500, width=32, capacity=0, mode=Mode.BITMAP, bitmap_in=bytes(63),
                        label="empty bitmap, capacity 0"))
    jobs.append(env.job(b"", 0, width=32, capacity=0, mode=Mode.PRED, op_a=Op.GE, bmo_enable=True,
                        label="predicate count 0 with bitmap-out"))
    for job in jobs:
        await env.submit(job)
        if "short" in job.label and job.expected.bitmap is not None:
            # overflow stops the output only, so the model decides every row of the bitmap
            assert job.expected.bitmap_rows == job.fields["count"], f"'{job.label}' leaves rows undecided"
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        expect(job, Err.OUT_OVERFLOW if "short" in job.label else Err.NONE)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_stream_ends(dut):
    env = await orc.make_env(dut, "test_edge_stream_ends")
    rng = env.rng
    jobs = []
    data, values = mixed_stream(rng, 900, 32)
    count = len(values)
    size = len(data)

    # codec none ending on a beat, starting on a page's last byte and ending one byte into a page
    pages = -(-size // PAGE_BYTES) + 1
    for label, offset in (("ends on a beat", BEAT_BYTES + (-size % BEAT_BYTES)),
                          ("starts at a page end", PAGE_BYTES - 1),
                          ("ends one byte into a page", pages * PAGE_BYTES + 1 - size)):
        page = env.allocate((pages + 1) * PAGE_BYTES, align=PAGE_BYTES)
        jobs.append(env.job(data, count, width=32, stream_addr=page + offset, label=label))

    # zlib framing that ends on a page, and chunks of one byte
    framed = stored_split(data, list(range(1, 200)))
    pages = -(-len(framed) // PAGE_BYTES)
    page = env.allocate(pages * PAGE_BYTES, align=PAGE_BYTES)
    jobs.append(env.job(framed, count, width=32, codec=CODEC_ZLIB, chunk_limit=size,
                        stream_addr=page + pages * PAGE_BYTES - len(framed), label="one-byte chunks to a page end"))
    ones = chunks.frame_stored(data[:300], [1] * 300) + chunks.frame_stored(data[300:], [size - 300])
    jobs.append(env.job(ones, count, width=32, codec=CODEC_ZLIB, chunk_limit=size - 300,
                        label="300 one-byte chunks"))

    # stored and compressed chunks at the chunk-size limit; as in the orc writer a chunk that does not
    # shrink is stored
    limit = 1000
    pieces = [data[start:start + limit] for start in range(0, size, limit)]
    assert len(pieces[0]) == limit
    for level in (1, 6, 9):
        plan = []
        for number, piece in enumerate(pieces):
            shrinks = len(chunks.deflate(piece, level)) < len(piece)
            plan.append((len(piece), chunks.ZLIB if shrinks and number % 3 != 1 else chunks.STORED, level))
        stream = chunks.frame(data, plan)
        for over in (0, -1):
            jobs.append(env.job(stream, count, width=32, codec=CODEC_ZLIB, chunk_limit=limit + over,
                                label=f"chunks of {limit} at level {level}, limit {limit + over}"))

    # a stored Deflate block of exactly the limit, and chunks that inflate to nothing
    body = chunks.deflate(data[:limit - 5], 0)
    assert len(body) == limit, f"stored block body of {len(body)} bytes"
    rest = data[limit - 5:]
    stream = (chunks.header(len(body), False) + body + chunks.header(0, True)
              + chunks.frame(rest, [(len(rest[start:start + limit]), chunks.STORED)
                                    for start in range(0, len(rest), limit)]))
    jobs.append(env.job(stream, count, width=32, codec=CODEC_ZLIB, chunk_limit=limit,
                        label="compressed body at the limit"))
    empty = chunks.deflate(b"")
    stream = (chunks.header(len(empty), False) + empty + chunks.frame(data, [(size, chunks.ZLIB)])
              + chunks.header(len(empty), False) + empty)
    jobs.append(env.job(stream, count, width=32, codec=CODEC_ZLIB, chunk_limit=size + 64,
                        label="chunks that inflate to nothing"))
    await env.run(jobs)
    for job in jobs:
        if "limit 999" in job.label:
            assert codes_of(job) & {Err.CHUNK_OVER_LIMIT, Err.INF_OVER_LIMIT}, \
                f"model gives {job.expected.outcomes} for '{job.label}'"
        else:
            expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_chunk_offsets(dut):
    env = await orc.make_env(dut, "test_edge_chunk_offsets")
    jobs = []
    lead = rlev2.Encoder(False)
    lead.direct([1, 2, 3, 4, 5])
    lead.short_repeat(9, 3)
    start = len(lead.data)
    lead_count = len(lead.values)

    # a run at fault with its header at a chunk's last byte or behind an empty chunk
    faults = []
    wide = rlev2.Encoder(False)
    wide.direct([1, 2, 300, 4, 5, 6, 7, 8])
    faults.append(("too wide", bytes(wide.data), lead_count + 8, Err.DEC_WIDTH))
    faults.append(("count over", bytes(wide.data), lead_count + 1, Err.DEC_COUNT_OVER))
    faults.append(("cut", bytes(wide.data)[:-2], lead_count + 8, Err.HDR_TRUNCATED))
    varint = bytes([0xC0, 0x04]) + bytes([0x80] * 10) + bytes([0x01, 0x02, 0x00])
    faults.append(("varint", varint, lead_count + 5, Err.HDR_VARINT))
    for name, tail, count, code in faults:
        data = bytes(lead.data) + tail
        for cuts, where in (([start + 1], "header at a chunk end"), ([start, start], "behind an empty chunk"),
                            ([start, start, start + 1], "header byte alone behind an empty chunk"),
                            ([start - 1, start + 3], "header inside a chunk")):
            sizes = []
            previous = 0
            for cut in cuts + [len(data)]:
                sizes.append(cut - previous)
                previous = cut
            stream = chunks.frame_stored(data, sizes)
            jobs.append((env.job(stream, count, width=8, codec=CODEC_ZLIB, label=f"{name}, {where}"), code))

    # a short stream with empty chunks after the data
    data = bytes(lead.data)
    stream = chunks.frame_stored(data, [len(data) - 2, 2, 0, 0])
    jobs.append((env.job(stream, lead_count + 1, width=8, codec=CODEC_ZLIB, label="short with empty chunks"),
                 Err.DEC_COUNT_SHORT))
    await env.run([job for job, _ in jobs])
    for job, code in jobs:
        expect(job, code)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_abort_phases(dut):
    env = await orc.make_env(dut, "test_edge_abort_phases", irq=orc.IRQ_JOB_ERROR)

    # draining: every output beat sent, no B response yet
    env.mem.set_latency(read=20, write=3000)
    data, values = mixed_stream(env.rng, 100, 64)
    draining = env.job(data, len(values), label="abort while draining")
    await env.submit(draining)
    beats = -(-len(draining.expected.output) // BEAT_BYTES)

    async def output_sent():
        while env.write_beats[WID_OUTPUT] < beats:
            await ClockCycles(dut.clk, 5)
    await env.watch(output_sent(), 3000, "output of the draining job")
    await ClockCycles(dut.clk, 100)
    assert env.mem.stats["b"] == 0, "a B response came back before the abort"
    await env.write_ok(orc.ABORT, draining.index)
    info = await env.read(orc.ABORT_INFO)
    assert info == 1 | draining.index << 4, f"ABORT_INFO {info:#x} after the abort of a draining job"
    await env.wait_job(draining)
    env.check(draining)
    await env.write_ok(orc.ABORT_INFO, 1)
    await env.write_ok(orc.IRQ_STATUS, 0x3F)

    # mid-output, then a second abort of the same job
    env.mem.set_latency(read=20, write=200)
    data, values = mixed_stream(env.rng, 6000, 64)
    victim = env.job(data, len(values), label="abort mid-output")
    data, values = mixed_stream(env.rng, 500, 16)
    after = env.job(data, len(values), width=16, label="after the mid-output abort")
    sent = env.write_beats[WID_OUTPUT]
    await env.submit_all([victim, after])

    async def some_output():
        while env.write_beats[WID_OUTPUT] < sent + 20:
            await ClockCycles(dut.clk, 2)
    await env.watch(some_output(), 20000, "output of the mid-output victim")
    await env.write_ok(orc.ABORT, victim.index)
    victim.outcomes = [env.aborted()]
    assert await env.read(orc.ABORT_INFO) == 0, "abort of an active job flagged as ignored"
    await env.write_ok(orc.ABORT, victim.index)
    info = await env.read(orc.ABORT_INFO)
    assert info == 1 | victim.index << 4, f"ABORT_INFO {info:#x} after a second abort of ring {victim.index}"
    for job in (victim, after):
        await env.wait_job(job)
        env.check(job)
    await env.write_ok(orc.ABORT_INFO, 1)

    # a bitmap job waiting for the B responses of the job before it
    if env.flt_enable and orc.FILTER_BUILT:
        env.mem.set_latency(read=20, write=2500)
        data, values = mixed_stream(env.rng, 400, 32)
        writer = env.job(data, len(values), width=32, mode=Mode.PRED, op_a=Op.GE, bound_a=values[3],
                         bmo_enable=True, label="bitmap writer")
        waiting = env.job(data, len(values), width=32, mode=Mode.BITMAP, bmi_addr=writer.fields["bmo_addr"],
                          label="bitmap reader aborted while it waits")
        await env.submit_all([writer, waiting])

        async def bitmap_sent():
            while env.write_beats[orc.WID_BITMAP] == 0:
                await ClockCycles(dut.clk, 5)
        await env.watch(bitmap_sent(), 5000, "bitmap of the writer")
        await ClockCycles(dut.clk, 200)
        assert not waiting.bmi_started, "bitmap-in read before the writer's B responses"
        await env.write_ok(orc.ABORT, waiting.index)
        waiting.outcomes = [env.aborted()]
        assert await env.read(orc.ABORT_INFO) == 0, "abort of a waiting bitmap job flagged as ignored"
        for job in (writer, waiting):
            await env.wait_job(job)
            env.check(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_ring_wrap(dut):
    env = await orc.make_env(dut, "test_edge_ring_wrap", enable=False)
    rng = env.rng
    kinds = ("done", "count over", "count short", "codec", "capacity", "cut", "aborted")
    for round_number in range(3):
        await env.enable(False)
        jobs = []
        for number in range(15):
            kind = kinds[(number + round_number) % len(kinds)]
            width = WIDTHS[number % 4]
            data, values = mixed_stream(rng, rng.choice((1, 9, 70, 600)), width)
            count = len(values)
            fields = dict(width=width, label=f"round {round_number} slot {number} {kind}")
            if kind == "count over":
                count -= 1
            elif kind == "count short":
                count += 3
            elif kind == "codec":
                fields["codec"] = 3
            elif kind == "capacity":
                fields["capacity"] = count * width // 8 - 1
            elif kind == "cut":
                data = data[:-1]
            jobs.append(env.job(data, count, **fields))
        await env.submit_all(jobs)
        for job in jobs:
            if job.label.endswith("aborted"):
                await env.write_ok(orc.ABORT, job.index)
                job.outcomes = [env.aborted()]
                job.windows = {orc.WID_RECORD: job.windows[orc.WID_RECORD]}
        assert await env.read(orc.ABORT_INFO) == 0, "abort of a queued slot flagged as ignored"
        await env.enable()
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_window_sums(dut):
    env = await orc.make_env(dut, "test_edge_window_sums")
    filtered = env.flt_enable and orc.FILTER_BUILT
    top = 1 << 40
    data, values = mixed_stream(env.rng, 40, 32)
    count = len(values)
    plans = []

    def add(label, stream=data, **fields):
        fields.setdefault("width", 32)
        fields.setdefault("count", count)
        plans.append((label, stream, fields))

    # window ends one byte either side of 2^40, with lengths whose sums carry out of 32 bits
    add("stream to 2^40", stream_addr=top - len(data))
    add("stream one past 2^40", stream_addr=top - len(data) + 1)
    add("length 2^32 - 1 one past 2^40", stream_addr=top - 0xFFFF_FFFF + 1, stream_len=0xFFFF_FFFF)
    add("capacity carrying out of the low word", out_addr=top - (1 << 32) - 64, capacity=256)
    add("capacity to 2^40 from a carry", out_addr=top - 0x1_0000, capacity=0x1_0000)
    add("capacity one past 2^40 from a carry", out_addr=top - 0x1_0000, capacity=0x1_0001)
    add("capacity 2^32 - 1 past 2^40", out_addr=top - (1 << 32) + 64, capacity=0xFFFF_FFFF)
    add("capacity to 2^40", out_addr=top - 192, capacity=192)
    add("capacity one past 2^40", out_addr=top - 192, capacity=193)
    if filtered:
        for rows in (0xFFFF_FFFF, 0xFFFF_FFF9, 0xFFFF_FFF8, 0xFFFF_FFF1):
            length = (rows + 7) // 8
            place = top - (length + 63) // 64 * 64 + 64
            add(f"bitmap-in of count {rows:#x}", count=rows, capacity=0, mode=Mode.BITMAP, bmi_addr=place)
            add(f"bitmap-out of count {rows:#x}", count=rows, capacity=0, mode=Mode.PRED, bmo_enable=True,
                bmo_addr=place, op_a=Op.GE, bound_a=0, op_b=Op.GE, bound_b=0)
            add(f"both bitmaps of count {rows:#x}", count=rows, capacity=0, mode=Mode.PRED_BITMAP,
                bmi_addr=top - 64, bmo_addr=place, op_a=Op.GE, bound_a=0, op_b=Op.GE, bound_b=0)
        for rows in (512, 513):
            big, big_values = mixed_stream(env.rng, rows, 16)
            add(f"bitmap-in of {rows} rows at 2^40 - 64", big, width=16, count=rows, mode=Mode.BITMAP,
                bmi_addr=top - 64, bitmap_in=env.rng.randbytes(64))
            add(f"bitmap-out of {rows} rows at 2^40 - 64", big, width=16, count=rows, mode=Mode.PRED,
                bmo_enable=True, bmo_addr=top - 64, op_a=Op.NE, bound_a=big_values[0], op_b=Op.GE, bound_b=0)

    # fields that the job's codec or mode does not use are not checked
    add("codec none, chunk-size limit 2^32 - 1", chunk_limit=0xFFFF_FFFF)
    add("mode none, operators 7 and 6, bitmaps at 2^40 - 64", op_a=7, op_b=6, bmi_addr=top - 64,
        bmo_addr=top - 64, bmo_enable=True)
    add("mode none, count 2^32 - 1, bitmaps at 2^40 - 64", count=0xFFFF_FFFF, capacity=count * 4,
        bmi_addr=top - 64, bmo_addr=top - 64)
    if filtered:
        add("bitmap mode, operators 7 and 7", mode=Mode.BITMAP, op_a=7, op_b=7, bmo_addr=top - 64, bmo_enable=True)
        add("predicate without bitmap-out, bitmaps at 2^40 - 64", mode=Mode.PRED, op_a=Op.GE, bmi_addr=top - 64,
            bmo_addr=top - 64)

    # one at a time, because the jobs share the top of the address space
    jobs = []
    for label, stream, fields in plans:
        job = env.job(stream, label=label, **fields)
        await env.run([job])
        jobs.append(job)
    for job in jobs:
        if "count 2^32 - 1" in job.label:
            code = Err.DEC_COUNT_SHORT
        elif "past" in job.label or "513" in job.label or job.descriptor.count > 1 << 31:
            code = Err.DESC_WINDOW
        else:
            code = Err.NONE
        expect(job, code)
    await env.finish()


def framed(rng, data):
    # stored chunks of random sizes, or compressed and stored chunks as the orc writer makes them
    if rng.random() < 0.5:
        sizes = []
        left = len(data)
        while left:
            size = min(left, rng.choice((1, 2, 3, 5, 64, 200, 1000)))
            sizes.append(size)
            left -= size
        return chunks.frame_stored(data, sizes)
    plan = []
    position = 0
    while position < len(data):
        size = min(len(data) - position, rng.choice((7, 100, 700, 3000)))
        piece = data[position:position + size]
        shrinks = len(chunks.deflate(piece)) < len(piece)
        plan.append((size, chunks.ZLIB if shrinks else chunks.STORED))
        position += size
    return chunks.frame(data, plan)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_noisy(dut):
    env = await orc.make_env(dut, "test_edge_noisy")
    rng = env.rng
    env.mem.set_latency(read=40, read_jitter=120, write=40, write_jitter=200)
    env.mem.set_stall(ar=0.3, r=0.3, aw=0.3, w=0.3, b=0.3)
    env.mem.read_interleave = True
    cases = repeat_cases() + run_length_cases(rng) + patched_cases(rng)
    encoder = cut_stream(rng)
    cases.append(("cut stream", bytes(encoder.data), len(encoder.values), {}))
    jobs = []
    for label, stream, count, fields in cases:
        jobs.append(env.job(stream, count, label=f"{label}, codec none", **fields))
        jobs.append(env.job(framed(rng, stream), count, codec=CODEC_ZLIB, label=f"{label}, zlib", **fields))
    order = list(jobs)
    rng.shuffle(order)
    await env.run(order)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_trailing(dut):
    env = await orc.make_env(dut, "test_edge_trailing")
    rng = env.rng
    encoder = rlev2.Encoder(False)
    encoder.direct([rng.getrandbits(10) for _ in range(20)])
    encoder.short_repeat(77, 5)
    data = bytes(encoder.data)
    count = len(encoder.values)
    cases = []

    # the count is reached exactly, then the stream goes on
    tails = (("a direct header cut after one byte", bytes([0x42])),
             ("a direct header without its values", bytes([0x42, 0x03])),
             ("a short repeat without its value", bytes([0x38])),
             ("a delta run cut in its base varint", bytes([0xC0, 0x04, 0x80, 0x80])),
             ("a varint over ten bytes", bytes([0xC0, 0x04]) + bytes([0x80] * 10) + bytes([0x01, 0x02])),
             ("a patched-base header cut short", bytes([0x8E, 0x04, 0x2B])),
             ("a whole run", bytes([0x00, 0x05])))
    for label, tail in tails:
        cases.append((f"count reached, then {label}", data + tail, {}))
        cases.append((f"count reached, then {label}, zlib", stored_split(data + tail, [len(data)]),
                      dict(codec=CODEC_ZLIB)))
    framed_data = chunks.frame_stored(data, [len(data)])
    cases.append(("count reached, then empty chunks", framed_data + chunks.header(0, True) * 3,
                  dict(codec=CODEC_ZLIB)))
    cases.append(("count reached, then two bytes of a chunk header", framed_data + bytes([0x03, 0x00]),
                  dict(codec=CODEC_ZLIB)))
    cases.append(("count reached, then a chunk over the limit", framed_data + chunks.header(len(data) + 1, True)
                  + bytes(len(data) + 1), dict(codec=CODEC_ZLIB, chunk_limit=len(data))))
    cases.append(("count reached, then a chunk past the end", framed_data + chunks.header(9, True) + bytes(8),
                  dict(codec=CODEC_ZLIB)))
    empty = chunks.deflate(b"")
    cases.append(("count reached, then a compressed chunk of nothing",
                  framed_data + chunks.header(len(empty), False) + empty, dict(codec=CODEC_ZLIB)))
    cases.append(("count reached, then a bad compressed chunk", framed_data + chunks.header(2, False) + b"\xff\xff",
                  dict(codec=CODEC_ZLIB)))
    jobs = [env.job(stream, count, width=16, label=label, **fields) for label, stream, fields in cases]

    # the count ends at a patched index
    values = [rng.getrandbits(6) for _ in range(60)]
    values[13] = 1 << 30
    values[40] = 1 << 29
    patched = rlev2.Encoder(False)
    patched.direct([1, 2, 3])
    patched.patched_base(values, width=6)
    stream = bytes(patched.data)
    for count, width in ((16, 16), (17, 16), (16, 32), (43, 32), (44, 32), (63, 32)):
        jobs.append(env.job(stream, count, width=width, label=f"patched index 13 and 40, count {count} w{width}"))
    await env.run(jobs)
    for job in jobs[:len(cases)]:
        assert job.expected.status == orc.STATUS_ERROR or "whole run" not in job.label, \
            f"model gives {job.expected.outcomes} for '{job.label}'"
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_tiny_jobs(dut):
    env = await orc.make_env(dut, "test_edge_tiny_jobs")
    rng = env.rng
    filtered = env.flt_enable and orc.FILTER_BUILT
    env.mem.set_latency(read=10, read_jitter=60, write=10, write_jitter=300)
    env.mem.set_stall(aw=0.2, w=0.2, b=0.4)

    one = rlev2.Encoder(False)
    one.direct([200])
    three = rlev2.Encoder(False)
    three.short_repeat(5, 3)
    makers = [
        lambda: env.job(b"", 0, label="empty"),
        lambda: env.job(b"", 0, codec=CODEC_ZLIB, label="empty zlib"),
        lambda: env.job(chunks.header(0, True) * 2, 0, codec=CODEC_ZLIB, label="empty chunks"),
        lambda: env.job(bytes(one.data), 1, width=8, label="one value"),
        lambda: env.job(stored_split(bytes(one.data), [1]), 1, width=8, codec=CODEC_ZLIB, label="one value zlib"),
        lambda: env.job(bytes(three.data), 3, width=16, label="three values"),
        lambda: env.job(bytes(three.data), 2, width=16, label="count over"),
        lambda: env.job(b"", 2, width=16, label="count short"),
        lambda: env.job(bytes(three.data), 3, width=16, capacity=5, label="capacity short"),
        lambda: env.job(bytes(three.data), 3, codec=2, label="codec 2"),
        lambda: env.job(bytes(three.data), 3, codec=CODEC_ZLIB, chunk_limit=0, label="chunk limit 0"),
        lambda: env.job(bytes(three.data), 3, mode=5, label="mode 5"),
        lambda: env.job(bytes(one.data)[:1], 1, width=8, label="cut header"),
    ]
    if filtered:
        makers += [
            lambda: env.job(bytes(one.data), 1, width=8, mode=Mode.PRED, op_a=Op.EQ, bound_a=200, bmo_enable=True,
                            label="one value predicate"),
            lambda: env.job(bytes(three.data), 3, width=32, mode=Mode.BITMAP, bitmap_in=bytes([0xFA]),
                            label="three values bitmap"),
            lambda: env.job(bytes(three.data), 3, width=32, mode=Mode.PRED_BITMAP, bitmap_in=bytes([0xFF]),
                            op_a=Op.GE, bound_a=5, label="three values predicate and bitmap"),
            lambda: env.job(bytes(three.data), 3, width=32, mode=Mode.PRED, op_a=6, label="operator 6"),
            lambda: env.job(b"", 0, width=32, mode=Mode.PRED_BITMAP, op_a=Op.GE, label="empty predicate and bitmap"),
        ]
    jobs = [rng.choice(makers)() for _ in range(160)]
    await env.run(jobs)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_carry(dut):
    env = await orc.make_env(dut, "test_edge_carry")
    filtered = env.flt_enable and orc.FILTER_BUILT
    rng = env.rng
    jobs = []
    for number, (width, codec) in enumerate(((64, None), (8, CODEC_ZLIB), (32, None), (16, CODEC_ZLIB))):
        # every window of the job crosses a multiple of 2^32, each at its own one
        base = (2 + 12 * number) << 32
        data, values = mixed_stream(rng, 1500, width)
        count = len(values)
        stream = data if codec is None else framed(rng, data)
        fields = dict(width=width, stream_addr=base - 37 - 64 * number,
                      out_addr=(base + (2 << 32)) - 128 * (number + 1), record_addr=(base + (10 << 32)) - 64)
        if codec is not None:
            fields.update(codec=codec)
        if filtered and number % 2:
            fields.update(mode=Mode.PRED_BITMAP, bmi_addr=(base + (4 << 32)) - 64, bmo_addr=(base + (6 << 32)) - 128,
                          bitmap_in=rng.randbytes((count + 7) // 8), op_a=Op.NE, bound_a=values[1], op_b=Op.GE,
                          bound_b=0)
        elif filtered:
            fields.update(mode=Mode.PRED, bmo_enable=True, bmo_addr=(base + (6 << 32)) - 64, op_a=Op.NE,
                          bound_a=values[2], op_b=Op.GE, bound_b=0)
        jobs.append(env.job(stream, count, label=f"windows across a 2^32 multiple, w{width} "
                                                 f"{'zlib' if codec else 'none'}", **fields))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


def pattern_bitmap(count, period, taken, shift=0):
    flags = [(row + shift) % period < taken for row in range(count)]
    out = bytearray((count + 7) // 8)
    for row, flag in enumerate(flags):
        if flag:
            out[row >> 3] |= 1 << (row & 7)
    return bytes(out)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_select_patterns(dut):
    env = await orc.make_env(dut, "test_edge_select_patterns")
    assert env.flt_enable and orc.FILTER_BUILT, "the selection tests need a build with the filter"
    rng = env.rng
    env.mem.set_latency(read=20, read_jitter=40, write=20, write_jitter=80)
    env.mem.set_stall(aw=0.2, w=0.2, b=0.2)
    jobs = []
    count = 1500

    # periodic selections around the values of a beat at each width
    for width in WIDTHS:
        per_beat = BEAT_BYTES * 8 // width
        data, values = mixed_stream(rng, count, width)
        patterns = {(1, 1), (2, 1), (per_beat, per_beat - 1), (per_beat + 1, per_beat), (per_beat + 1, 1),
                    (2 * per_beat + 3, per_beat + 1), (7, 3), (13, 12), (97, 64)}
        for period, taken in sorted(patterns):
            bitmap = pattern_bitmap(count, period, taken, rng.randrange(period))
            jobs.append(env.job(data, count, width=width, mode=Mode.BITMAP, bitmap_in=bitmap,
                                label=f"w{width} {taken} of every {period}"))

        # short repeats select many values a cycle
        encoder = rlev2.Encoder(False)
        while len(encoder.values) < count:
            encoder.short_repeat(rng.getrandbits(min(width, 16)), min(10, max(3, count - len(encoder.values))))
        rows = len(encoder.values)
        for period, taken in ((3, 1), (per_beat + 1, per_beat), (10, 9)):
            jobs.append(env.job(bytes(encoder.data), rows, width=width, mode=Mode.PRED_BITMAP,
                                bitmap_in=pattern_bitmap(rows, period, taken), op_a=Op.GE, bound_a=0, op_b=Op.LE,
                                bound_b=MASK64, bmo_enable=True, label=f"w{width} repeats, {taken} of every {period}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_abort_writer(dut):
    env = await orc.make_env(dut, "test_edge_abort_writer", irq=orc.IRQ_IDLE)
    assert env.flt_enable and orc.FILTER_BUILT, "the bitmap tests need a build with the filter"
    rng = env.rng
    env.mem.set_latency(read=20, write=1500, write_jitter=500)

    def pair(label):
        data, values = mixed_stream(rng, 3000, 64)
        writer = env.job(data, len(values), mode=Mode.PRED, op_a=Op.NE, bound_a=values[0], op_b=Op.GE,
                         bound_b=0, bmo_enable=True, label=f"{label} writer")
        data, values = mixed_stream(rng, 500, 32)
        reader = env.job(data, len(values), width=32, mode=Mode.BITMAP, label=f"{label} reader")
        return writer, reader

    async def output_from(count):
        while env.write_beats[WID_OUTPUT] < count:
            await ClockCycles(dut.clk, 2)

    # the writer is killed with bursts in flight, the reader behind it waits for their B responses
    writer, reader = pair("abort-one")
    sent = env.write_beats[WID_OUTPUT]
    await env.submit_all([writer, reader])
    await env.watch(output_from(sent + 30), 20000, "output of the writer")
    await env.write_ok(orc.ABORT, writer.index)
    writer.outcomes = [env.aborted()]
    for job in (writer, reader):
        await env.wait_job(job)
        env.check(job)
    await env.wait_idle()

    # abort-all with the reader waiting, then a job handed over afterwards
    writer, reader = pair("abort-all")
    sent = env.write_beats[WID_OUTPUT]
    await env.submit_all([writer, reader])
    await env.watch(output_from(sent + 30), 20000, "output of the writer")
    assert not reader.bmi_started, "bitmap-in read before the writer's B responses"
    await env.write_ok(orc.ABORT, orc.ABORT_ALL)
    writer.outcomes = [env.aborted()]
    reader.outcomes = [env.aborted()]
    data, values = mixed_stream(rng, 300, 16)
    late = env.job(data, len(values), width=16, label="handed over after abort-all")
    await env.submit(late)
    for job in (writer, reader):
        await env.wait_job(job)
        env.check(job)
    await env.wait_idle()
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_IDLE, "no IDLE interrupt after abort-all"
    await env.enable()
    await env.wait_job(late)
    env.check(late)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_idle_marked(dut):
    env = await orc.make_env(dut, "test_edge_idle_marked", enable=False)
    rng = env.rng
    jobs = []
    for index in range(4):
        data, values = mixed_stream(rng, 200, 32)
        jobs.append(env.job(data, len(values), width=32, label=f"queued {index}"))
    await env.submit_all(jobs)
    await ClockCycles(dut.clk, 50)

    # slots handed over but not fetched use no job slot
    status = await env.read(orc.STATUS)
    assert status == 1, f"STATUS {status:#x} with four slots handed over and ENABLE clear"

    # a marked slot behind an unmarked one cannot be retired yet, so the block is not idle
    await env.write_ok(orc.ABORT, jobs[2].index)
    jobs[2].outcomes = [env.aborted()]
    jobs[2].windows = {orc.WID_RECORD: jobs[2].windows[orc.WID_RECORD]}
    await ClockCycles(dut.clk, 50)
    seen = [await env.read(address) for address in (orc.STATUS, orc.RING_HEAD, orc.RING_DONE)]
    assert seen[1:] == [0, 0], f"RING_HEAD and RING_DONE {seen[1:]} with ENABLE clear"
    assert seen[0] & 1 == 0, f"STATUS {seen[0]:#x} reads idle while ring slot {jobs[2].index} is marked"
    assert await env.read(orc.ABORT_INFO) == 0, "abort of a queued slot flagged as ignored"

    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    await env.finish()


def every_code_chunk(rng, runs):
    # direct runs of 512 bytes at width 8, whose bodies are made of matches at every length and distance
    # code, up to 32,768 back, with stored blocks between fixed-code blocks
    lengths = sorted({base + extra for base, bits in zip(LENGTH_BASE, LENGTH_EXTRA)
                      for extra in (0, (1 << bits) - 1)} | {258})
    distances = sorted({base + extra for base, bits in zip(DISTANCE_BASE, DISTANCE_EXTRA)
                        for extra in (0, (1 << bits) - 1)})
    header = (1 << 14 | rlev2.code_of(8) << 9 | 511).to_bytes(2, "big")
    out = bytearray()
    blocks = []
    tokens = []
    for _ in range(runs):
        tokens += list(header)
        out += header
        left = 512
        while left:
            choice = rng.random()
            if choice < 0.03:
                size = min(left, rng.choice((0, 1, 5, 40)))
                piece = rng.randbytes(size)
                blocks.append(("fixed", tokens))
                blocks.append(("stored", piece))
                tokens = []
                out += piece
                left -= size
            elif choice < 0.6 and len(out) >= 3 and left >= 3:
                length = rng.choice([value for value in lengths if value <= left])
                distance = rng.choice([value for value in distances if value <= len(out)] + [len(out)] * 2)
                distance = min(distance, 32768)
                tokens.append((length, distance))
                for _ in range(length):
                    out.append(out[-distance])
                left -= length
            else:
                byte = rng.getrandbits(8)
                tokens.append(byte)
                out.append(byte)
                left -= 1
    blocks.append(("fixed", tokens))
    body = fixed_deflate(blocks)
    assert zlib.decompressobj(-15).decompress(body) == bytes(out), "hand-made Deflate differs from zlib"
    return body, len(out)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_inflate_codes(dut):
    env = await orc.make_env(dut, "test_edge_inflate_codes")
    rng = env.rng
    jobs = []
    for runs in (8, 70):
        body, size = every_code_chunk(rng, runs)
        chunk = chunks.header(len(body), False) + body
        count = 512 * runs
        jobs.append(env.job(chunk, count, width=8, codec=CODEC_ZLIB, chunk_limit=size,
                            label=f"every length and distance code, {size} bytes"))
        lead = rlev2.Encoder(False)
        lead.direct(list(range(100)))
        stream = chunks.frame_stored(bytes(lead.data), [len(lead.data)]) + chunk + chunk
        jobs.append(env.job(stream, count * 2 + 100, width=8, codec=CODEC_ZLIB, chunk_limit=size,
                            label=f"every code behind a stored chunk and itself, {size} bytes"))
        jobs.append(env.job(chunk, count, width=8, codec=CODEC_ZLIB, chunk_limit=size - 1,
                            label=f"every code, limit one short of {size} bytes"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.INF_OVER_LIMIT if "short" in job.label else Err.NONE)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_limit_meets_fault(dut):
    env = await orc.make_env(dut, "test_edge_limit_meets_fault")
    limit = 34
    lead = chunks.frame(bytes(30), [(30, chunks.ZLIB)])
    body_start = len(lead) + chunks.HEADER_BYTES
    jobs = []
    for code in (Err.INF_DIST_FAR, Err.INF_DIST_SYMBOL):
        stop, passed = deflate.bytewise(deflate.zeros_then_fault(limit + 16, code), limit)
        assert stop == Err.INF_OVER_LIMIT, f"zlib gives {stop} for zeros alone"

        # faulty match on the byte whose zero passes the limit, one byte later and one byte earlier
        for shift, zeros, codes, where in ((0, limit + 1, {code, Err.INF_OVER_LIMIT}, "on the byte of"),
                                           (1, limit + 9, {Err.INF_OVER_LIMIT}, "one byte after"),
                                           (-1, limit - 7, {code}, "one byte before")):
            body = deflate.zeros_then_fault(zeros, code)
            stop, failed = deflate.bytewise(body, 1 << 20)
            assert isinstance(stop, str) and failed == passed + shift, \
                f"zlib rejects body byte {failed} ({stop}), the zeros pass the limit on body byte {passed}"
            job = env.job(lead + chunks.header(len(body), False) + body, 200, width=8, codec=CODEC_ZLIB,
                          chunk_limit=limit, label=f"{code.name} {where} the zero past the limit")
            outcomes = [(outcome.codes, outcome.record.stream_offset)
                        for outcome in model_expected(env, job).outcomes]
            assert outcomes == [(codes, body_start + min(passed, failed))], \
                f"model gives {outcomes} for '{job.label}'"
            jobs.append(job)

    # every record is checked before the first mismatch is raised
    await env.run(jobs, check=False)
    problems = []
    for job in jobs:
        dut._log.info("%s: %s", job.label, orc.describe_record(job.record))
        try:
            env.check(job)
        except AssertionError as error:
            problems.append(str(error))
    await env.finish()
    assert not problems, "\n".join(problems)


def direct_bytes(body):
    # any bytes make a valid stream as the bodies of direct runs of width 8
    out = bytearray()
    for start in range(0, len(body), 512):
        piece = body[start:start + 512]
        out += (1 << 14 | rlev2.code_of(8) << 9 | (len(piece) - 1)).to_bytes(2, "big") + piece
    return bytes(out)


def fibonacci_bytes(rng, symbols):
    # symbol counts that grow as the Fibonacci numbers
    counts = [1, 1]
    while len(counts) < symbols:
        counts.append(counts[-1] + counts[-2])
    values = rng.sample(range(256), symbols)
    body = bytearray()
    for value, repeat in zip(values, counts):
        body += bytes([value]) * repeat
    rng.shuffle(body)
    return bytes(body)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_inflate_strategies(dut):
    env = await orc.make_env(dut, "test_edge_inflate_strategies")
    rng = env.rng
    jobs = []
    sources = (("Fibonacci symbols", fibonacci_bytes(rng, 18)), ("random bytes", rng.randbytes(4000)),
               ("column", bytes(mixed_stream(rng, 1500, 16)[0])))
    strategies = (("default", zlib.Z_DEFAULT_STRATEGY), ("filtered", zlib.Z_FILTERED),
                  ("Huffman only", zlib.Z_HUFFMAN_ONLY), ("RLE", zlib.Z_RLE), ("fixed", zlib.Z_FIXED))
    for name, source in sources:
        data = direct_bytes(source) if name != "column" else source
        count = len(rlev2.decode(data, False).values)
        for strategy, number in strategies:
            for level in (1, 9) if number == zlib.Z_DEFAULT_STRATEGY else (9,):
                engine = zlib.compressobj(level, zlib.DEFLATED, -15, 9, number)
                body = engine.compress(data) + engine.flush()
                jobs.append(env.job(chunks.header(len(body), False) + body, count, width=8 if name != "column" else 16,
                                    codec=CODEC_ZLIB, chunk_limit=max(len(body), len(data)),
                                    label=f"{name}, {strategy}, level {level}"))

    # a stored Deflate block of the largest length, 65,535 bytes
    data = direct_bytes(rng.randbytes(512 * 140))
    body = fixed_deflate([("stored", data[:0xFFFF]), ("stored", data[0xFFFF:])])
    jobs.append(env.job(chunks.header(len(body), False) + body, len(rlev2.decode(data, False).values), width=8,
                        codec=CODEC_ZLIB, chunk_limit=len(body), label=f"stored Deflate blocks, {len(data)} bytes"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


def longest_code_chunk(rng, runs, code_length_lengths):
    # literal and length codes of every length from 1 to 15 bits, with the run headers among the literals
    header = (1 << 14 | rlev2.code_of(8) << 9 | 511).to_bytes(2, "big")
    values = [header[0], header[1]] + rng.sample([value for value in range(256) if value not in header], 11)
    symbols = values + [256, 257, 285]
    lengths = list(range(1, 16)) + [15]
    rng.shuffle(lengths)
    literal_lengths = [0] * 286
    for symbol, size in zip(symbols, lengths):
        literal_lengths[symbol] = size
    used = [symbol for symbol in symbols if symbol < 256]

    tokens = []
    out = bytearray()
    for _ in range(runs):
        tokens += list(header)
        out += header
        left = 512
        while left:
            if left >= 258 and len(out) >= 2 and rng.random() < 0.05:
                length = 258
            elif left >= 3 and len(out) >= 2 and rng.random() < 0.2:
                length = 3
            else:
                byte = rng.choice(used)
                tokens.append(byte)
                out.append(byte)
                left -= 1
                continue
            distance = rng.choice((1, 2))
            tokens.append((length, distance))
            for _ in range(length):
                out.append(out[-distance])
            left -= length
    body = dynamic_deflate(tokens, literal_lengths, [1, 1], code_length_lengths)
    assert zlib.decompressobj(-15).decompress(body) == bytes(out), "hand-made Deflate differs from zlib"
    return body, len(out)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_inflate_longest_codes(dut):
    env = await orc.make_env(dut, "test_edge_inflate_longest_codes")
    rng = env.rng
    jobs = []

    # code-length codes of four bits, then of one to seven bits
    flat = [4] * 16 + [0] * 3
    deep = [2, 2, 3, 3, 4, 4, 5, 6] + [7] * 10 + [0]
    for name, code_lengths in (("4-bit", flat), ("1- to 7-bit", deep)):
        order = list(range(16))
        if name != "4-bit":
            rng.shuffle(order)
            code_lengths = [code_lengths[order.index(symbol)] if symbol < 16 else code_lengths[symbol]
                            for symbol in range(19)]
        for runs in (1, 9):
            body, size = longest_code_chunk(rng, runs, code_lengths)
            jobs.append(env.job(chunks.header(len(body), False) + body, 512 * runs, width=8, codec=CODEC_ZLIB,
                                chunk_limit=size, label=f"15-bit codes, {name} code-length codes, {runs} runs"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_edge_long_jobs(dut):
    env = await orc.make_env(dut, "test_edge_long_jobs")
    filtered = env.flt_enable and orc.FILTER_BUILT
    rng = env.rng
    jobs = []

    # counts past 2^16 and 2^17 in fixed-delta runs
    rows = (1 << 17) + 5
    encoder = rlev2.Encoder(False)
    while len(encoder.values) < rows:
        size = min(512, rows - len(encoder.values))
        start = rng.getrandbits(7)
        encoder.delta([start + index for index in range(size)])
    data = bytes(encoder.data)
    jobs.append(env.job(data, rows, width=16, label=f"{rows} values"))
    jobs.append(env.job(data, 1 << 17, width=16, label="count 2^17, one run too many"))
    if filtered:
        jobs.append(env.job(data, rows, width=16, mode=Mode.PRED_BITMAP, op_a=Op.LT, bound_a=200, op_b=Op.GE,
                            bound_b=3, bmo_enable=True, label=f"{rows} values, predicate and bitmap"))

    # faults past 64 KiB of decoded data, codec none and zlib
    encoder = rlev2.Encoder(False)
    for _ in range(80):
        encoder.direct([rng.getrandbits(15) for _ in range(512)])
    wide = rlev2.Encoder(False)
    wide.direct([1, 2, 1 << 20, 3])
    data = bytes(encoder.data) + bytes(wide.data)
    count = len(encoder.values) + 4
    jobs.append(env.job(data, count, width=16, label=f"too wide at byte {len(encoder.data)}"))
    plan = [(30000, chunks.STORED), (30000, chunks.ZLIB), (len(data) - 60000, chunks.ZLIB)]
    framed_data = chunks.frame(data, plan)
    jobs.append(env.job(framed_data, count, width=16, codec=CODEC_ZLIB,
                        label=f"too wide at byte {len(encoder.data)}, zlib"))
    jobs.append(env.job(framed_data + chunks.header(5, True), count, width=32, codec=CODEC_ZLIB,
                        label=f"chunk past the end at byte {len(framed_data)}"))
    await env.run(jobs)
    for job in jobs:
        code = Err.NONE
        if "one run too many" in job.label:
            code = Err.DEC_COUNT_OVER
        elif "too wide" in job.label:
            code = Err.DEC_WIDTH
        elif "past the end" in job.label:
            code = Err.CHUNK_PAST_END
        expect(job, code)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_bitmap_from_output(dut):
    env = await orc.make_env(dut, "test_edge_bitmap_from_output", enable=False)
    assert env.flt_enable and orc.FILTER_BUILT, "the bitmap tests need a build with the filter"
    rng = env.rng
    env.mem.set_latency(read=20, read_jitter=20, write=1200, write_jitter=600)

    # each job reads the output bytes of the job before it as its bitmap-in, with no bitmap written in between
    jobs = []
    rows = 1200
    data, values = mixed_stream(rng, rows, 8)
    jobs.append(env.job(data, rows, width=8, label="bytes written as output"))
    for number in range(3):
        count = 8 * rows
        data, values = mixed_stream(rng, count, 8)
        mode = Mode.BITMAP if number % 2 == 0 else Mode.PRED_BITMAP
        jobs.append(env.job(data, count, width=8, mode=mode, bmi_addr=jobs[-1].fields["out_addr"], op_a=Op.GE,
                            bound_a=values[0], op_b=Op.NE, bound_b=values[1],
                            label=f"{mode.name} over the output of the job before"))
    await env.submit_all(jobs)
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_abort_sweep(dut):
    env = await orc.make_env(dut, "test_edge_abort_sweep")
    rng = env.rng
    env.mem.set_latency(read=30, write=40)
    tally = {}
    for delay in list(range(0, 160)) + list(range(160, 420, 10)):
        data, values = mixed_stream(rng, 40, 32)
        job = env.job(data, len(values), width=32, label=f"abort {delay} cycles after the hand-over")
        await env.submit(job)
        job.outcomes = [env.aborted(), job.expected.outcomes[0]]
        await ClockCycles(dut.clk, delay)
        await env.write_ok(orc.ABORT, job.index)
        await env.wait_job(job)
        match = env.check(job)

        # an abort that ends the job is not flagged, and one that leaves it done is
        info = await env.read(orc.ABORT_INFO)
        killed = match.record.status == orc.STATUS_ABORTED
        want = 0 if killed else 1 | job.index << 4
        assert info == want, f"ABORT_INFO {info:#x} for '{job.label}', which ended {'aborted' if killed else 'done'}"
        tally[killed] = tally.get(killed, 0) + 1
        await env.write_ok(orc.ABORT_INFO, 1)
        await env.write_ok(orc.IRQ_STATUS, 0x3F)
    dut._log.info("aborted %d, done %d", tally.get(True, 0), tally.get(False, 0))
    assert tally.get(True) and tally.get(False), f"the sweep did not reach both outcomes: {tally}"
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_ring_ownership(dut):
    env = await orc.make_env(dut, "test_edge_ring_ownership")
    rng = env.rng
    ok, refused = 0, 2

    def small(label):
        data, values = mixed_stream(rng, 30, 16)
        return env.job(data, len(values), width=16, label=label)

    # bring the ring pointers to 13
    await env.run([small(f"lead {number}") for number in range(13)])
    await env.wait_idle()
    await env.enable(False)

    # fill the ring across its wrap, 15 slots from 13 to 11
    jobs = [small(f"wrapped {number}") for number in range(15)]
    await env.submit_all(jobs)
    seen = [await env.read(address) for address in (orc.RING_TAIL, orc.RING_HEAD, orc.RING_DONE)]
    assert seen == [12, 13, 13], f"RING_TAIL, RING_HEAD and RING_DONE {seen} with 15 slots handed over"
    for tail, response in ((13, refused), (11, refused), (12, ok), (0, refused)):
        seen = await env.write(orc.RING_TAIL, tail)
        assert seen == response, f"RING_TAIL write of {tail} with the ring full answered {seen!r}"
    assert await env.read(orc.RING_TAIL) == 12
    assert await env.write(orc.RING_BASE + 64 * 12 + 8, 0x5A5A) == ok, "write to the free slot 12 refused"
    for slot in (13, 0, 11):
        assert await env.write(orc.RING_BASE + 64 * slot + 8, 0x5A5A) == refused, f"write to owned slot {slot}"

    # a slot whose record is written stays owned until the record's B response
    env.mem.set_latency(write=2500)
    await env.enable()
    await env.wait_job(jobs[0])
    env.check(jobs[0])
    assert await env.read(orc.RING_DONE) == 13, "RING_DONE passed a record without its B response"
    assert await env.write(orc.RING_BASE + 64 * 13 + 8, 0x5A5A) == refused, "write to a retiring slot accepted"
    for job in jobs[1:]:
        await env.wait_job(job)
        env.check(job)
    await env.finish()
    assert await env.write(orc.RING_BASE + 64 * 13 + 8, 0x5A5A) == ok, "write to a returned slot refused"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_bus_errors(dut):
    env = await orc.make_env(dut, "test_edge_bus_errors", enable=False)
    filtered = env.flt_enable and orc.FILTER_BUILT
    rng = env.rng
    env.mem.set_latency(read=60, read_jitter=40, write=80, write_jitter=80)

    def neighbours(label):
        jobs = []
        for number in range(2):
            data, values = mixed_stream(rng, 2500, 32)
            jobs.append(env.job(framed(rng, data), len(values), width=32, codec=CODEC_ZLIB,
                                label=f"{label} neighbour {number}"))
        return jobs

    cases = []
    data, values = mixed_stream(rng, 6000, 16)
    plan = [(2000, chunks.ZLIB), (2000, chunks.STORED), (len(data) - 4000, chunks.ZLIB)]
    cases.append(("engine read", lambda burst: 1 <= burst.ident <= 8, "stream", "BUS_READ",
                  env.job(chunks.frame(data, plan), len(values), width=16, codec=CODEC_ZLIB,
                          label="read error on an inflate engine")))
    data, values = mixed_stream(rng, 3000, 64)
    cases.append(("last stream beat", None, "stream", "BUS_READ",
                  env.job(data, len(values), label="read error on the last stream beat")))
    if filtered:
        data, values = mixed_stream(rng, 9000, 8)
        cases.append(("bitmap-in read", lambda burst: burst.ident == 9, "bitmap_in", "BUS_READ",
                      env.job(data, len(values), width=8, mode=Mode.BITMAP, label="read error on bitmap-in")))
        data, values = mixed_stream(rng, 9000, 8)
        cases.append(("bitmap-out write", None, orc.WID_BITMAP, "BUS_WRITE",
                      env.job(data, len(values), width=8, mode=Mode.PRED, op_a=Op.GE, bound_a=values[3],
                              op_b=Op.GE, bound_b=0, bmo_enable=True,
                              label="write error on the last bitmap-out burst")))

    for name, picks, window_name, code, victim in cases:
        jobs = neighbours(f"before {name}") + [victim] + neighbours(f"after {name}")
        await env.submit_all(jobs)
        window = victim.windows[window_name]
        victim.outcomes = [env.bus_error(code)]
        hits = []
        last_beat = (window.address + window.length - 1) // BEAT_BYTES * BEAT_BYTES

        def read_fault(burst):
            first = burst.address // BEAT_BYTES * BEAT_BYTES
            if not window.touches_beat(first) or window_name == orc.WID_BITMAP:
                return None
            if picks is None:
                beat = (last_beat - first) // BEAT_BYTES
                if 0 <= beat < burst.beats:
                    hits.append(burst)
                    return beat
                return None
            if picks(burst) and len(hits) < 1:
                hits.append(burst)
                return rng.randrange(burst.beats)
            return None

        def write_fault(burst):
            if burst.ident != orc.WID_BITMAP or not window.holds(burst.address) or window_name != orc.WID_BITMAP:
                return False
            if burst.address + BEAT_BYTES * burst.beats >= window.address + window.length:
                hits.append(burst)
                return True
            return False

        env.mem.read_fault = read_fault
        env.mem.write_fault = write_fault
        await env.enable()
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        assert hits, f"no burst of '{victim.label}' took the error"
        env.mem.read_fault = None
        env.mem.write_fault = None
        await env.finish()
        await env.enable(False)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_compressed_straddle(dut):
    env = await orc.make_env(dut, "test_edge_compressed_straddle")
    rng = env.rng
    env.mem.set_latency(read=30, read_jitter=60)

    # runs of every type cut at each of their first bytes between two compressed chunks
    encoder = rlev2.Encoder(True)
    encoder.delta([-(1 << 62), 5, 9, 10, 20, -3])
    encoder.patched_base([rng.getrandbits(5) for _ in range(30)] + [1 << 40] + [rng.getrandbits(5) for _ in range(9)])
    encoder.short_repeat(-(1 << 50), 7)
    encoder.direct([rng.getrandbits(40) - (1 << 39) for _ in range(20)])
    encoder.delta([0x7FFF_FFFF_FFFF_FFF0 - 9 * index for index in range(50)])
    data = bytes(encoder.data)
    count = len(encoder.values)
    jobs = []
    for cut in range(1, min(len(data), 90)):
        plan = [(cut, chunks.ZLIB, rng.choice((1, 6, 9))), (len(data) - cut, chunks.ZLIB)]
        jobs.append(env.job(chunks.frame(data, plan), count, signed=True, codec=CODEC_ZLIB,
                            label=f"compressed chunks cut at {cut}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_small_streams(dut):
    env = await orc.make_env(dut, "test_edge_small_streams")
    rng = env.rng
    jobs = []

    # streams of 2 to 9 bytes that straddle a beat or a page at every offset
    for size in range(1, 9):
        encoder = rlev2.Encoder(False)
        encoder.short_repeat(rng.getrandbits(8 * size) | 1 << (8 * size - 1), rng.randint(3, 10))
        stream = bytes(encoder.data)
        count = len(encoder.values)
        for boundary in (BEAT_BYTES, PAGE_BYTES):
            for offset in range(boundary - len(stream), boundary + 1):
                base = env.allocate(2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - boundary
                jobs.append(env.job(stream, count, stream_addr=base + offset,
                                    label=f"{len(stream)} bytes at {offset} of a {boundary}-byte block"))
            base = env.allocate(2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - boundary
            jobs.append(env.job(stream[:-1], count, stream_addr=base + boundary - 1,
                                label=f"{len(stream) - 1} of {len(stream)} bytes across a {boundary}-byte boundary"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.HDR_TRUNCATED if " of " in job.label.split(" bytes")[0] else Err.NONE)
    await env.finish()


def boundary_chunk(rng, runs, crossing):
    # a repeat code of the code-length sequence runs from the literal lengths into the distance lengths
    header = (1 << 14 | rlev2.code_of(8) << 9 | 511).to_bytes(2, "big")
    literal_lengths = [0] * 286
    distance_lengths = [0] * 30
    if crossing == "zeros":
        # lengths 266 to 285 and distance codes 0 to 3 unused, one run of 24 zeros
        literals = [header[0], header[1]] + rng.sample([value for value in range(256) if value not in header], 40)
        symbols = literals + [256, 257, 260, 265]
        for symbol, size in zip(symbols, balanced_lengths(len(symbols))):
            literal_lengths[symbol] = size
        used_distances = [4, 9, 13, 17, 22, 29]
        for code, size in zip(used_distances, balanced_lengths(len(used_distances))):
            distance_lengths[code] = size
    else:
        # 64 literal and length symbols of 6 bits up to 285, then distance codes 0 to 3 of 6 bits
        literals = [header[0], header[1]] + rng.sample([value for value in range(256) if value not in header], 55)
        symbols = literals + [256, 257, 260, 265, 280, 284, 285]
        for symbol in symbols:
            literal_lengths[symbol] = 6
        for code, size in ((0, 6), (1, 6), (2, 6), (3, 6), (10, 1), (20, 2), (25, 3), (29, 4)):
            distance_lengths[code] = size
    lengths = [symbol for symbol in symbols if symbol > 256]
    distances = [code for code, size in enumerate(distance_lengths) if size]
    length_values = {symbol: LENGTH_BASE[symbol - 257] for symbol in lengths}
    length_values[285] = 258

    tokens = []
    out = bytearray()
    for _ in range(runs):
        tokens += list(header)
        out += header
        left = 512
        while left:
            symbol = rng.choice(lengths)
            code = rng.choice(distances)
            length = length_values[symbol]
            distance = DISTANCE_BASE[code]
            if rng.random() < 0.4 and length <= left and distance <= len(out):
                tokens.append((length, distance))
                for _ in range(length):
                    out.append(out[-distance])
                left -= length
            else:
                byte = rng.choice(literals)
                tokens.append(byte)
                out.append(byte)
                left -= 1
    position = 0
    spans = []
    for symbol, _, extra in length_runs(literal_lengths + distance_lengths):
        step = {16: 3 + extra, 17: 3 + extra, 18: 11 + extra}.get(symbol, 1)
        spans.append((symbol, position, position + step))
        position += step
    assert any(symbol >= 16 and first < 286 < end for symbol, first, end in spans), "no repeat crosses 286"
    body = dynamic_deflate(tokens, literal_lengths, distance_lengths)
    assert zlib.decompressobj(-15).decompress(body) == bytes(out), "hand-made Deflate differs from zlib"
    return body, len(out)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_inflate_length_repeats(dut):
    env = await orc.make_env(dut, "test_edge_inflate_length_repeats")
    rng = env.rng
    jobs = []
    for crossing in ("zeros", "lengths"):
        for runs in (1, 40):
            body, size = boundary_chunk(rng, runs, crossing)
            jobs.append(env.job(chunks.header(len(body), False) + body, 512 * runs, width=8, codec=CODEC_ZLIB,
                                chunk_limit=size,
                                label=f"repeat of {crossing} across the distance lengths, {runs} runs"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


RUN_HEADER = (1 << 14 | rlev2.code_of(8) << 9 | 511).to_bytes(2, "big")


def run_tokens(rng, out, size, literals, lengths, distances):
    # size more bytes of direct runs of width 8, from the given literals, match lengths and distance codes
    tokens = []
    end = len(out) + size
    while len(out) < end:
        place = len(out) % 514
        if place < 2:
            tokens.append(RUN_HEADER[place])
            out.append(RUN_HEADER[place])
            continue
        left = min(514 - place, end - len(out))
        length = rng.choice(lengths) if lengths else 0
        distance = DISTANCE_BASE[rng.choice(distances)] if distances else 0
        if length and length <= left and distance <= len(out) and rng.random() < 0.5:
            tokens.append((length, distance))
            for _ in range(length):
                out.append(out[-distance])
        else:
            byte = rng.choice(literals)
            tokens.append(byte)
            out.append(byte)
    return tokens


def sparse_code_chunk(rng, runs):
    # Huffman tables that zlib's compressor never sends: one distance code, no distance code, a literal
    # table of the end-of-block code alone, and the shortest table sizes
    literals = list(RUN_HEADER) + rng.sample([value for value in range(256) if value not in RUN_HEADER], 20)
    out = bytearray()
    blocks = []
    share = 514 * runs // 4

    def literal_table(symbols, count=286):
        sizes = [0] * count
        for symbol, size in zip(symbols, balanced_lengths(len(symbols))):
            sizes[symbol] = size
        return sizes

    # matches at distance 1 under a one-code distance table
    tokens = run_tokens(rng, out, share, literals, [3, 10, 258], [0])
    blocks.append(("dynamic", (tokens, literal_table(literals + [256, 257, 264, 285]), [1])))

    # the end-of-block code alone, with no distance code
    blocks.append(("dynamic", ([], [0] * 256 + [1], [0])))

    # literals only, 257 literal lengths and one distance length of 0
    tokens = run_tokens(rng, out, share, literals, [], [])
    blocks.append(("dynamic", (tokens, literal_table(literals + [256], 257), [0])))

    # one distance code at the far end of the table
    tokens = run_tokens(rng, out, share, literals, [3, 258], [16])
    distances = [0] * 17
    distances[16] = 1
    blocks.append(("dynamic", (tokens, literal_table(literals + [256, 257, 285]), distances)))

    # the rest in a fixed-code block
    tokens = run_tokens(rng, out, 514 * runs - len(out), literals, [3, 4, 100, 258], list(range(30)))
    blocks.append(("fixed", tokens))
    body = fixed_deflate(blocks)
    assert zlib.decompressobj(-15).decompress(body) == bytes(out), "hand-made Deflate differs from zlib"
    return body, len(out)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_edge_inflate_sparse_codes(dut):
    env = await orc.make_env(dut, "test_edge_inflate_sparse_codes")
    rng = env.rng
    jobs = []
    for runs in (4, 40):
        body, size = sparse_code_chunk(rng, runs)
        jobs.append(env.job(chunks.header(len(body), False) + body, 512 * runs, width=8, codec=CODEC_ZLIB,
                            chunk_limit=size, label=f"one, none and end-of-block-only code tables, {runs} runs"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


def padded_varint(word, length, high=0):
    # word in length groups of 7 bits, zero groups at the top; high lands above bit 63 in a tenth byte
    out = bytearray()
    for index in range(length):
        group = word >> (7 * index) & 0x7F
        if index == 9:
            group = (word >> 63 & 1) | (high << 1 & 0x7E)
        out.append(group | (0x80 if index < length - 1 else 0))
    return bytes(out)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_varints(dut):
    env = await orc.make_env(dut, "test_edge_varints")
    rng = env.rng
    jobs = []

    # delta runs whose varints carry zero groups at the top or bits above bit 63
    for signed in (False, True):
        stream = b""
        count = 0
        for number in range(40):
            base = rng.getrandbits(rng.choice((5, 20, 40, 63, 64)))
            delta_base = rng.randint(-1000, 1000)
            base_code = rlev2.zigzag(base) if signed else base
            need = max(1, -(-base_code.bit_length() // 7))
            base_bytes = padded_varint(base_code, rng.randint(need, 10), rng.getrandbits(6) if number % 3 else 0)
            step_code = rlev2.zigzag(delta_base)
            need = max(1, -(-step_code.bit_length() // 7))
            step_bytes = padded_varint(step_code, rng.randint(need, 10), rng.getrandbits(6))
            values = rng.choice((1, 2, 3, 17))
            deltas = [rng.getrandbits(6) for _ in range(max(0, values - 2))]
            code = rlev2.code_of(8) if values > 2 else 0
            header = (3 << 14 | code << 9 | (values - 1)).to_bytes(2, "big")
            packed = rlev2.pack_bits(deltas, 8) if values > 2 else b""
            stream += header + base_bytes + step_bytes + packed
            count += values
        jobs.append(env.job(stream, count, signed=signed,
                            label=f"padded varints {'signed' if signed else 'unsigned'}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_edge_abort_after_all(dut):
    env = await orc.make_env(dut, "test_edge_abort_after_all", irq=orc.IRQ_IDLE)
    rng = env.rng
    env.mem.set_latency(read=300)

    def small(label, values=400):
        data, decoded = mixed_stream(rng, values, 32)
        return env.job(data, len(decoded), width=32, label=label)

    jobs = [small(f"before abort-all {number}") for number in range(6)]
    await env.submit_all(jobs)

    async def fetched(count):
        while await env.read(orc.RING_HEAD) < count:
            await ClockCycles(dut.clk, 4)
    await env.watch(fetched(4), 3000, "four jobs fetched")
    await env.write_ok(orc.ABORT, orc.ABORT_ALL)
    for job in jobs:
        job.outcomes = [env.aborted()]
    for job in jobs[4:]:
        job.windows = {orc.WID_RECORD: job.windows[orc.WID_RECORD]}

    # slots handed over after abort-all wait for ENABLE, and an abort marks one of them
    late = [small("late, aborted while it waits"), small("late, run")]
    await env.submit_all(late)
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    await env.wait_idle()
    await env.write_ok(orc.IRQ_STATUS, orc.IRQ_IDLE)
    await env.write_ok(orc.ABORT, late[0].index)
    late[0].outcomes = [env.aborted()]
    late[0].windows = {orc.WID_RECORD: late[0].windows[orc.WID_RECORD]}
    assert await env.read(orc.ABORT_INFO) == 0, "abort of a slot handed over after abort-all flagged as ignored"
    await ClockCycles(dut.clk, 100)
    seen = [await env.read(address) for address in (orc.STATUS, orc.RING_DONE)]
    if seen[1] == late[0].index:
        assert seen[0] & 1 == 0, f"STATUS {seen[0]:#x} reads idle while ring slot {late[0].index} is marked"
    await env.enable()
    for job in late:
        await env.wait_job(job)
        env.check(job)
    await env.finish()

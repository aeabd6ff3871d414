import cocotb
from orcmodel import Err, Mode, Op, chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_mem import BEAT_BYTES
from orc_stim import bounds

MASK64 = rlev2.MASK64
SIGN64 = rlev2.SIGN64
WIDTHS = (8, 16, 32, 64)
LANES = 16


def kind_of(signed):
    return "signed" if signed else "unsigned"


async def run_done(env, jobs):
    # every stream here is legal, so the model must finish each job and write exactly the values given
    # with it: the encoder's values, or the rows that the test selects from them
    await env.run([job for job, _ in jobs], check=False)
    for job, values in jobs:
        expected = job.expected
        assert expected.status == orc.STATUS_DONE, f"model gives {expected.outcomes} for '{job.label}'"
        width = 8 << job.fields["width"]
        packed = b"".join((value & ((1 << width) - 1)).to_bytes(width // 8, "little") for value in values)
        assert expected.output == packed, f"model output of '{job.label}' is not the values the test expects"
        env.check(job)


def joined(pieces):
    # (run bytes, values) pieces as one stream
    return b"".join(bytes(run) for run, _ in pieces), [value for _, values in pieces for value in values]


def encoded_job(env, encoder, label, width=64):
    return env.job(bytes(encoder.data), len(encoder.values), width=width, signed=encoder.signed,
                   label=f"{label} {kind_of(encoder.signed)}"), list(encoder.values)


def signed_jobs(env, build, label):
    # an unsigned and a signed job at 64-bit output, each from build(rng, signed)
    jobs = []
    for signed in (False, True):
        data, values = build(env.rng, signed)
        jobs.append((env.job(data, len(values), signed=signed, label=f"{label} {kind_of(signed)}"), values))
    return jobs


async def run_signed(dut, name, build, label):
    env = await orc.make_env(dut, name)
    await run_done(env, signed_jobs(env, build, label))
    await env.finish()


def patch_entries(patches, patch_width, gap_width=8, longest=255):
    # patches come as (index, patch) pairs in index order. Gaps past the longest take fillers, so no
    # patch may be 0
    entries = []
    previous = 0
    for index, patch in patches:
        gap = index - previous
        while gap > longest:
            entries.append(255 << patch_width)
            gap -= 255
        assert 0 < patch < 1 << patch_width and gap < 1 << gap_width
        entries.append(gap << patch_width | patch)
        previous = index
    return entries


def patched_run(signed, width, base, data, patch_width, patches, gap_width=8, longest=255, base_bytes=None):
    # the run and its values as the specification defines them, for comparison with the model
    entries = patch_entries(patches, patch_width, gap_width, longest)
    run = rlev2.patched_base_run(width, base, data, patch_width, gap_width, entries, base_bytes=base_bytes)
    words = list(data)
    for index, patch in patches:
        words[index] |= patch << width
    words = [(base + word) & MASK64 for word in words]
    return run, [rlev2.to_signed(word) for word in words] if signed else words


def padding(length, signed):
    # short repeats of one and two value bytes that fill exactly length bytes (0 or at least 2)
    encoder = rlev2.Encoder(signed)
    while length:
        if length % 2:
            encoder.short_repeat(0x1234, 3, size=2)
            length -= 3
        else:
            encoder.short_repeat(length & 0x3F, 3 + length % 8, size=1)
            length -= 2
    return bytes(encoder.data), list(encoder.values)


# 64-bit limits in every run type
def limit_runs(signed):
    encoder = rlev2.Encoder(signed)
    if signed:
        limits = [-SIGN64, -SIGN64 + 1, -1, 0, 1, SIGN64 - 2, SIGN64 - 1]
    else:
        limits = [0, 1, SIGN64 - 1, SIGN64, MASK64 - 1, MASK64]
    low, high = limits[0], limits[-1]
    view = rlev2.to_signed if signed else (lambda word: word & MASK64)

    for value in limits:
        encoder.short_repeat(value, 3)
        encoder.short_repeat(value, 10, size=8)
    encoder.direct(limits)
    encoder.direct([high])
    encoder.direct([low])
    encoder.direct((limits * 86)[:512])

    # deltas that wrap through 2^64, at the largest steps and delta bases
    encoder.delta([view(high - 1 + index) for index in range(6)])
    encoder.delta([view(low + 1 - index) for index in range(6)])
    encoder.delta([low, high])
    encoder.delta([high, low, high, low])
    encoder.delta([view(low + SIGN64 - 1), low])
    encoder.delta([view(SIGN64), 0, view(MASK64)])
    encoder.delta([view(step * (SIGN64 - 1)) for step in range(512)], width=0)

    # a delta base of 0 makes every packed delta a rise, also one that wraps
    encoder.delta([high, high, view(high + 1), view(high + 100)])
    encoder.delta([low, low, view(low - 1)])

    # patched runs at both ends, with a 64-bit patch on a narrow width
    spread = [view(low + 1 + index % 7) for index in range(40)] + [high]
    encoder.patched_base(spread, width=8)
    spread = [view(high - index % 5) for index in range(30)] + [view(high - (1 << 62))]
    encoder.patched_base(spread, width=8)
    return encoder


# direct runs at every width code
def direct_codes(rng, signed, count):
    encoder = rlev2.Encoder(signed)
    for width in rlev2.WIDTHS:
        top = (1 << width) - 1
        pattern = int("01" * 32, 2) & top
        codes = [top, 0, pattern, top ^ pattern, 1, top - 1]
        codes += [rng.getrandbits(width) for _ in range(count - len(codes))]
        values = [rlev2.unzigzag(code) if signed else code for code in codes[:count]]
        encoder.direct(values, width=width)
    return encoder


def narrow_direct_codes(rng, signed, output_width):
    # the widest values each output width can hold, at every width code that fits it
    encoder = rlev2.Encoder(signed)
    for width in rlev2.WIDTHS:
        if width > output_width:
            break
        top = (1 << width) - 1
        codes = [top, rng.getrandbits(width), 0] + [rng.getrandbits(width) for _ in range(2 + width % 13)]
        encoder.direct([rlev2.unzigzag(code) if signed else code for code in codes], width=width)
    return encoder


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_values(dut):
    env = await orc.make_env(dut, "test_rle_limits_values")
    jobs = []
    for signed in (False, True):
        jobs.append(encoded_job(env, limit_runs(signed), "64-bit limits"))

        # patched runs built field by field at the sign-magnitude extremes of an eight-byte base
        for base in (SIGN64 - 1, -(SIGN64 - 1)):
            data = [MASK64, 0, SIGN64, SIGN64 - 1] + [env.rng.getrandbits(64) for _ in range(28)]
            run, values = patched_run(signed, 64, base, data, 1, [], gap_width=1, base_bytes=8)
            jobs.append((env.job(run, len(data), signed=signed, label=f"base {base} {kind_of(signed)}"), values))

        # every base byte count at its extremes, with a sign bit over a zero magnitude as well
        pieces = []
        for size in range(1, 9):
            largest = (1 << (8 * size - 1)) - 1
            for base in (largest, -largest, 1, -1, None):
                data = [env.rng.getrandbits(8) for _ in range(20)]
                patches = [(env.rng.randrange(20), env.rng.getrandbits(12) | 1)]
                run, run_values = patched_run(signed, 8, base or 0, data, 12, patches, gap_width=5, base_bytes=size)
                run = bytearray(run)
                run[4] |= 0x80 if base is None else 0
                pieces.append((run, run_values))
        data, values = joined(pieces)
        jobs.append((env.job(data, len(values), signed=signed, label=f"base bytes 1 to 8 {kind_of(signed)}"), values))

        # the limits of each narrower output width through a patched run
        for width in WIDTHS[:-1]:
            low, high = bounds(width, signed)
            spread = [low + index % 5 for index in range(40)]
            spread[37] = high
            encoder = rlev2.Encoder(signed)
            encoder.patched_base(spread, width=4)
            encoder.direct([low, high])
            jobs.append(encoded_job(env, encoder, f"patched limits w{width}", width))

        # every direct width code, then the codes that fit each output width
        for count in (37, 512):
            jobs.append(encoded_job(env, direct_codes(env.rng, signed, count), f"every width code x{count}"))
        for width in WIDTHS[:-1]:
            encoder = narrow_direct_codes(env.rng, signed, width)
            jobs.append(encoded_job(env, encoder, f"width codes to w{width}", width))
    await run_done(env, jobs)
    await env.finish()


# runs of 1 to 512 values around the lane groups
COUNTS = (1, 2, 15, 16, 17, 31, 32, 33, 255, 256, 257, 496, 497, 511, 512)


def count_runs(rng, signed):
    encoder = rlev2.Encoder(signed)
    low, high = (-(1 << 40), 1 << 40) if signed else (1 << 40, 1 << 41)
    for count in COUNTS:
        encoder.direct([rng.randint(low, high) for _ in range(count)])
        start = rng.randint(low, high)
        values = [start]
        direction = rng.choice((1, -1))
        for _ in range(count - 1):
            values.append(values[-1] + direction * rng.getrandbits(rng.choice((3, 9, 20))))
        encoder.delta(values)
        step = rng.randint(-(1 << 30), 1 << 30)
        encoder.delta([start + step * index for index in range(count)], width=0)
    for count in range(3, 11):
        encoder.short_repeat(rng.randint(low, high), count)
    pieces = [(encoder.data, encoder.values)]

    # patched runs patched at the first, middle and last index
    for count in COUNTS:
        data = [rng.getrandbits(6) for _ in range(count)]
        patches = [(index, rng.getrandbits(20) | 1) for index in sorted({0, count // 2, count - 1})]
        pieces.append(patched_run(signed, 6, rng.randint(-(1 << 40), 1 << 40), data, 20, patches))
    return joined(pieces)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_run_counts(dut):
    await run_signed(dut, "test_rle_limits_run_counts", count_runs, "run counts")


# runs that end on, one past and one short of a beat or a chunk end
def edge_samples(rng, signed):
    samples = []

    def sample(build):
        encoder = rlev2.Encoder(signed)
        build(encoder)
        samples.append((bytes(encoder.data), list(encoder.values)))

    top = SIGN64 - 1 if signed else MASK64
    sample(lambda encoder: encoder.short_repeat(top, 10))
    sample(lambda encoder: encoder.short_repeat(1, 3))
    sample(lambda encoder: encoder.direct([top, 0, top]))
    sample(lambda encoder: encoder.direct([-rng.getrandbits(1) if signed else rng.getrandbits(1)
                                           for _ in range(512)], width=1))
    sample(lambda encoder: encoder.direct([rng.getrandbits(20) for _ in range(40)], width=24))
    sample(lambda encoder: encoder.delta([-SIGN64, 0, -SIGN64] if signed else [SIGN64, 0, SIGN64], width=0))
    sample(lambda encoder: encoder.delta(sorted(rng.getrandbits(12) for _ in range(512))))
    sample(lambda encoder: encoder.delta([7]))
    for count, widest in ((100, 56), (512, 56), (33, 24)):
        data = [rng.getrandbits(8) for _ in range(count)]
        patches = [(index, rng.getrandbits(widest) | 1) for index in sorted({3, count // 3, count - 1})]
        samples.append(patched_run(signed, 8, -5, data, widest, patches))
    return samples


def edge_placements(samples):
    # each sample ends on a beat end, one byte past it and one byte short of it, and starts on a
    # beat's last byte
    return [(run, run_values, target) for run, run_values in samples
            for target in (0, 1, BEAT_BYTES - 1, BEAT_BYTES - 1 + len(run))]


def placed_stream(placements, signed):
    # each run ends at its target offset modulo 64, after padding of at least two bytes
    data = bytearray()
    values = []
    ends = []
    for run, run_values, target in placements:
        length = (target - len(data) - len(run)) % BEAT_BYTES
        if length < 2:
            length += BEAT_BYTES
        pad, pad_values = padding(length, signed)
        data += pad + run
        values += pad_values + run_values
        ends.append(len(data))
    return bytes(data), values, ends


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_beat_edges(dut):
    env = await orc.make_env(dut, "test_rle_limits_beat_edges")
    jobs = []
    for signed in (False, True):
        kind = kind_of(signed)
        data, values, ends = placed_stream(edge_placements(edge_samples(env.rng, signed)), signed)
        count = len(values)

        # codec none, the stream on and off the memory beats
        for offset in (0, 1, BEAT_BYTES - 1):
            address = env.allocate(len(data) + 2 * BEAT_BYTES, align=BEAT_BYTES) + offset
            jobs.append((env.job(data, count, signed=signed, stream_addr=address,
                                 label=f"beat edges {kind}, stream at +{offset}"), values))

        # stored and compressed chunks that end with a run, one byte past it and one byte short
        for name, chunk, step in (("stored", chunks.STORED, 1), ("compressed", chunks.ZLIB, 3)):
            for shift in (0, 1, -1):
                cuts = sorted({end + shift for end in ends[::step] if 0 < end + shift < len(data)})
                plan = [(high - low, chunk) for low, high in zip([0] + cuts, cuts + [len(data)])]
                jobs.append((env.job(chunks.frame(data, plan), count, signed=signed, codec=CODEC_ZLIB,
                                     label=f"{name} chunks at run ends {shift:+d} {kind}"), values))
    await run_done(env, jobs)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_edge_faults(dut):
    env = await orc.make_env(dut, "test_rle_limits_edge_faults")
    jobs = []

    # each edge run alone at 16-bit output, so that a value too wide ends the job at its header
    for signed in (False, True):
        low, high = bounds(16, signed)
        for placement in edge_placements(edge_samples(env.rng, signed)):
            data, values, _ = placed_stream([placement], signed)
            start = len(data) - len(placement[0])
            code = Err.NONE if all(low <= value <= high for value in values) else Err.DEC_WIDTH
            label = f"{kind_of(signed)} run of {len(placement[0])} bytes at {start % BEAT_BYTES} in a beat, w16"
            jobs.append((env.job(data, len(values), width=16, signed=signed, label=label), code))
            stream = chunks.frame_stored(data, [start, len(placement[0])])
            jobs.append((env.job(stream, len(values), width=16, signed=signed, codec=CODEC_ZLIB,
                                 label=f"{label}, first in its chunk"), code))
    await env.run([job for job, _ in jobs], check=False)
    for job, code in jobs:
        assert job.expected.code == code, f"model gives {job.expected.outcomes} for '{job.label}'"
        env.check(job)
    await env.finish()


# patch lists and ten-byte varints that start on every byte of a beat
def offset_placements(rng, signed):
    placements = []
    for offset in range(BEAT_BYTES):
        for patch_width in (56, 32):
            data = [rng.getrandbits(8) for _ in range(40)]
            patches = [(index, rng.getrandbits(patch_width) | 1) for index in sorted(rng.sample(range(40), 31))]
            base = rng.randint(-1000, 1000)
            run, run_values = patched_run(signed, 8, base, data, patch_width, patches)
            placements.append((run, run_values, offset + 31 * (patch_width + 8) // 8))

        # a base and a delta base of at least 2^62 in magnitude take ten varint bytes each
        first = (-SIGN64 if signed else SIGN64) + rng.getrandbits(20)
        step = (1 << 62) + rng.getrandbits(20)
        direction = 1 if signed else -1
        sequence = [first, first + direction * step]
        for _ in range(rng.randint(1, 30)):
            sequence.append(sequence[-1] + direction * rng.getrandbits(7))
        encoder = rlev2.Encoder(signed)
        encoder.delta(sequence)
        placements.append((bytes(encoder.data), sequence, offset - 2 + len(encoder.data)))
    return placements


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_offsets(dut):
    env = await orc.make_env(dut, "test_rle_limits_offsets")
    jobs = signed_jobs(env, lambda rng, signed: placed_stream(offset_placements(rng, signed), signed)[:2],
                       "list and varint offsets")
    await run_done(env, jobs)

    # the same streams again with the read data arriving in bursts and gaps
    env.mem.set_latency(read=40, read_jitter=120, write=40, write_jitter=200)
    env.mem.set_stall(ar=0.3, r=0.3, aw=0.3, w=0.3, b=0.3)
    env.mem.read_interleave = True
    again = [(env.job(job.stream, job.fields["count"], signed=job.fields["signed"], label=f"{job.label}, stalled"),
              values) for job, values in jobs]
    await run_done(env, again)
    await env.finish()


# long mixes of short runs with long delta and patched runs
def mixed_runs(rng, signed, width, total):
    low, high = bounds(width, signed)
    data_width, patch_width = {8: (1, 4), 16: (3, 8), 32: (7, 20), 64: (15, 40)}[width]
    runs = bytearray()
    values = []

    def clamp(value):
        return max(low, min(high, value))

    def emit(build):
        encoder = rlev2.Encoder(signed)
        build(encoder)
        runs.extend(encoder.data)
        values.extend(encoder.values)

    def patched(count, spread):
        base = rng.randint(low // 2, 0)
        data = [rng.getrandbits(data_width) for _ in range(count)]
        patches = [(index, rng.getrandbits(patch_width) | 1) for index in sorted(rng.sample(range(count), spread))]
        run, run_values = patched_run(signed, data_width, base, data, patch_width, patches)
        runs.extend(run)
        values.extend(run_values)

    while len(values) < total:
        for _ in range(rng.randint(20, 60)):
            shape = rng.randrange(5)
            if shape == 0:
                emit(lambda encoder: encoder.short_repeat(rng.randint(low, high), rng.randint(3, 10)))
            elif shape == 1:
                emit(lambda encoder: encoder.direct([rng.randint(low, high) for _ in range(rng.randint(1, 3))]))
            elif shape == 2:
                start = rng.randint(low, high)
                emit(lambda encoder: encoder.delta([start, clamp(start + rng.randint(-9, 9))][:rng.randint(1, 2)]))
            elif shape == 3:
                start = rng.randint(low // 2, high // 2)
                emit(lambda encoder: encoder.delta([start + index for index in range(rng.randint(3, 5))]))
            else:
                patched(rng.randint(1, 4), 1)
        if rng.random() < 0.5:
            start = rng.randint(low // 2, high // 2)
            step_bits = max(1, width // 2 - 10)
            sequence = [start]
            for _ in range(511):
                sequence.append(clamp(sequence[-1] + rng.getrandbits(step_bits)))
            emit(lambda encoder: encoder.delta(sequence))
        else:
            patched(512, rng.randint(1, 20))
    return bytes(runs), values


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_mixed(dut):
    env = await orc.make_env(dut, "test_rle_limits_mixed")
    jobs = []
    for width, signed in ((64, True), (32, False), (16, True), (8, False)):
        data, values = mixed_runs(env.rng, signed, width, 8000)
        jobs.append((env.job(data, len(values), width=width, signed=signed,
                             label=f"mixed runs w{width} {kind_of(signed)}"), values))
    await run_done(env, jobs)
    await env.finish()


# patches in the last lane group of a run
TAIL_COUNTS = (16, 17, 32, 33, 257, 497, 511, 512)
# data width and patch width: entries of up to 40 bits and above, patches that pass bit 63
TAIL_WIDTHS = ((8, 32), (8, 56), (16, 48), (2, 24), (40, 24), (48, 24), (1, 1))


def tail_patch_sets(rng, count, patch_width):
    last = (count - 1) // LANES * LANES

    def patch():
        return rng.getrandbits(patch_width) | 1

    sets = [
        [(index, patch()) for index in range(last, count)],
        [(count - 1, patch())],
        sorted({(index, patch()) for index in {max(last - 1, 0), last, count - 1}}),
    ]
    if count > 2 * 255:
        # gaps of exactly 255, as fillers followed by a gap of 0 (odd sets) and as patches
        sets += [[(index, patch()) for index in sorted({255, 510, count - 1})] for _ in range(2)]

    # a full list of 31 entries whose tail fills the last group
    indices = sorted(set(range(LANES - 1, last, LANES)) | set(range(last, count)))
    while len(patch_entries([(index, 1) for index in indices], patch_width, longest=254)) > 31:
        indices.pop(0)
    sets.append([(index, patch()) for index in indices])
    return sets


def tail_runs(rng, data_width, patch_width, signed):
    pieces = []
    for count in TAIL_COUNTS:
        for number, patches in enumerate(tail_patch_sets(rng, count, patch_width)):
            base = rng.choice((0, -1, SIGN64 - 1, -(SIGN64 - 1), rng.randint(-1000, 1000)))
            data = [rng.getrandbits(data_width) for _ in range(count)]
            pieces.append(patched_run(signed, data_width, base, data, patch_width, patches,
                                      longest=254 if number % 2 else 255))
    return joined(pieces)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_patched_tail(dut):
    env = await orc.make_env(dut, "test_rle_limits_patched_tail")
    jobs = []
    for number, (data_width, patch_width) in enumerate(TAIL_WIDTHS):
        signed = bool(number % 2)
        data, values = tail_runs(env.rng, data_width, patch_width, signed)
        jobs.append((env.job(data, len(values), signed=signed,
                             label=f"last-group patches, data {data_width} patch {patch_width} {kind_of(signed)}"),
                     values))
    await run_done(env, jobs)
    await env.finish()


# every patch width code against every gap width
def patch_width_runs(rng, signed):
    pieces = []
    number = 0
    for patch_width in rlev2.WIDTHS:
        for gap_width in range(1, 9):
            if patch_width + gap_width > 64:
                continue
            data_width = rlev2.WIDTHS[number * 7 % len(rlev2.WIDTHS)]
            number += 1
            count = rng.randint(2, 40)
            index = rng.randrange(min(count, 1 << gap_width))
            patches = []
            while index < count and len(patches) < 31:
                patches.append((index, rng.randint(1, (1 << patch_width) - 1)))
                index += rng.randint(1, (1 << gap_width) - 1 if gap_width < 8 else 254)
            base = rng.randint(-(1 << 20), 1 << 20)
            data = [rng.getrandbits(data_width) for _ in range(count)]
            pieces.append(patched_run(signed, data_width, base, data, patch_width, patches, gap_width))
    return joined(pieces)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_patch_widths(dut):
    await run_signed(dut, "test_rle_limits_patch_widths", patch_width_runs, "patch and gap widths")


# the predicate at the bounds of every output width
def selected(signed, op, value, bound):
    view = rlev2.to_signed if signed else (lambda word: word & MASK64)
    value, bound = view(value), view(bound)
    return {Op.LT: value < bound, Op.LE: value <= bound, Op.GT: value > bound, Op.GE: value >= bound,
            Op.EQ: value == bound, Op.NE: value != bound}[op]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rle_limits_predicate(dut):
    env = await orc.make_env(dut, "test_rle_limits_predicate")
    assert env.flt_enable and orc.FILTER_BUILT, "the predicate tests need a build with the filter"
    jobs = []
    for width in WIDTHS:
        for signed in (False, True):
            kind = kind_of(signed)
            low, high = bounds(width, signed)
            mask = (1 << width) - 1
            encoder = rlev2.Encoder(signed)
            encoder.direct([low, low + 1, 0, 1, high - 1, high] + [env.rng.randint(low, high) for _ in range(20)])
            encoder.short_repeat(low, 3)
            encoder.short_repeat(high, 10)
            encoder.delta([low, high])
            encoder.delta([high, high - 1, high - 2], width=0)
            values = list(encoder.values)

            # bounds at the limits, crossed, and as the other signedness reads them
            cases = [(Op.GE, low, Op.LE, high), (Op.GT, low, Op.LT, high), (Op.EQ, low, Op.LE, high),
                     (Op.GE, low, Op.EQ, high), (Op.LE, low, Op.GE, low), (Op.GE, high, Op.LE, high),
                     (Op.GE, high, Op.LE, low), (Op.GT, high, Op.LT, low), (Op.NE, low, Op.NE, high),
                     (Op.GE, low & mask, Op.LE, high), (Op.LE, MASK64, Op.GE, SIGN64),
                     (Op.LT, SIGN64, Op.GT, MASK64), (Op.GE, -1, Op.NE, high + 1)]
            for op_a, bound_a, op_b, bound_b in cases:
                job = env.job(bytes(encoder.data), len(values), width=width, signed=signed, mode=Mode.PRED,
                              op_a=op_a, bound_a=bound_a, op_b=op_b, bound_b=bound_b, bmo_enable=True,
                              label=f"w{width} {kind} {op_a.name} {bound_a:#x} {op_b.name} {bound_b:#x}")
                rows = [value for value in values
                        if selected(signed, op_a, value, bound_a) and selected(signed, op_b, value, bound_b)]
                jobs.append((job, rows))
    await run_done(env, jobs)
    await env.finish()

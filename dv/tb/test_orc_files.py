import os
import random
import zlib
from collections import Counter

import cocotb
from orcmodel import RunType, rlev2

import orc_env as orc
import orc_file
from orc_env import CODEC_NONE, CODEC_ZLIB

try:
    import pyarrow
    import pyarrow.orc
    IMPORT_ERROR = None
except ImportError as error:
    pyarrow = None
    IMPORT_ERROR = error

ROWS = 3000
# the writer takes only multiples of its 64 KiB memory block as compression block size
BLOCK_SIZES = (64 * 1024, 128 * 1024, 256 * 1024)
COLUMN = "x"

# arrow type, ORC type kind and output width
TYPES = (("int16", orc_file.KIND_SHORT, 16), ("int32", orc_file.KIND_INT, 32), ("int64", orc_file.KIND_LONG, 64))


def settings():
    yield "uncompressed", BLOCK_SIZES[0]
    for size in BLOCK_SIZES:
        yield "zlib", size


def signed_range(bits):
    return -(1 << (bits - 1)), (1 << (bits - 1)) - 1


# value patterns
def repeat_values(rng, rows, bits):
    # stretches of 3 to 10 rows go out as short repeats, longer ones as fixed deltas of 0
    values = []
    while len(values) < rows:
        low, high = signed_range(rng.choice([size for size in (4, 8, 16, 24, 40, 64) if size <= bits]))
        length = rng.randint(3, 10) if rng.random() < 0.9 else rng.randint(11, 60)
        values += [rng.randint(low, high)] * length
    return values[:rows]


def delta_values(rng, rows, bits):
    # arithmetic stretches of one direction, so that every 512-row window is monotonic and the
    # stretches of constant step give fixed deltas
    low, high = signed_range(bits)
    largest = (high - low) // (2 * rows)
    rising = rng.random() < 0.5
    value = low // 2 if rising else high // 2
    values = []
    while len(values) < rows:
        step = rng.randint(1, max(1, largest >> rng.choice((0, 0, 4, 8))))
        jitter = rng.random() < 0.3
        for _ in range(rng.randint(100, 700)):
            values.append(value)
            value += (rng.randint(1, step) if jitter else step) * (1 if rising else -1)
    return values[:rows]


def direct_values(rng, rows, bits):
    values = []
    while len(values) < rows:
        low, high = signed_range(rng.choice([size for size in (6, 9, 12, 16, 21, 32, 45, 64) if size <= bits]))
        values += [rng.randint(low, high) for _ in range(512)]
    return values[:rows]


def patched_values(rng, rows, bits):
    # outliers lie above the small values, because an outlier that becomes the run's minimum
    # makes the writer fall back to direct. Every other window holds two outliers more than
    # 255 rows apart, which the writer must bridge with a filler entry.
    high = signed_range(bits)[1]
    values = []
    while len(values) < rows:
        window = [rng.randint(-60, 60) for _ in range(512)]
        if len(values) // 512 % 2 == 0:
            places = [index for index in range(512) if rng.random() < 0.03]
        else:
            first = rng.randint(0, 100)
            places = [first, first + rng.randint(256, 400)]
        for index in places:
            window[index] = rng.randint(high >> 2, high)
        values += window
    return values[:rows]


def palette_values(rng, rows, bits):
    # wide values from a small set, so that zlib shrinks a stream of more than one block
    palette = [rng.randint(*signed_range(bits)) for _ in range(64)]
    return [rng.choice(palette) for _ in range(rows)]


PATTERNS = {
    RunType.SHORT_REPEAT: repeat_values,
    RunType.DELTA: delta_values,
    RunType.DIRECT: direct_values,
    RunType.PATCHED_BASE: patched_values,
}


def packed(values, width):
    mask = (1 << width) - 1
    return b"".join((value & mask).to_bytes(width // 8, "little") for value in values)


# files
def write_file(path, values, arrow_type, compression, block_size):
    table = pyarrow.table({COLUMN: pyarrow.array(values, type=arrow_type)})
    pyarrow.orc.write_table(table, path, file_version="0.12", compression=compression,
                            compression_block_size=block_size)
    with open(path, "rb") as handle:
        return handle.read()


def data_streams(data, kind, rows):
    tail = orc_file.read_tail(data)
    assert tail.version == (0, 12), f"file version {tail.version}, RLEv2 needs 0.12"
    assert tail.compression in (orc_file.COMPRESSION_NONE, orc_file.COMPRESSION_ZLIB), \
        f"compression {orc_file.COMPRESSION_NAMES[tail.compression]}"
    assert tail.rows == rows, f"footer holds {tail.rows} rows, {rows} written"
    column = tail.column(COLUMN)
    assert tail.types[column].kind == kind, f"column type kind {tail.types[column].kind}, expected {kind}"
    found = []
    for stripe in tail.stripes:
        assert stripe.encodings[column] == orc_file.ENCODING_DIRECT_V2, \
            f"stripe at {stripe.offset} encodes the column as kind {stripe.encodings[column]}, not DIRECT_V2"
        stream = stripe.stream(column, orc_file.STREAM_DATA)
        assert stream is not None, f"stripe at {stripe.offset} has no DATA stream for column {column}"
        found.append((stripe.rows, orc_file.stream_bytes(data, stream)))
    assert sum(count for count, _ in found) == rows
    return tail, found


def run_kinds(decoded):
    result = rlev2.decode(decoded, True)
    assert result.ok, f"model decoder rejects the writer's stream: {result.error}"
    return Counter(run.kind for run in result.runs)


async def run_files(dut, name, files):
    assert pyarrow is not None, f"pyarrow cannot be imported ({IMPORT_ERROR})"
    env = await orc.make_env(dut, name)
    dut._log.info(f"pyarrow {pyarrow.__version__}")
    folder = os.getcwd()
    jobs = []
    for label, values, (arrow_type, kind, width), compression, block_size, wanted in files:
        path = os.path.join(folder, f"{label}.orc")
        data = write_file(path, values, getattr(pyarrow, arrow_type)(), compression, block_size)
        tail, streams = data_streams(data, kind, len(values))
        kinds = Counter()
        first = 0
        for number, (rows, stream) in enumerate(streams):
            decoded = orc_file.decompress(stream, tail.compression, tail.block_size)
            kinds += run_kinds(decoded)
            codec = CODEC_ZLIB if tail.compression == orc_file.COMPRESSION_ZLIB else CODEC_NONE
            job = env.job(stream, rows, width=width, signed=True, codec=codec,
                          chunk_limit=tail.block_size if codec == CODEC_ZLIB else None,
                          label=f"{label} stripe {number}")
            job.written = packed(values[first:first + rows], width)
            first += rows
            jobs.append(job)
        summary = ", ".join(f"{item.name} {count}" for item, count in sorted(kinds.items()))
        dut._log.info(f"{label}: {len(data)} bytes, {len(streams)} stripes, "
                      f"DATA {sum(len(stream) for _, stream in streams)} bytes, runs {summary}")
        assert kinds[wanted] > 0, f"{label}: the writer chose no {wanted.name} run ({summary})"

    await env.run(jobs, check=False)
    for job in jobs:
        assert job.expected.status == orc.STATUS_DONE, f"model gives {job.expected.outcomes} for '{job.label}'"
        assert job.expected.output == job.written, f"model output of '{job.label}' differs from the values written"
        env.check(job)
        seen = env.mem.memory.read(job.fields["out_addr"], len(job.written))
        assert seen == job.written, f"block output of '{job.label}' differs from the values written"
    await env.finish()


async def run_pattern(dut, wanted):
    name = f"test_orc_{wanted.name.lower()}"
    rng = random.Random(zlib.crc32(name.encode()))
    files = []
    for arrow_type, kind, width in TYPES:
        values = PATTERNS[wanted](rng, ROWS, width)
        for compression, block_size in settings():
            label = f"{wanted.name.lower()}_{arrow_type}_{compression}_{block_size // 1024}k"
            files.append((label, values, (arrow_type, kind, width), compression, block_size, wanted))
    await run_files(dut, name, files)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_orc_short_repeat(dut):
    await run_pattern(dut, RunType.SHORT_REPEAT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_orc_delta(dut):
    await run_pattern(dut, RunType.DELTA)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_orc_direct(dut):
    await run_pattern(dut, RunType.DIRECT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_orc_patched_base(dut):
    await run_pattern(dut, RunType.PATCHED_BASE)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_orc_several_blocks(dut):
    # 9,000 values of 64 bits fill more than one 64 KiB block, so the first chunk inflates to
    # exactly the chunk-size limit. A 128 KiB block would give the same single chunk as 256 KiB.
    rng = random.Random(zlib.crc32(b"test_orc_several_blocks"))
    values = palette_values(rng, 9000, 64)
    files = [(f"palette_int64_{compression}_{block_size // 1024}k", values, TYPES[2], compression, block_size,
              RunType.DIRECT) for compression, block_size in settings() if block_size != 128 * 1024]
    await run_files(dut, "test_orc_several_blocks", files)

import cocotb
from orcmodel import Err, Mode, Op, chunks

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_BITMAP, WID_OUTPUT
from orc_mem import PAGE_BYTES
from orc_stim import mixed_stream

TOP = 1 << 40
GIB4 = 1 << 32
CAPACITY_MAX = 0xFFFF_FFFF


def expect(job, code=Err.NONE):
    codes = set().union(*(outcome.codes for outcome in job.expected.outcomes))
    assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


def zlib_framed(rng, data):
    cut = rng.randrange(len(data) // 4, len(data))
    return chunks.frame(data, [(cut, chunks.ZLIB), (len(data) - cut, chunks.STORED)])


def window_end(job, ident):
    window = job.windows[ident]
    return window.address + window.length


async def run_alone(env, jobs):
    # jobs whose windows end at 2^40 share the top of the address space, so each runs alone
    for job in jobs:
        await env.run([job])
        written = [len(job.kept.get(ident, ())) for ident in (WID_OUTPUT, WID_BITMAP)]
        env.dut._log.info("'%s': %s, output pages written %d, bitmap pages written %d", job.label,
                          orc.describe_record(job.record), *written)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_window_large_output(dut):
    env = await orc.make_env(dut, "test_window_large_output")
    filtered = env.flt_enable and orc.FILTER_BUILT
    rng = env.rng
    jobs = []

    # capacity at its largest multiple of 64, ending exactly at 2^40
    data, values = mixed_stream(rng, 700, 32)
    capacity = CAPACITY_MAX & ~0x3F
    jobs.append(env.job(data, len(values), width=32, capacity=capacity, out_addr=TOP - capacity,
                        label="capacity 2^32 - 64 ending at 2^40"))

    # capacity 2^32 - 1 ending one byte below 2^40, zlib stream in the last page of the space
    data, values = mixed_stream(rng, 900, 16, signed=True)
    stream = zlib_framed(rng, data)
    jobs.append(env.job(stream, len(values), width=16, signed=True, codec=CODEC_ZLIB, capacity=CAPACITY_MAX,
                        out_addr=TOP - GIB4, stream_addr=TOP - PAGE_BYTES - len(stream) - 5,
                        label="capacity 2^32 - 1 ending one byte below 2^40, zlib"))

    # output and stream starting just below a 4 GiB boundary, record in the last beat of the space
    data, values = mixed_stream(rng, 600, 64)
    jobs.append(env.job(data, len(values), width=64, capacity=CAPACITY_MAX, out_addr=0xA7 * GIB4 - 64,
                        stream_addr=0xB3 * GIB4 - 37, record_addr=TOP - 64,
                        label="capacity 2^32 - 1 from one beat below a 4 GiB boundary"))
    data, values = mixed_stream(rng, 1200, 8)
    stream = zlib_framed(rng, data)
    jobs.append(env.job(stream, len(values), width=8, codec=CODEC_ZLIB, capacity=CAPACITY_MAX - 1,
                        out_addr=0xC1 * GIB4 - 128, stream_addr=0xC1 * GIB4 - 1, record_addr=0xC2 * GIB4 - 64,
                        label="capacity 2^32 - 2 and a zlib stream across the same 4 GiB boundary"))

    # bitmap-out ending exactly at 2^40 beside an output window of the largest capacity
    if filtered:
        data, values = mixed_stream(rng, 1024, 32)
        jobs.append(env.job(data, len(values), width=32, capacity=CAPACITY_MAX, out_addr=0xD9 * GIB4 - 192,
                            mode=Mode.PRED, bmo_enable=True, bmo_addr=TOP - 128, op_a=Op.NE,
                            bound_a=values[3], op_b=Op.GE, bound_b=0,
                            label="bitmap-out of 1024 rows ending at 2^40, capacity 2^32 - 1"))
    await run_alone(env, jobs)

    for job in jobs:
        expect(job)
    assert window_end(jobs[0], WID_OUTPUT) == TOP
    if filtered:
        assert window_end(jobs[-1], WID_BITMAP) == TOP
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_window_large_bitmaps(dut):
    env = await orc.make_env(dut, "test_window_large_bitmaps")
    if not (env.flt_enable and orc.FILTER_BUILT):
        raise AssertionError("this build has no filter, so no bitmap window is legal")
    rng = env.rng
    jobs = []

    # counts near 2^32 give bitmap windows of up to 2^29 bytes; the streams end long before the
    # count, so every job ends with DEC_COUNT_SHORT, after enough rows for whole bitmap bursts
    def add(label, rows, count, width=16, **fields):
        data, values = mixed_stream(rng, rows, width)
        stream = zlib_framed(rng, data) if fields.get("codec") == CODEC_ZLIB else data
        fields.setdefault("capacity", CAPACITY_MAX)
        if "op_a" not in fields:
            fields.update(op_a=Op.GT, bound_a=values[rows // 3], op_b=Op.NE, bound_b=values[5])
        jobs.append(env.job(stream, count, width=width, label=label, **fields))

    top_bitmap = (CAPACITY_MAX + 7) // 8
    add("bitmap-out of count 2^32 - 1 ending at 2^40", 6000, CAPACITY_MAX, mode=Mode.PRED, bmo_enable=True,
        bmo_addr=TOP - top_bitmap, out_addr=0xE1 * GIB4 - 64)
    add("bitmap-out of count 2^32 - 8 ending one byte below 2^40, rows in a partial byte", 9001, CAPACITY_MAX - 7,
        mode=Mode.PRED, bmo_enable=True, bmo_addr=TOP - top_bitmap, out_addr=0xE2 * GIB4 - 64)
    add("bitmap-in of count 2^32 - 8 from one beat below a 4 GiB boundary", 2003, CAPACITY_MAX - 7,
        mode=Mode.BITMAP, bmi_addr=0xE3 * GIB4 - 64, bitmap_in=rng.randbytes(260), out_addr=0xE4 * GIB4 - 128)
    add("bitmap-in ending at 2^40, zlib", 5000, CAPACITY_MAX, codec=CODEC_ZLIB,
        mode=Mode.BITMAP, bmi_addr=TOP - top_bitmap, bitmap_in=rng.randbytes(630), out_addr=0xE5 * GIB4)
    add("both bitmaps of count 2^32 - 15 across 4 GiB boundaries", 12003, CAPACITY_MAX - 14, width=32,
        mode=Mode.PRED_BITMAP, bmi_addr=0xE6 * GIB4 - 128, bmo_addr=0xE7 * GIB4 - 64,
        bitmap_in=rng.randbytes(1510), out_addr=0xE8 * GIB4 - 192)
    add("bitmap-in ending at 2^40, bitmap-out 4 GiB below it, capacity 2^32 - 64", 5000, CAPACITY_MAX,
        width=64, mode=Mode.PRED_BITMAP, bmi_addr=TOP - top_bitmap, bmo_addr=TOP - GIB4 - top_bitmap,
        bitmap_in=bytes([0xFF]) * 626, capacity=CAPACITY_MAX & ~0x3F, out_addr=TOP - 3 * GIB4)
    await run_alone(env, jobs)

    for job in jobs:
        expect(job, Err.DEC_COUNT_SHORT)
        assert job.descriptor.bitmap_len >= top_bitmap - 1
    await env.finish()

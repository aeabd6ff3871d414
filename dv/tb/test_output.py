import cocotb
from orcmodel import Err, chunks

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import direct_stream, repeat_stream

TOP = 1 << 40


def expect_code(job, code):
    assert job.expected.record.code == code, \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_output_window(dut):
    env = await orc.make_env(dut, "test_output_window")
    jobs = []
    for width in (8, 16, 32, 64):
        size = width // 8
        for count in (1, 63, 64 // size + 1, 3000 // size + 5):
            stream, values = direct_stream(env.rng, count, width, bits=width - 1)
            full = count * size
            jobs.append(env.job(stream, count, width=width, capacity=full, label=f"w{width} x{count} full"))
            short = env.job(stream, count, width=width, capacity=full - 1, label=f"w{width} x{count} short")
            jobs.append(short)
            jobs.append(env.job(stream, count, width=width, capacity=full + 100,
                                label=f"w{width} x{count} spare"))
    # output across 4 KiB pages and past one burst
    stream, values = repeat_stream(env.rng, 900, 64)
    page = env.allocate(len(values) * 8 + 8192, align=4096)
    jobs.append(env.job(stream, len(values), width=64, out_addr=page + 4096 - 128, label="4 KiB crossing"))
    stream, values = direct_stream(env.rng, 5000, 16)
    jobs.append(env.job(stream, len(values), width=16, out_addr=env.allocate(10240, align=4096) + 64,
                        label="many bursts"))
    await env.run(jobs)
    for job in jobs:
        if "short" in job.label:
            expect_code(job, Err.OUT_OVERFLOW)
        else:
            expect_code(job, Err.NONE)
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_desc_checks(dut):
    env = await orc.make_env(dut, "test_desc_checks")
    stream, values = direct_stream(env.rng, 40, 32)
    count = len(values)
    jobs = []

    def job(label, code, **fields):
        fields.setdefault("width", 32)
        new = env.job(stream, fields.pop("count", count), label=label, **fields)
        jobs.append((new, code))
        return new

    # each check, then the order between them
    job("codec 2", Err.DESC_CODEC, codec=2)
    job("codec 3", Err.DESC_CODEC, codec=3, chunk_limit=0)
    job("chunk limit 0", Err.DESC_CHUNK_LIMIT, codec=CODEC_ZLIB, chunk_limit=0)
    job("chunk limit 0x800000", Err.DESC_CHUNK_LIMIT, codec=CODEC_ZLIB, chunk_limit=0x80_0000)
    job("mode 4", Err.DESC_MODE, mode=4)
    job("mode 7", Err.DESC_MODE, mode=7, op_a=7)
    job("mode 4 and limit 0", Err.DESC_CHUNK_LIMIT, mode=4, codec=CODEC_ZLIB, chunk_limit=0)
    predicate = Err.DESC_OPERATOR if orc.FILTER_BUILT and env.flt_enable else Err.DESC_MODE
    job("operator A 6", predicate, mode=1, op_a=6)
    job("operator B 7", predicate, mode=3, op_b=7)
    job("operator and window", predicate, mode=1, op_b=6, stream_addr=TOP - 8)
    job("stream past 2^40", Err.DESC_WINDOW, stream_addr=TOP - len(stream) + 1)
    job("output past 2^40", Err.DESC_WINDOW, out_addr=TOP - 64, capacity=65)
    job("length past 2^40", Err.DESC_WINDOW, stream_addr=TOP - 4096, stream_len=0xFFFF_FFFF)
    job("window and codec", Err.DESC_CODEC, codec=3, stream_addr=TOP - 10)

    # legal edges
    job("stream ends at 2^40", Err.NONE, stream_addr=TOP - len(stream))
    job("output ends at 2^40", Err.NONE, out_addr=TOP - 192, capacity=192)
    job("count 0 length 0 capacity 0", Err.NONE, count=0, stream_len=0, capacity=0)
    job("unused bitmap fields", Err.NONE, bmi_addr=TOP - 64, bmo_addr=TOP - 64, bmo_enable=True)

    framed = chunks.frame_stored(stream, [7, len(stream) - 7])
    jobs.append((env.job(framed, count, width=32, codec=CODEC_ZLIB, chunk_limit=0x7F_FFFF,
                         label="chunk limit max"), Err.NONE))
    jobs.append((env.job(framed, count, width=32, codec=CODEC_ZLIB, chunk_limit=len(stream) - 7,
                         label="chunk limit equal to a chunk"), Err.NONE))

    await env.run([new for new, _ in jobs])
    for new, code in jobs:
        expect_code(new, code)
    await env.finish()

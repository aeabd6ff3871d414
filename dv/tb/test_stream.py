import cocotb
from orcmodel import Err, chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import direct_stream, mixed_stream, stored_chunks, stored_split


def expect_code(job, code):
    codes = {outcome.record.code for outcome in job.expected.outcomes}
    assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"


def stored_seven():
    encoder = rlev2.Encoder(False)
    encoder.short_repeat(7, 3)
    encoder.short_repeat(300, 4)
    encoder.short_repeat(1, 10)
    assert len(encoder.data) == 7
    return bytes(encoder.data), list(encoder.values)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_doc_chunk_headers(dut):
    env = await orc.make_env(dut, "test_doc_chunk_headers")

    # [0x00, 0xD0, 0x07] heads 256,000 compressed bytes
    compressed_header = bytes([0x00, 0xD0, 0x07])
    assert chunks.parse_header(compressed_header) == (256_000, False)
    body = env.rng.randbytes(256_000)
    big = env.job(compressed_header + body, 10, codec=CODEC_ZLIB, chunk_limit=256_000,
                  label="compressed 256000")

    # [0x0F, 0x00, 0x00] heads 7 stored bytes
    stored_header = bytes([0x0F, 0x00, 0x00])
    assert chunks.parse_header(stored_header) == (7, True)
    seven, values = stored_seven()
    small = env.job(stored_header + seven, len(values), width=16, codec=CODEC_ZLIB, label="stored 7")
    both = env.job(stored_header + seven + compressed_header + body, len(values) + 5, width=16,
                   codec=CODEC_ZLIB, chunk_limit=0x7F_FFFF, label="stored then compressed")

    await env.run([big, small, both])
    if not env.inf_enable:
        assert big.expected.record.code == Err.CHUNK_NO_INFLATE and big.expected.stream_offset == 0
        assert both.expected.record.code == Err.CHUNK_NO_INFLATE and both.expected.stream_offset == 10
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_delta_doc_run(dut):
    env = await orc.make_env(dut, "test_delta_doc_run")
    encoder = rlev2.Encoder(False)
    run = encoder.delta([500, 510, 550, 555])
    assert run == bytes([0xCA, 0x03, 0xF4, 0x03, 0x14, 0xA0, 0x50]), f"encoder gave {run.hex()}"
    jobs = []
    for width in (16, 32, 64):
        jobs.append(env.job(run, 4, width=width, label=f"doc delta w{width}"))
        signed = rlev2.Encoder(True)
        jobs.append(env.job(signed.delta([500, 510, 550, 555]), 4, width=width, signed=True,
                            label=f"doc delta signed w{width}"))
        negative = rlev2.Encoder(True)
        jobs.append(env.job(negative.delta([-500, -510, -550, -555]), 4, width=width, signed=True,
                            label=f"doc delta negated w{width}"))
    narrow = env.job(run, 4, width=8, label="doc delta w8")
    jobs.append(narrow)
    await env.run(jobs)
    expect_code(narrow, Err.DEC_WIDTH)
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_delta_wrap(dut):
    env = await orc.make_env(dut, "test_delta_wrap")
    mask = (1 << 64) - 1
    jobs = []
    for count in (20, 512):
        unsigned = rlev2.Encoder(False)
        values = [(5 - 3 * index) & mask for index in range(count)]
        stream = unsigned.delta(values, width=0)
        assert stream[0] >> 1 & 31 == 0, "not a fixed-delta header"
        jobs.append(env.job(stream, count, width=64, label=f"unsigned wrap {count}"))

        signed = rlev2.Encoder(True)
        values = [rlev2.to_signed(-(1 << 63) + 10 - 7 * index) for index in range(count)]
        jobs.append(env.job(signed.delta(values, width=0), count, width=64, signed=True,
                            label=f"signed wrap {count}"))

    # the wrapped value no longer fits 32 bits
    narrow = rlev2.Encoder(False)
    values = [(5 - 3 * index) & mask for index in range(8)]
    short = env.job(narrow.delta(values, width=0), 8, width=32, label="wrap past 32 bits")
    jobs.append(short)
    await env.run(jobs)
    expect_code(short, Err.DEC_WIDTH)
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_straddle_chunks(dut):
    env = await orc.make_env(dut, "test_straddle_chunks")

    # runs with long varints and two-byte headers near the front
    encoder = rlev2.Encoder(False)
    encoder.delta([(1 << 64) - 2, 3, 9, 10, 20])
    encoder.direct([1, 2, 3, 4, 5, 6, 7, 8, 9])
    encoder.short_repeat(0x1234_5678_9ABC, 5)
    encoder.delta([1 << 62] + [(1 << 62) + 5 + 2 * index for index in range(30)])
    encoder.direct([(1 << 63) + index for index in range(40)])
    data = bytes(encoder.data)
    values = list(encoder.values)

    jobs = []
    for cut in range(1, 26):
        jobs.append(env.job(stored_split(data, [cut]), len(values), codec=CODEC_ZLIB,
                            label=f"cut at {cut}"))
    for cut in range(1, 14):
        jobs.append(env.job(stored_split(data, [cut, cut + 1, cut + 3]), len(values), codec=CODEC_ZLIB,
                            label=f"one-byte chunk at {cut}"))
    framed, sizes = stored_chunks(env.rng, data, largest=20, empty_chance=0.2)
    jobs.append(env.job(framed, len(values), codec=CODEC_ZLIB, label=f"chunks {sizes}"))
    await env.run(jobs)
    for job in jobs:
        assert job.expected.record.status == orc.STATUS_DONE, f"model says '{job.label}' fails"
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_empty_streams(dut):
    env = await orc.make_env(dut, "test_empty_streams")
    three = rlev2.Encoder(False)
    three.short_repeat(9, 3)
    jobs = [
        env.job(b"", 0, label="none empty count 0"),
        env.job(b"", 0, codec=CODEC_ZLIB, label="zlib empty count 0"),
        env.job(chunks.header(0, True) * 3, 0, codec=CODEC_ZLIB, label="zlib empty chunks count 0"),
        env.job(b"", 0, capacity=0, width=8, label="capacity 0 count 0"),
        env.job(b"", 5, label="none empty count 5"),
        env.job(b"", 1, codec=CODEC_ZLIB, label="zlib empty count 1"),
        env.job(chunks.header(0, True) * 2, 4, codec=CODEC_ZLIB, label="zlib empty chunks count 4"),
        env.job(chunks.frame_stored(three.data, [1, 1, 0]), 7, width=8, codec=CODEC_ZLIB,
                label="three values count 7"),
    ]
    await env.run(jobs)
    for job in jobs[:4]:
        assert job.expected.record.status == orc.STATUS_DONE
    for job in jobs[4:]:
        expect_code(job, Err.DEC_COUNT_SHORT)
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_count_over(dut):
    env = await orc.make_env(dut, "test_count_over")
    stream, values = mixed_stream(env.rng, 300, 32)
    jobs = [
        env.job(stream, 120, width=32, label="count 120 of 300"),
        env.job(stream, 0, width=32, capacity=64, label="count 0 of 300"),
        env.job(stream, 299, width=32, label="count 299 of 300"),
        env.job(chunks.frame_stored(stream, [len(stream) // 2, len(stream) - len(stream) // 2]), 200,
                width=32, codec=CODEC_ZLIB, label="zlib count 200 of 300"),
        env.job(stream, 300, width=32, label="count exact"),
    ]
    await env.run(jobs)
    for job in jobs[:4]:
        expect_code(job, Err.DEC_COUNT_OVER)
    assert jobs[4].expected.record.status == orc.STATUS_DONE
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_stream_faults(dut):
    env = await orc.make_env(dut, "test_stream_faults")
    data, values = direct_stream(env.rng, 100, 16, bits=9)
    good = chunks.frame_stored(data, [50, len(data) - 50])
    count = len(values)
    jobs = []

    # chunk framing
    over = chunks.frame_stored(data, [50, len(data) - 50])
    jobs.append(env.job(over, count, width=16, codec=CODEC_ZLIB, chunk_limit=len(data) - 51,
                        label="second chunk over limit"))
    jobs.append(env.job(good + b"\x05\x00", count, width=16, codec=CODEC_ZLIB, label="header cut short"))
    jobs.append(env.job(good[:-1], count, width=16, codec=CODEC_ZLIB, label="body past end"))
    jobs.append(env.job(good, count, width=16, codec=CODEC_ZLIB, stream_len=len(good) - 60,
                        label="stream length inside a chunk"))
    jobs.append(env.job(good, count, width=16, codec=CODEC_ZLIB, label="good after framing faults"))

    # run headers
    jobs.append(env.job(data[:-3], count, width=16, label="direct run cut short"))
    jobs.append(env.job(data[:1], count, width=16, label="header cut after one byte"))
    varint = bytes([0xC0, 0x04]) + bytes([0x80] * 10) + bytes([0x01, 0x02, 0x00])
    jobs.append(env.job(varint, 5, label="varint over ten bytes"))
    jobs.append(env.job(bytes([0xC0, 0x04]) + bytes([0xFF] * 9) + bytes([0x7F, 0x02]), 5,
                        label="ten-byte varint"))
    jobs.append(env.job(good, count, width=16, codec=CODEC_ZLIB, label="good after run faults"))
    await env.run(jobs)

    expect_code(jobs[0], Err.CHUNK_OVER_LIMIT)
    expect_code(jobs[1], Err.CHUNK_PAST_END)
    expect_code(jobs[2], Err.CHUNK_PAST_END)
    expect_code(jobs[3], Err.CHUNK_PAST_END)
    expect_code(jobs[5], Err.HDR_TRUNCATED)
    expect_code(jobs[6], Err.HDR_TRUNCATED)
    expect_code(jobs[7], Err.HDR_VARINT)
    await env.finish()

import cocotb
from orcmodel import Err, rlev2

import orc_env as orc
from orc_stim import bounds


def bound_stream(width, signed, values):
    encoder = rlev2.Encoder(signed)
    low, high = bounds(width, signed)
    encoder.direct(values)
    encoder.short_repeat(low, 3)
    encoder.short_repeat(high, 4)
    encoder.delta([low, high, low])
    encoder.delta([high, high - 1, high - 2, high - 3], width=0)
    encoder.direct([high] * 17 + [low] * 15)
    return bytes(encoder.data), list(encoder.values)


async def run_width(dut, width):
    env = await orc.make_env(dut, f"test_bounds_w{width}")
    jobs = []
    for signed in (False, True):
        low, high = bounds(width, signed)
        stream, values = bound_stream(width, signed, [low, high, 0, 1, low + 1, high - 1])
        kind = "signed" if signed else "unsigned"
        jobs.append(env.job(stream, len(values), width=width, signed=signed, label=f"{kind} w{width} bounds"))
        if width == 64:
            continue
        for past in ([high + 1], [low - 1]) if signed else ([high + 1],):
            encoder = rlev2.Encoder(signed)
            encoder.direct([low, high, 0])
            encoder.direct([high] * 5 + past + [low])
            encoder.short_repeat(low, 3)
            jobs.append(env.job(bytes(encoder.data), len(encoder.values), width=width, signed=signed,
                                label=f"{kind} w{width} value {past[0]}"))
            repeat = rlev2.Encoder(signed)
            repeat.short_repeat(past[0], 5)
            jobs.append(env.job(bytes(repeat.data), 5, width=width, signed=signed,
                                label=f"{kind} w{width} repeat of {past[0]}"))
            delta = rlev2.Encoder(signed)
            delta.delta([high - 2, high - 1, high, high + 1] if past[0] > high else [low + 2, low + 1, low, low - 1])
            jobs.append(env.job(bytes(delta.data), 4, width=width, signed=signed,
                                label=f"{kind} w{width} delta to {past[0]}"))
    await env.run(jobs)
    for job in jobs:
        if "bounds" in job.label:
            assert job.expected.record.status == orc.STATUS_DONE, f"model rejects '{job.label}'"
        else:
            assert job.expected.record.code == Err.DEC_WIDTH, f"model gives {job.expected.outcomes} for '{job.label}'"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bounds_w8(dut):
    await run_width(dut, 8)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bounds_w16(dut):
    await run_width(dut, 16)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bounds_w32(dut):
    await run_width(dut, 32)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_bounds_w64(dut):
    await run_width(dut, 64)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_short_runs(dut):
    env = await orc.make_env(dut, "test_short_runs")
    jobs = []
    for signed in (False, True):
        for width in (8, 64):
            for count in (1, 2, 3):
                encoder = rlev2.Encoder(signed)
                encoder.delta([-3 if signed else 3, 7, 12][:count])
                encoder.direct([5][:1])
                encoder.delta([100, 90, 80][:count], width=0 if count < 3 else None)
                jobs.append(env.job(bytes(encoder.data), len(encoder.values), width=width, signed=signed,
                                    label=f"delta count {count} w{width} signed {signed}"))
    for size in range(1, 9):
        encoder = rlev2.Encoder(False)
        value = (1 << (8 * size - 1)) | 0x5A
        encoder.short_repeat(value, 10, size=size)
        encoder.short_repeat(0x11, 3, size=size)
        jobs.append(env.job(bytes(encoder.data), 13, width=64, label=f"short repeat of {size} bytes"))
    for code, width in enumerate(rlev2.WIDTHS):
        encoder = rlev2.Encoder(False)
        top = (1 << width) - 1
        encoder.direct([top, 0, top >> 1, 1, top] + [env.rng.getrandbits(width) for _ in range(28)], width=width)
        jobs.append(env.job(bytes(encoder.data), len(encoder.values), width=64,
                            label=f"direct width code {code}"))
    await env.run(jobs)
    for job in jobs:
        assert job.expected.record.status == orc.STATUS_DONE, f"model rejects '{job.label}'"
    await env.finish()

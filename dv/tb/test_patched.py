import cocotb
from orcmodel import Err, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import stored_chunks


def expect_code(job, code):
    assert job.expected.record.code == code, \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"


def patched(signed, values, **options):
    encoder = rlev2.Encoder(signed)
    encoder.patched_base(values, **options)
    assert encoder.runs[-1].kind == rlev2.RunType.PATCHED_BASE
    return bytes(encoder.data), list(encoder.values)


def outliers(rng, count, low_bits, high_bits, spacing):
    values = [rng.getrandbits(low_bits) for _ in range(count)]
    for index in range(rng.randrange(spacing), count, spacing):
        values[index] = rng.getrandbits(high_bits) | 1 << (high_bits - 1)
    return values


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_runs(dut):
    env = await orc.make_env(dut, "test_patched_runs")
    rng = env.rng
    jobs = []

    def add(label, stream, count, width=64, signed=False, codec=None):
        if codec == CODEC_ZLIB:
            stream, _ = stored_chunks(rng, stream, largest=50)
            jobs.append(env.job(stream, count, width=width, signed=signed, codec=CODEC_ZLIB, label=label))
        else:
            jobs.append(env.job(stream, count, width=width, signed=signed, label=label))

    # fillers between patches more than 255 apart
    values = [rng.getrandbits(6) for _ in range(512)]
    for index in (0, 300, 511):
        values[index] = 1 << 40 | index
    stream, decoded = patched(False, values)
    add("fillers", stream, len(decoded))
    add("fillers in small chunks", stream, len(decoded), codec=CODEC_ZLIB)

    # 35- to 40-bit patch entries at 32-bit output
    for patch_width in (26, 28, 30):
        values = outliers(rng, 500, 1, patch_width + 1, 20)
        stream, decoded = patched(False, values, width=1, patch_width=patch_width, gap_width=8)
        add(f"entries of {patch_width + 8} bits", stream, len(decoded), width=32)

    # signed, negative base, several runs back to back
    encoder = rlev2.Encoder(True)
    for run in range(6):
        size = rng.choice((1, 2, 20, 100, 512))
        values = [-5000 + rng.getrandbits(4) for _ in range(size)]
        values[rng.randrange(size)] = rng.choice((-(1 << 40), 1 << 35, -(1 << 62)))
        encoder.patched_base(values)
        encoder.direct([run, -run])
    add("signed runs", bytes(encoder.data), len(encoder.values), signed=True)
    add("signed runs at 32 bits", bytes(encoder.data), len(encoder.values), width=32, signed=True)

    # writer-shaped streams, patched base included
    for width in (16, 64):
        values = outliers(rng, 3000, 10, width - 2, 37)
        encoder = rlev2.Encoder(False)
        encoder.auto(values)
        kinds = {run.kind for run in encoder.runs}
        assert rlev2.RunType.PATCHED_BASE in kinds, f"the writer chose {kinds}"
        add(f"auto w{width}", bytes(encoder.data), len(encoder.values), width=width)
    await env.run(jobs)
    for job in jobs:
        if "at 32 bits" not in job.label:
            expect_code(job, Err.NONE)
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_faults(dut):
    env = await orc.make_env(dut, "test_patched_faults")
    jobs = []
    head = rlev2.Encoder(False)
    head.direct([1, 2, 3])
    lead = bytes(head.data)
    data = [5, 6, 7, 8, 9, 10, 11, 12]

    def add(label, run, code, tail=True):
        job = env.job(lead + run + (lead if tail else b""), 14, label=label)
        jobs.append((job, code))

    # patch index repeated, past the run, list ending in a filler, widths above 64
    add("index repeated", rlev2.patched_base_run(4, 100, data, 8, 2, [1 << 8 | 3, 0 << 8 | 4]), Err.HDR_PB_INDEX)
    add("index past the run", rlev2.patched_base_run(4, 100, data, 8, 4, [9 << 8 | 3]), Err.HDR_PB_INDEX)
    add("list ends in a filler", rlev2.patched_base_run(4, 100, data, 8, 8, [1 << 8 | 3, 255 << 8]),
        Err.HDR_PB_FILLER)
    add("patch and gap over 64", rlev2.patched_base_run(4, 100, data, 64, 2, [3], entry_width=64), Err.HDR_PB_WIDTH)
    add("good list", rlev2.patched_base_run(4, 100, data, 8, 2, [1 << 8 | 3, 2 << 8 | 4]), Err.NONE)
    add("cut in the list", rlev2.patched_base_run(4, 100, data, 8, 2, [1 << 8 | 3, 2 << 8 | 4])[:-1],
        Err.HDR_TRUNCATED, tail=False)
    await env.run([job for job, _ in jobs])
    for job, code in jobs:
        codes = {outcome.record.code for outcome in job.expected.outcomes}
        assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"
    await env.finish()

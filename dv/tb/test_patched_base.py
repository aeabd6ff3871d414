import cocotb
from orcmodel import Err, chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import bounds, shaped_values, stored_split

DOC_VALUES = [2030, 2000, 2020, 1026010, 2040]
DOC_RUN = bytes([0x8E, 0x04, 0x2B, 0x21, 0x07, 0xD0, 0x1E, 0x00, 0x14, 0x0A, 0x28, 0xFE, 0x80])


def codes_of(job):
    return set().union(*(outcome.codes for outcome in job.expected.outcomes))


def expect(job, code):
    assert code in codes_of(job), \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


def lead_in(signed=False):
    encoder = rlev2.Encoder(signed)
    encoder.direct([7, 8, 9])
    encoder.short_repeat(3, 4)
    return bytes(encoder.data), list(encoder.values)


def noisy(env, read=40, write=40):
    env.mem.set_latency(read=read, read_jitter=read, write=write, write_jitter=write)
    env.mem.set_stall(ar=0.2, r=0.2, aw=0.2, w=0.2, b=0.2)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_doc_run(dut):
    env = await orc.make_env(dut, "test_patched_doc_run")
    noisy(env)
    encoder = rlev2.Encoder(False)
    run = encoder.patched_base(DOC_VALUES, width=8, patch_width=12, gap_width=2)
    assert run == DOC_RUN, f"encoder gave {run.hex()}"
    assert rlev2.decode(run, False).values == DOC_VALUES

    jobs = []
    for width in (32, 64):
        jobs.append(env.job(run, 5, width=width, label=f"doc run w{width}"))
        jobs.append(env.job(run, 5, width=width, signed=True, label=f"doc run signed w{width}"))
    lead, values = lead_in()
    jobs.append(env.job(lead + run + lead, 2 * len(values) + 5, width=32, label="doc run between runs"))
    jobs.append(env.job(run * 40, 200, width=32, label="doc run forty times"))
    narrow = env.job(run, 5, width=16, label="doc run w16")
    jobs.append(narrow)
    jobs.append(env.job(run, 4, width=32, label="doc run count 4"))
    jobs.append(env.job(run, 6, width=32, label="doc run count 6"))
    await env.run(jobs)
    for job in jobs[:6]:
        expect(job, Err.NONE)
    expect(narrow, Err.DEC_WIDTH)
    expect(jobs[-2], Err.DEC_COUNT_OVER)
    expect(jobs[-1], Err.DEC_COUNT_SHORT)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_fillers(dut):
    env = await orc.make_env(dut, "test_patched_fillers")
    noisy(env)
    rng = env.rng
    jobs = []

    def add(label, stream, count, width=64, signed=False):
        jobs.append(env.job(stream, count, width=width, signed=signed, label=label))

    # gaps of 255, 256, 510 and 511 need none, one, one and two fillers
    for spots in ((0, 255), (0, 256), (1, 511), (0, 511), (255, 510), (3, 300, 511), (511,)):
        values = [rng.getrandbits(5) for _ in range(512)]
        for spot in spots:
            values[spot] = 1 << 30 | rng.getrandbits(10)
        encoder = rlev2.Encoder(False)
        encoder.patched_base(values, width=5, patch_width=26, gap_width=8)
        add(f"patches at {spots}", bytes(encoder.data), 512)

    # a filler followed by a patch of gap 0, which lands on the filler's index
    data = [rng.getrandbits(4) for _ in range(400)]
    entries = [255 << 16, 0 << 16 | 0xABCD]
    add("patch on the filler index", rlev2.patched_base_run(4, 77, data, 16, 8, entries), 400)
    entries = [2 << 16 | 5, 255 << 16, 100 << 16 | 9]
    add("filler between patches", rlev2.patched_base_run(4, 77, data, 16, 8, entries), 400)

    # gap widths below 8 cannot hold a filler
    entries = [3 << 4 | 7, 3 << 4 | 1]
    add("gap width 3", rlev2.patched_base_run(4, 77, data[:20], 4, 3, entries), 20)

    # 48- to 64-bit entries take the narrow extraction path
    for patch_width, gap_width in ((40, 8), (48, 8), (56, 8), (48, 4)):
        values = [rng.getrandbits(8) for _ in range(300)]
        for spot in range(rng.randrange(10), 300, 13):
            values[spot] |= rng.getrandbits(patch_width) << 8 | 1 << (patch_width + 7)
        encoder = rlev2.Encoder(False)
        encoder.patched_base(values, width=8, patch_width=patch_width, gap_width=gap_width)
        add(f"entries {patch_width}+{gap_width}", bytes(encoder.data), 300)

    # the longest list, 31 entries
    values = [rng.getrandbits(3) for _ in range(512)]
    for spot in range(0, 31 * 16, 16):
        values[spot] = 1 << 20 | spot
    encoder = rlev2.Encoder(False)
    encoder.patched_base(values, width=3, patch_width=18, gap_width=5)
    assert encoder.data[3] & 31 == 31
    add("31 entries", bytes(encoder.data), 512, width=32)

    # negative bases and signed output
    for base_bytes in (1, 3, 8):
        encoder = rlev2.Encoder(True)
        low = -(1 << (8 * base_bytes - 2))
        values = [low + rng.getrandbits(6) for _ in range(100)]
        values[50] = low + (1 << 40)
        encoder.patched_base(values, base_bytes=base_bytes)
        add(f"negative base in {base_bytes} bytes", bytes(encoder.data), 100, signed=True)
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.NONE)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_every_width(dut):
    env = await orc.make_env(dut, "test_patched_every_width")
    rng = env.rng
    jobs = []
    for width in rlev2.WIDTHS:
        for signed in (False, True):
            encoder = rlev2.Encoder(signed)
            patch_bits = min(64 - width, 12)
            base = rng.getrandbits(20) - (1 << 19 if signed else 0)
            count = rng.choice((1, 9, 64, 200, 512))
            values = []
            for index in range(count):
                diff = rng.getrandbits(width)
                if patch_bits and index % 17 == 5:
                    diff |= rng.getrandbits(patch_bits) << width | 1 << (width + patch_bits - 1)
                values.append(base + diff)
            low, high = bounds(64, signed)
            values = [min(high, max(low, value)) for value in values]
            try:
                encoder.patched_base(values, width=width)
            except ValueError:
                encoder.patched_base(values)
            jobs.append(env.job(bytes(encoder.data), count, signed=signed,
                                label=f"data width {width} {'signed' if signed else 'unsigned'} x{count}"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.NONE)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_chunk_straddle(dut):
    env = await orc.make_env(dut, "test_patched_chunk_straddle")
    noisy(env, read=20, write=20)
    lead, values = lead_in()
    encoder = rlev2.Encoder(False)
    body = [env.rng.getrandbits(6) for _ in range(40)]
    body[3] = 1 << 33
    body[38] = 1 << 35 | 5
    run = encoder.patched_base(body, width=6, base_bytes=3)
    data = lead + run + lead
    count = 2 * len(values) + len(body)
    start = len(lead)
    header_end = start + 4
    base_end = header_end + 3
    list_start = start + len(run) - rlev2.packed_bytes(run[3] & 31, rlev2.closest_width(
        rlev2.width_of(run[2] & 31) + (run[3] >> 5) + 1))
    cuts = list(range(start, base_end + 1)) + list(range(list_start - 1, start + len(run) + 1))

    jobs = []
    for cut in cuts:
        jobs.append(env.job(stored_split(data, [cut]), count, codec=CODEC_ZLIB, label=f"stored cut at {cut}"))
    for cut in range(start + 1, base_end):
        jobs.append(env.job(stored_split(data, [cut, cut + 1]), count, codec=CODEC_ZLIB,
                            label=f"one-byte chunk at {cut}"))
    if env.inf_enable:
        for cut in cuts:
            plan = [(cut, chunks.STORED), (len(data) - cut, chunks.ZLIB)]
            jobs.append(env.job(chunks.frame(data, plan), count, codec=CODEC_ZLIB,
                                label=f"stored to compressed at {cut}"))
            plan = [(cut, chunks.ZLIB), (len(data) - cut, chunks.STORED)]
            jobs.append(env.job(chunks.frame(data, plan), count, codec=CODEC_ZLIB,
                                label=f"compressed to stored at {cut}"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.NONE)
    await env.finish()
    assert env.inf_enable, "stored-to-compressed straddles need an INF_ENABLE = 1 build (stored cuts passed)"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_faults_each(dut):
    env = await orc.make_env(dut, "test_patched_faults_each")
    noisy(env)
    lead, values = lead_in()
    data = [5, 6, 7, 8, 9, 10, 11, 12]
    jobs = []

    def add(label, run, code, tail=True, codec=None, run_values=8):
        stream = lead + run + (lead if tail else b"")
        total = 2 * len(values) + run_values
        if codec == CODEC_ZLIB:
            stream = stored_split(stream, [len(lead) + 2, len(lead) + len(run) - 1])
            job = env.job(stream, total, codec=CODEC_ZLIB, label=label + " in chunks")
        else:
            job = env.job(stream, total, label=label)
        jobs.append((job, code))

    for codec in (None, CODEC_ZLIB):
        # widths
        add("patch 64 gap 1", rlev2.patched_base_run(4, 100, data, 64, 1, [3], entry_width=64),
            Err.HDR_PB_WIDTH, codec=codec)
        add("patch 56 gap 8 is legal", rlev2.patched_base_run(4, 100, data, 56, 8, [3 << 56 | 1]), Err.NONE,
            codec=codec)

        # indices
        add("two patches on one index", rlev2.patched_base_run(4, 100, data, 8, 2, [2 << 8 | 1, 0 << 8 | 2]),
            Err.HDR_PB_INDEX, codec=codec)
        add("index at the run length", rlev2.patched_base_run(4, 100, data, 8, 4, [8 << 8 | 1]),
            Err.HDR_PB_INDEX, codec=codec)
        add("index past the run after a filler",
            rlev2.patched_base_run(4, 100, data, 8, 8, [255 << 8, 1 << 8 | 1]), Err.HDR_PB_INDEX, codec=codec)
        add("last index is legal", rlev2.patched_base_run(4, 100, data, 8, 4, [7 << 8 | 1]), Err.NONE,
            codec=codec)

        # fillers
        add("list ends in a filler", rlev2.patched_base_run(4, 100, data, 8, 8, [1 << 8 | 3, 255 << 8]),
            Err.HDR_PB_FILLER, codec=codec)
        add("list of one filler", rlev2.patched_base_run(4, 100, data, 8, 8, [255 << 8]), Err.HDR_PB_FILLER,
            codec=codec)
        add("gap 255 with a patch is not a filler",
            rlev2.patched_base_run(4, 100, data * 40, 8, 8, [255 << 8 | 1]), Err.NONE, codec=codec,
            run_values=320)

    # truncation inside each field
    good = rlev2.patched_base_run(4, 70000, data, 12, 2, [1 << 12 | 3, 2 << 12 | 4])
    for cut in (1, 3, 4, 5, 6, 8, 10, len(good) - 2, len(good) - 1):
        add(f"cut at {cut} of {len(good)}", good[:cut], Err.HDR_TRUNCATED, tail=False)
    bad = rlev2.patched_base_run(4, 100, data, 8, 2, [2 << 8 | 1, 0 << 8 | 2, 1 << 8 | 3])
    add("cut after a repeated index", bad[:-1], Err.HDR_PB_INDEX, tail=False)

    # a list fault of an earlier run wins over a later run's fault
    add("bad list then a cut run", rlev2.patched_base_run(4, 100, data, 8, 2, [2 << 8 | 1, 0 << 8 | 2])
        + lead[:3], Err.HDR_PB_INDEX, tail=False)
    await env.run([job for job, _ in jobs])
    for job, code in jobs:
        expect(job, code)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_patched_auto(dut):
    env = await orc.make_env(dut, "test_patched_auto")
    noisy(env, read=30, write=30)
    rng = env.rng
    jobs = []
    kinds_seen = {}
    for width in (8, 16, 32, 64):
        for signed in (False, True):
            for attempt in range(20):
                values = shaped_values(rng, 1500, width, signed)
                for spot in range(rng.randrange(40), len(values), rng.choice((23, 41, 97))):
                    values[spot] = max(bounds(width, signed)[0], min(bounds(width, signed)[1], values[spot] ^ (
                        1 << (width - 2))))
                encoder = rlev2.Encoder(signed)
                encoder.auto(values)
                kinds = {run.kind for run in encoder.runs}
                if len(kinds) == 4:
                    break
            kinds_seen[(width, signed)] = kinds
            data = bytes(encoder.data)
            label = f"auto w{width} {'signed' if signed else 'unsigned'}"
            jobs.append(env.job(data, len(encoder.values), width=width, signed=signed, label=label))
            framed = chunks.frame_stored(data, [len(data) // 3, len(data) // 3, len(data) - 2 * (len(data) // 3)])
            jobs.append(env.job(framed, len(encoder.values), width=width, signed=signed, codec=CODEC_ZLIB,
                                label=label + " in chunks"))
    missing = {key: sorted(rlev2.RunType(kind).name for kind in set(rlev2.RunType) - kinds)
               for key, kinds in kinds_seen.items() if len(kinds) < 4}
    assert not missing, f"the writer never chose every run type: {missing}"
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.NONE)
    await env.finish()

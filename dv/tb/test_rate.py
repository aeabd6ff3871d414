import bisect
import itertools
import random
from dataclasses import dataclass
from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from orcmodel import Mode, Op, chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_OUTPUT
from orc_mem import BEAT_BYTES, PAGE_BYTES, cycle_now
from orc_stim import column_stream

RUNS = 64
RUN_VALUES = 512
REPEAT_RUNS = 8192
REPEAT_TARGET = Fraction(1)
TARGET_BEATS = Fraction("0.90")
INFLATE_JOBS = 4
INFLATE_CHUNKS = 8
CHUNK_BYTES = 16 * 1024
ENGINES = 8
TARGET_INFLATE = 6.0


@dataclass
class Measured:
    job: orc.Job
    output: list
    bursts: list


async def measure(dut, name, stream, count, width, page_aligned=False, **fields):
    env = await orc.make_env(dut, name, enable=False)
    env.mem.set_latency(read=150, write=150)
    assert not fields.get("mode") or (env.flt_enable and orc.FILTER_BUILT), f"{name} not run: no filter in this build"
    if page_aligned:
        fields["out_addr"] = env.allocate(count * width // 8 + BEAT_BYTES, align=PAGE_BYTES)
    job = env.job(stream, count, width=width, label=name, **fields)
    await env.submit(job)

    beat_cycles = []
    burst_ids = []
    held = []

    def on_beat(burst, address, strobe):
        burst_ids.append(burst)

    async def sample():
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1:
                beat_cycles.append(cycle_now())
            if not (dut.m_axi_arready.value == 1 and dut.m_axi_awready.value == 1 and dut.m_axi_wready.value == 1):
                held.append(cycle_now())

    env.mem.w_beat_observers.append(on_beat)
    sampler = cocotb.start_soon(sample())
    await env.enable()
    await env.wait_job(job, cycles=2_000_000)
    await ClockCycles(dut.clk, 2)
    sampler.cancel()
    env.check(job)
    assert not held, f"cannot measure: ARREADY, AWREADY or WREADY low in {len(held)} cycles from cycle {held[0]}"

    # W beats follow AW order, so the burst ids seen by the memory line up with the handshakes
    assert len(beat_cycles) == len(burst_ids), \
        f"cannot measure: {len(beat_cycles)} W handshakes against {len(burst_ids)} beats seen by the memory"
    output = [(cycle, burst) for cycle, burst in zip(beat_cycles, burst_ids) if burst.ident == WID_OUTPUT]
    bursts = []
    for cycle, burst in output:
        if not bursts or bursts[-1][1] is not burst:
            bursts.append((cycle, burst))
    if len(bursts) < 3:
        raise AssertionError(f"cannot measure: {len(bursts)} output bursts")
    return Measured(job, output, bursts)


def report(kind, width, rate, unit, target, label="target", tail=""):
    # a target of None marks a figure that is reported beside the targets and not held to one
    if target is None:
        verdict = "reported"
    else:
        verdict = f"{label} {float(target):.4f}, {'met' if rate >= target else 'missed'}"
    print(f"RATE {kind} w{width} {float(rate):.4f} {unit} ({verdict}){tail}", flush=True)
    if target is not None:
        assert rate >= target, \
            f"{kind} at {width}-bit output: {float(rate):.4f} {unit}, below the {label} {float(target):.4f}"


def direct_runs(rng, width):
    encoder = rlev2.Encoder(False)
    for _ in range(RUNS):
        values = [rng.getrandbits(width) for _ in range(RUN_VALUES)]
        values[rng.randrange(RUN_VALUES)] |= 1 << (width - 1)
        encoder.direct(values)
    assert all(run.width == width for run in encoder.runs)
    return bytes(encoder.data), len(encoder.values)


def delta_runs(rng, width):
    encoder = rlev2.Encoder(False)
    step_bits = width - 12
    for _ in range(RUNS):
        values = [rng.getrandbits(width - 2)]
        for _ in range(RUN_VALUES - 1):
            values.append(values[-1] + rng.getrandbits(step_bits))
        encoder.delta(values)
    return bytes(encoder.data), len(encoder.values)


def patched_runs(rng, width):
    encoder = rlev2.Encoder(False)
    for _ in range(RUNS):
        values = [rng.getrandbits(width - 4) for _ in range(RUN_VALUES)]
        for index in rng.sample(range(RUN_VALUES), 20):
            values[index] |= 1 << (width - 1)
        encoder.patched_base(values)
    assert all(run.kind == rlev2.RunType.PATCHED_BASE for run in encoder.runs)
    return bytes(encoder.data), len(encoder.values)


MAKERS = {"direct": direct_runs, "delta": delta_runs, "patched": patched_runs, "predicate": direct_runs}


async def beats_case(dut, kind, width):
    rng = random.Random(f"{kind}{width}")
    stream, count = MAKERS[kind](rng, width)
    fields = {}
    target = TARGET_BEATS
    if kind == "predicate":
        fields = dict(mode=1, op_a=3, bound_a=0, op_b=1, bound_b=(1 << 64) - 1)
        target = None
    measured = await measure(dut, f"rate_{kind}_w{width}", stream, count, width, **fields)
    output = measured.output
    rate = Fraction(len(output) - 1, output[-1][0] - output[0][0])
    report(kind, width, rate, "beats/cycle", target)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_direct_w32(dut):
    await beats_case(dut, "direct", 32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_direct_w64(dut):
    await beats_case(dut, "direct", 64)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_delta_w32(dut):
    await beats_case(dut, "delta", 32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_delta_w64(dut):
    await beats_case(dut, "delta", 64)


def half_bound(values, counts):
    # the lowest value whose run would take the rows below it past half of them
    total = sum(counts)
    below = 0
    for value, count in sorted(zip(values, counts)):
        if 2 * (below + count) > total:
            return value
        below += count
    raise AssertionError("no bound selects at most half of the rows")


async def repeat_case(dut, width, half=False):
    rng = random.Random(f"repeat{width}")
    encoder = rlev2.Encoder(False)
    counts = [rng.randint(3, 10) for _ in range(REPEAT_RUNS)]
    values = [rng.getrandbits(width) for _ in counts]
    for value, count in zip(values, counts):
        encoder.short_repeat(value, count)
    total = len(encoder.values)
    kind = "repeat"
    fields = {}
    kept = counts
    if half:
        kind = "repeat-half"
        limit = half_bound(values, counts)
        fields = dict(mode=Mode.PRED, op_a=Op.LT, bound_a=limit, op_b=Op.LE, bound_b=(1 << 64) - 1)
        kept = [count if value < limit else 0 for value, count in zip(values, counts)]
    measured = await measure(dut, f"rate_{kind}_w{width}", bytes(encoder.data), total, width, **fields)
    bursts = measured.bursts

    # a burst goes out once the run that completes its data is decoded, and that run can end past
    # the burst, so the window counts the runs after the one completing the first burst up to the
    # one completing the last full burst rather than the runs ending inside those bursts
    per_beat = BEAT_BYTES // (width // 8)
    first_values = per_beat * bursts[0][1].beats
    last_values = per_beat * sum(burst.beats for _, burst in bursts[:-1])
    ends = list(itertools.accumulate(kept))
    first_run = bisect.bisect_left(ends, first_values)
    last_run = bisect.bisect_left(ends, last_values)
    runs = last_run - first_run
    cycles = bursts[-2][0] - bursts[0][0]
    rate = Fraction(runs, cycles)

    # the write port carries 64 bytes a cycle, so runs that average more than eight 64-bit values
    # cannot go out at one a cycle
    run_bytes = sum(kept[first_run + 1:last_run + 1]) * width // 8
    bound = min(REPEAT_TARGET, Fraction(BEAT_BYTES * runs, run_bytes))
    tail = f", {runs} runs in {cycles} cycles, {run_bytes / runs:.1f} bytes a run"
    if half:
        tail += f", {sum(kept)} of {total} rows selected"
    report(kind, width, rate, "runs/cycle", None if half else bound, "port bound" if width == 64 else "target", tail)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_repeat_w8(dut):
    await repeat_case(dut, 8)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_repeat_w16(dut):
    await repeat_case(dut, 16)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_repeat_w32(dut):
    await repeat_case(dut, 32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_repeat_w64(dut):
    await repeat_case(dut, 64)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_repeat_half_w64(dut):
    await repeat_case(dut, 64, half=True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_patched_w32(dut):
    await beats_case(dut, "patched", 32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_patched_w64(dut):
    await beats_case(dut, "patched", 64)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_predicate_w32(dut):
    await beats_case(dut, "predicate", 32)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rate_predicate_w64(dut):
    await beats_case(dut, "predicate", 64)


def inflate_job(env, rng, index):
    signed = index % 2 == 1
    data, values = column_stream(rng, INFLATE_CHUNKS * CHUNK_BYTES, signed)
    plan = [(min(CHUNK_BYTES, len(data) - start), chunks.ZLIB) for start in range(0, len(data), CHUNK_BYTES)]
    stream = chunks.frame(data, plan, level=6)
    walked = chunks.walk(stream, 0x7F_FFFF)
    compressed = sum(chunk.length for chunk in walked.chunks)
    job = env.job(stream, len(values), width=64, signed=signed, codec=CODEC_ZLIB, label=f"inflate rate {index}")
    originals = b"".join((value & (1 << 64) - 1).to_bytes(8, "little") for value in values)
    return job, data, compressed, originals, len(plan)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_rate_inflate(dut):
    env = await orc.make_env(dut, "rate_inflate", enable=False)
    assert env.inf_enable, "the inflate rate needs an INF_ENABLE = 1 build"
    env.mem.set_latency(read=150, write=150)
    rng = random.Random("inflate")
    made = [inflate_job(env, rng, index) for index in range(INFLATE_JOBS)]
    jobs = [job for job, *_ in made]
    full_chunks = sum(len(data) // CHUNK_BYTES for _, data, *_ in made)
    assert full_chunks >= 24, f"only {full_chunks} chunks of 16 KiB"
    await env.submit_all(jobs)

    # the ports show when an engine starts to read (ARID 1 to 8) but not when it has written its
    # last line to staging, so the engines' own idle flags and line handshakes are sampled
    busy_cycles = []
    engine_bytes = []
    byte_field = 8
    engine_mask = (1 << ENGINES) - 1

    async def sample():
        while True:
            await RisingEdge(dut.clk)
            idle = int(dut.inf_idle.value)
            taken = int(dut.pl_valid.value) & int(dut.pl_ready.value)
            moved = 0
            if taken >> 1:
                line_bytes = int(dut.pl_bytes.value)
                for engine in range(ENGINES):
                    if taken >> (engine + 1) & 1:
                        moved += line_bytes >> (byte_field * (engine + 1)) & ((1 << byte_field) - 1)
            engine_bytes.append(moved)
            busy_cycles.append(idle & engine_mask == 0)

    sampler = cocotb.start_soon(sample())
    await env.enable()
    for job in jobs:
        await env.wait_job(job, cycles=2_000_000)
    sampler.cancel()

    # values against the encoder's originals, then the memory against the model
    for job, _, _, originals, _ in made:
        assert bytes(job.expected.output) == originals, f"model output of '{job.label}' differs from the encoder"
        env.check(job)

    busy = [cycle for cycle, flag in enumerate(busy_cycles) if flag]
    assert busy, "the eight engines were never busy at once"
    first, last = busy[0], busy[-1]
    moved = sum(engine_bytes[first:last + 1])
    total = sum(len(data) for _, data, *_ in made)
    assert sum(engine_bytes) == total, f"engines handed {sum(engine_bytes)} bytes to staging, the jobs hold {total}"
    compressed = sum(size for _, _, size, *_ in made)
    rate = moved / (last - first + 1)
    print(f"RATE inflate w64 {rate:.3f} bytes/cycle (target {TARGET_INFLATE:.2f}), ratio "
          f"{total / compressed:.2f}, {sum(count for *_, count in made)} chunks, all engines busy in "
          f"{len(busy)} of {last - first + 1} cycles, {moved} of {total} bytes", flush=True)
    assert rate >= TARGET_INFLATE, f"inflate at {rate:.3f} bytes/cycle, below {TARGET_INFLATE}"
    await env.finish()

import random

import cocotb
from cocotb.triggers import ClockCycles
from orcmodel import Status, chunks

import orc_env as orc
from orc_env import CODEC_NONE, CODEC_ZLIB, WID_OUTPUT, WID_RECORD
from orc_stim import (auto_stream, bounds, delta_stream, direct_stream, mixed_stream, repeat_stream,
                      stored_chunks)

PROFILES = {
    "test_random_plain": dict(jobs=150, read=(20, 10), write=(20, 10), stall=0.0, faults=0.0),
    "test_random_stall": dict(jobs=120, read=(40, 60), write=(30, 60), stall=0.3, faults=0.0,
                              interleave=True, w_waits=True),
    "test_random_zlib": dict(jobs=120, read=(30, 30), write=(30, 30), stall=0.1, faults=0.0, zlib=0.9,
                             largest=300),
    "test_random_faults": dict(jobs=150, read=(30, 40), write=(30, 40), stall=0.15, faults=0.35),
    "test_random_faults_stall": dict(jobs=120, read=(10, 200), write=(10, 200), stall=0.4, faults=0.3,
                                     interleave=True),
    "test_random_reset": dict(jobs=100, read=(50, 40), write=(40, 40), stall=0.2, faults=0.1, resets=3),
    "test_random_latency": dict(jobs=60, read=(150, 0), write=(150, 0), stall=0.0, faults=0.0, big=True),
    "test_random_narrow": dict(jobs=150, read=(5, 5), write=(5, 5), stall=0.05, faults=0.1, small=True),
    "test_random_backpressure": dict(jobs=50, read=(20, 20), write=(300, 200), stall=0.0, faults=0.05,
                                     big=True, write_stall=0.7),
    "test_random_big_chunks": dict(jobs=40, read=(60, 60), write=(40, 40), stall=0.1, faults=0.1, zlib=1.0,
                                   largest=120000, big=True),
    "test_random_slow_reads": dict(jobs=60, read=(500, 300), write=(20, 0), stall=0.0, faults=0.1,
                                   interleave=True),
}


def random_stream(rng, count, width, signed):
    maker = rng.choice((auto_stream, auto_stream, mixed_stream, direct_stream, delta_stream))
    if maker is auto_stream:
        return auto_stream(rng, count, width, signed, patched=orc.PB_BUILT)
    if rng.random() < 0.2:
        return repeat_stream(rng, max(1, count // 6), width, signed)
    return maker(rng, count, width, signed)


def random_job(env, rng, profile, number):
    kind = "clean"
    if rng.random() < profile["faults"]:
        kind = rng.choice(("count short", "count over", "capacity", "truncated", "chunk length",
                           "narrow", "rresp", "bresp", "record bresp"))
    width = rng.choice((8, 16, 32, 64))
    signed = rng.random() < 0.5
    sizes = (1, 2, 5, 60, 300, 513, 1200, 3000) + ((9000, 20000, 40000) if profile.get("big") else ())
    if profile.get("small"):
        sizes = (1, 2, 3, 4, 5, 7, 9, 11, 16, 17, 33)
    if kind == "bresp":
        width, sizes = 64, (1100, 3000)
    data, values = random_stream(rng, rng.choice(sizes), width, signed)
    count = len(values)
    codec = CODEC_ZLIB if rng.random() < profile.get("zlib", 0.5) else CODEC_NONE
    stream = data
    chunk_limit = None
    if codec == CODEC_ZLIB:
        stream, parts = stored_chunks(rng, data, largest=profile.get("largest", 5000))
        chunk_limit = max(parts + [1]) + rng.choice((0, 1, 1000))
    size = width // 8
    capacity = count * size + rng.choice((0, 0, 0, 1, 63, 64, 1000))

    # injected faults
    if kind == "count short":
        count += rng.randint(1, 5)
    elif kind == "count over" and count:
        count -= rng.randint(1, count)
    elif kind == "capacity" and count:
        capacity = rng.randrange(count * size)
    elif kind == "truncated" and stream:
        stream = stream[:rng.randrange(len(stream))]
    elif kind == "chunk length" and codec == CODEC_ZLIB and len(stream) > 3:
        stream = bytearray(stream)
        length, original = chunks.parse_header(stream[:3])
        stream[:3] = chunks.header(length + rng.choice((1, 7, 5000)), original)
        stream = bytes(stream)
    elif kind == "narrow" and width > 8:
        width //= 2

    # filter modes with bounds drawn from the values
    fields = {}
    if env.flt_enable and orc.FILTER_BUILT and rng.random() < profile.get("filter", 0.3):
        picks = values or [0]
        fields = dict(mode=rng.randint(1, 3), op_a=rng.randrange(6), op_b=rng.randrange(6),
                      bound_a=rng.choice(picks) + rng.choice((-1, 0, 0, 1)),
                      bound_b=rng.choice(picks + [bounds(64, signed)[1]]), bmo_enable=rng.random() < 0.5)
        if not signed:
            fields["bound_a"] = max(0, fields["bound_a"])

    job = env.job(stream, count, width=width, signed=signed, codec=codec, capacity=capacity,
                  chunk_limit=chunk_limit, noise=rng.getrandbits(512), **fields,
                  label=f"random {number} {kind} w{width}{'s' if signed else 'u'} x{len(values)} "
                        f"{'zlib' if codec else 'none'}{' mode %d' % fields['mode'] if fields else ''}")
    job.kind = kind
    return job


async def run_profile(dut, name):
    profile = PROFILES[name]
    env = await orc.make_env(dut, name)
    rng = random.Random(env.seed)
    env.mem.set_latency(read=profile["read"][0], read_jitter=profile["read"][1],
                        write=profile["write"][0], write_jitter=profile["write"][1])
    env.mem.read_interleave = profile.get("interleave", False)
    env.mem.set_w_waits_for_aw(profile.get("w_waits", False))
    stall = profile["stall"]
    write_stall = profile.get("write_stall", stall)
    env.mem.set_stall(ar=stall, r=stall, aw=write_stall, w=write_stall, b=stall)

    read_victims = {}
    write_victims = {}
    record_victims = set()

    def read_fault(burst):
        for job in list(read_victims):
            if burst.ident == 0 and job.windows["stream"].touches_beat(burst.address // 64 * 64):
                read_victims.pop(job)
                return rng.randrange(burst.beats)
        return None

    def write_fault(burst):
        if burst.ident == WID_RECORD:
            return any(job.record_addr == burst.address for job in record_victims)
        for job in list(write_victims):
            if burst.ident == WID_OUTPUT and job.windows[WID_OUTPUT].holds(burst.address):
                write_victims.pop(job)
                return True
        return False

    env.mem.read_fault = read_fault
    env.mem.write_fault = write_fault

    jobs = [random_job(env, rng, profile, number) for number in range(profile["jobs"])]
    resets = sorted(rng.sample(range(4, len(jobs) - 4), profile.get("resets", 0)))
    submitted = []
    global_errors = []
    for number, job in enumerate(jobs):
        if number in resets:
            await ClockCycles(dut.clk, rng.randrange(1, 300))
            for _ in range(2000):
                if env.mem.reads_outstanding or env.mem.writes_outstanding:
                    break
                await ClockCycles(dut.clk, 1)
            dut._log.info("reset with %d reads and %d writes outstanding", env.mem.reads_outstanding,
                          env.mem.writes_outstanding)
            await env.reset(cycles=rng.randrange(1, 10))
            await env.enable()
            global_errors.clear()
        await env.submit(job)
        submitted.append(job)
        done = job.expected.record.status == Status.DONE
        if job.kind == "rresp" and done and job.fields["stream_len"]:
            job.outcomes = [env.bus_error("BUS_READ")]
            read_victims[job] = True
        elif job.kind == "bresp" and done and job.expected.out_bytes > 8192:
            # the first output burst takes the error; the last-burst case has its own test
            job.outcomes = [env.bus_error("BUS_WRITE")]
            write_victims[job] = True
        elif job.kind == "record bresp":
            record_victims.add(job)
            global_errors.append(job)

        async def backlog():
            while len([item for item in submitted if item.record is None and not item.cancelled]) > 10:
                await ClockCycles(dut.clk, 50)
        await env.watch(backlog(), orc.RECORD_TIMEOUT, "records of the oldest random jobs")
        for finished in [item for item in submitted if item.record is not None]:
            env.check(finished)
            submitted.remove(finished)
    for job in submitted:
        await env.wait_job(job)
        if not job.cancelled:
            env.check(job)
    await env.finish()

    summary = {}
    for job in env.records:
        key = job.expected.record.code if job.outcomes is None else job.outcomes[0].record.code
        summary[orc.ERROR_NAMES.get(key, "done")] = summary.get(orc.ERROR_NAMES.get(key, "done"), 0) + 1
    dut._log.info("records by outcome: %s", summary)
    if global_errors:
        error = await env.read(orc.GLOBAL_ERR)
        assert error & 1 and (error >> 4) in [job.index for job in global_errors], \
            f"GLOBAL_ERR {error:#x} after record write errors on rings {[job.index for job in global_errors]}"
    else:
        assert await env.read(orc.GLOBAL_ERR) == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_plain(dut):
    await run_profile(dut, "test_random_plain")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_stall(dut):
    await run_profile(dut, "test_random_stall")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_zlib(dut):
    await run_profile(dut, "test_random_zlib")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_faults(dut):
    await run_profile(dut, "test_random_faults")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_reset(dut):
    await run_profile(dut, "test_random_reset")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_latency(dut):
    await run_profile(dut, "test_random_latency")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_faults_stall(dut):
    await run_profile(dut, "test_random_faults_stall")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_narrow(dut):
    await run_profile(dut, "test_random_narrow")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_backpressure(dut):
    await run_profile(dut, "test_random_backpressure")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_big_chunks(dut):
    await run_profile(dut, "test_random_big_chunks")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_slow_reads(dut):
    await run_profile(dut, "test_random_slow_reads")

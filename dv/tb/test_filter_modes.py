import cocotb
from orcmodel import Err, Mode, Op, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_BITMAP
from orc_mem import PAGE_BYTES
from orc_stim import bounds, mixed_stream, stored_chunks

MASK64 = (1 << 64) - 1


def require_filter(env):
    assert env.flt_enable and orc.FILTER_BUILT, "filter tests need a build with FLT_ENABLE = 1"


def permissive(signed):
    return Op.GE, bounds(64, signed)[0]


def edge_values(width, signed):
    low, high = bounds(width, signed)
    wide_low, wide_high = bounds(64, signed)
    values = [low, low + 1, high - 1, high, 0, 1, wide_low, wide_high, wide_low + 1, wide_high - 1]
    if signed:
        values += [-1, -2]
    return [value for value in values if wide_low <= value <= wide_high]


def edge_stream(width, signed):
    low, high = bounds(width, signed)
    values = [value for value in edge_values(width, signed) if low <= value <= high]
    values = values * 3
    encoder = rlev2.Encoder(signed)
    encoder.direct(values)
    encoder.short_repeat(high, 5)
    encoder.short_repeat(low, 3)
    encoder.delta(sorted(set(values)))
    return bytes(encoder.data), list(encoder.values)


def count_bitmap_writes(env):
    seen = []

    def on_write(burst, beats):
        if burst.ident == WID_BITMAP:
            seen.append(burst.address)
    env.mem.write_observers.append(on_write)
    return seen


def expect(job, code=Err.NONE):
    codes = set().union(*(outcome.codes for outcome in job.expected.outcomes))
    assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {code.name}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_operator_edges(dut):
    env = await orc.make_env(dut, "test_filter_operator_edges")
    require_filter(env)
    env.mem.set_latency(read=20, read_jitter=20, write=20, write_jitter=40)
    env.mem.set_stall(r=0.1, w=0.2, b=0.2)
    rng = env.rng
    jobs = []
    for width in (8, 16, 32, 64):
        for signed in (False, True):
            stream, values = edge_stream(width, signed)
            kind = "signed" if signed else "unsigned"
            bounds_list = edge_values(width, signed)
            for op in Op:
                for position, bound in enumerate(bounds_list):
                    other = bounds_list[(position + 3) % len(bounds_list)]
                    open_op, open_bound = permissive(signed)
                    if (position + op) % 2:
                        fields = dict(op_a=op, bound_a=bound, op_b=open_op, bound_b=open_bound)
                        side = "A"
                    else:
                        fields = dict(op_a=open_op, bound_a=open_bound, op_b=op, bound_b=bound)
                        side = "B"
                    if position % 3 == 2:
                        fields.update(op_a=op, bound_a=bound, op_b=Op(rng.randrange(6)), bound_b=other)
                        side = "A and B"
                    jobs.append(env.job(stream, len(values), width=width, signed=signed, mode=Mode.PRED,
                                        bmo_enable=bool(position & 1), **fields,
                                        label=f"w{width} {kind} {op.name} on {side} at {bound}"))
    await env.run(jobs)
    for job in jobs:
        expect(job)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_every_mode(dut):
    env = await orc.make_env(dut, "test_filter_every_mode")
    require_filter(env)
    env.mem.set_latency(read=30, read_jitter=30, write=30, write_jitter=200)
    env.mem.set_stall(aw=0.3, w=0.3, b=0.3)
    bitmap_writes = count_bitmap_writes(env)
    rng = env.rng
    quiet = []
    loud = []
    for count in (1, 8, 63, 513, 2000):
        for width in (16, 64):
            signed = rng.random() < 0.5
            data, values = mixed_stream(rng, count, width, signed)
            ordered = sorted(values)
            predicate = dict(op_a=Op.GE, bound_a=ordered[len(values) // 3], op_b=Op.NE, bound_b=ordered[-1])
            for codec in (None, CODEC_ZLIB):
                stream = data if codec is None else stored_chunks(rng, data, largest=500)[0]
                extra = {} if codec is None else dict(codec=CODEC_ZLIB)
                label = f"x{count} w{width}{' zlib' if codec else ''}"
                spare = env.allocate(len(values) // 8 + 64)

                # bit 13 set where it means nothing, and a bitmap-out address of 0 when it is clear
                quiet.append(env.job(stream, count, width=width, signed=signed, mode=Mode.NONE, bmo_enable=True,
                                     bmo_addr=spare, label=f"none with bit 13 {label}", **extra))
                quiet.append(env.job(stream, count, width=width, signed=signed, mode=Mode.BITMAP, bmo_enable=True,
                                     bmo_addr=spare, label=f"bitmap with bit 13 {label}", **extra))
                quiet.append(env.job(stream, count, width=width, signed=signed, mode=Mode.PRED, bmo_enable=False,
                                     bmo_addr=0, label=f"predicate without bit 13 {label}", **predicate, **extra))
                loud.append(env.job(stream, count, width=width, signed=signed, mode=Mode.PRED, bmo_enable=True,
                                    label=f"predicate with bit 13 {label}", **predicate, **extra))
                loud.append(env.job(stream, count, width=width, signed=signed, mode=Mode.PRED_BITMAP,
                                    bmo_enable=rng.random() < 0.5, label=f"predicate and bitmap {label}",
                                    **predicate, **extra))
    spares = [(job.fields["bmo_addr"], env.mem.memory.read(job.fields["bmo_addr"], 64)) for job in quiet[:2]]
    await env.run(quiet)
    assert not bitmap_writes, f"bitmap writes at {[hex(address) for address in bitmap_writes[:4]]} with no " \
                              "job that writes a bitmap"
    for address, old in spares:
        assert env.mem.memory.read(address, 64) == old, f"bitmap bytes at {address:#x} changed"
    await env.run(loud)
    for job in quiet + loud:
        expect(job)
        written = job.expected.bitmap is not None
        assert written == (job in loud), f"model and test disagree on the bitmap of '{job.label}'"
    assert bitmap_writes, "no bitmap was written"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_refine_chain(dut):
    env = await orc.make_env(dut, "test_filter_refine_chain", enable=False)
    require_filter(env)
    env.mem.set_latency(read=20, read_jitter=40, write=100, write_jitter=400)
    env.mem.set_stall(aw=0.4, w=0.2, b=0.4)
    rng = env.rng
    jobs = []
    for round_number in range(4):
        count = rng.choice((9, 700, 1500, 4096 + 7))
        signed = round_number % 2 == 1
        data, values = mixed_stream(rng, count, 32, signed)
        ordered = sorted(values)
        first = env.job(data, count, width=32, signed=signed, mode=Mode.PRED, op_a=Op.GT,
                        bound_a=ordered[count // 5], op_b=Op.LE, bound_b=ordered[-1], bmo_enable=True,
                        label=f"round {round_number} predicate")
        second = env.job(data, count, width=32, signed=signed, mode=Mode.PRED_BITMAP, op_a=Op.LT,
                         bound_a=ordered[4 * count // 5], op_b=Op.NE, bound_b=ordered[count // 2],
                         bmi_addr=first.fields["bmo_addr"], label=f"round {round_number} refine")
        jobs += [first, second]

    # both jobs of a round are in flight together, the second reads the first one's bitmap
    await env.submit_all(jobs)
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    for first, second in zip(jobs[::2], jobs[1::2]):
        expect(second)
        bitmap = first.expected.bitmap
        marked = sum(bin(byte).count("1") for byte in bitmap)
        assert second.expected.rows <= marked, f"'{second.label}' does not refine the first bitmap"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_excess_values(dut):
    env = await orc.make_env(dut, "test_filter_excess_values")
    require_filter(env)
    env.mem.set_latency(read=40, read_jitter=40)
    rng = env.rng
    jobs = []
    for count in (1, 7, 8, 512, 1001, 1024):
        data, values = mixed_stream(rng, count + rng.choice((1, 9, 600)), 16)
        for mode in (Mode.BITMAP, Mode.PRED_BITMAP):
            # the bitmap-in window ends on a 4 KiB page end, so a read past it lands in the next page
            length = (count + 7) // 8
            address = env.allocate(2 * PAGE_BYTES, align=PAGE_BYTES) + PAGE_BYTES - (-(-length // 64) * 64)
            fields = dict(op_a=Op.GE, bound_a=values[1], op_b=Op.LE, bound_b=MASK64) if mode == Mode.PRED_BITMAP \
                else {}
            jobs.append(env.job(data, count, width=16, mode=mode, bmi_addr=address,
                                bitmap_in=rng.randbytes(length), label=f"{mode.name} count {count} of "
                                f"{len(values)}", **fields))

    # count 0 reads no bitmap at all
    data, values = mixed_stream(rng, 40, 16)
    for mode in (Mode.BITMAP, Mode.PRED_BITMAP):
        jobs.append(env.job(data, 0, width=16, capacity=64, mode=mode, label=f"{mode.name} count 0"))
        jobs.append(env.job(b"", 0, width=16, mode=mode, label=f"{mode.name} empty count 0"))
    await env.run(jobs)
    for job in jobs:
        if "empty" in job.label:
            expect(job)
        else:
            expect(job, Err.DEC_COUNT_OVER)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_modes_by_build(dut):
    env = await orc.make_env(dut, "test_filter_modes_by_build")
    data, values = mixed_stream(env.rng, 50, 32)
    count = len(values)
    built = env.flt_enable and orc.FILTER_BUILT
    jobs = []
    for mode in (Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP):
        jobs.append(env.job(data, count, width=32, mode=mode, op_a=Op.GE, bound_a=values[0], bmo_enable=True,
                            label=f"{mode.name}"))

        # in a build without the filter the mode check comes before the operator and window checks
        jobs.append(env.job(data, count, width=32, mode=mode, op_a=7, label=f"{mode.name} operator 7"))
        jobs.append(env.job(data, count, width=32, mode=mode, op_b=6, out_addr=(1 << 40) - 128,
                            label=f"{mode.name} operator 6, output past 2^40"))
    jobs.append(env.job(data, count, width=32, label="mode none"))
    await env.run(jobs)
    for job in jobs[:-1]:
        if not built:
            expect(job, Err.DESC_MODE)
        elif "operator" in job.label and job.descriptor.mode != Mode.BITMAP:
            expect(job, Err.DESC_OPERATOR)
        elif "2^40" in job.label:
            expect(job, Err.DESC_WINDOW)
        else:
            expect(job)
    expect(jobs[-1])
    dut._log.info("modes 1 to 3 checked against the %s build", "filter" if built else "FLT_ENABLE = 0")
    await env.finish()

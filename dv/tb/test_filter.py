import cocotb
from orcmodel import Err, Mode, Op, rlev2

import orc_env as orc
from orc_stim import bounds, mixed_stream

MASK64 = (1 << 64) - 1


def require_filter(env):
    assert env.flt_enable and orc.FILTER_BUILT, "filter tests need a build with the filter"


def around(signed, points, width=64):
    low, high = bounds(width, signed)
    values = [low, high, 0, 1, low + 1, high - 1]
    for point in points:
        values += [point - 1, point, point + 1]
    return [min(high, max(low, value)) for value in values]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_operators(dut):
    env = await orc.make_env(dut, "test_filter_operators")
    require_filter(env)
    jobs = []
    for signed in (False, True):
        low, high = bounds(64, signed)
        for bound in (low, high, 0, 1000, -7 if signed else 7):
            values = around(signed, [bound, 1000, 5]) * 3
            encoder = rlev2.Encoder(signed)
            encoder.direct(values)
            encoder.delta(sorted(values)[:20])
            stream = bytes(encoder.data)
            count = len(encoder.values)
            for op in Op:
                other = Op.NE if op != Op.NE else Op.GE
                jobs.append(env.job(stream, count, signed=signed, mode=Mode.PRED, op_a=op, bound_a=bound,
                                    op_b=other, bound_b=high if other == Op.NE else low,
                                    bmo_enable=bool(op & 1),
                                    label=f"{'signed' if signed else 'unsigned'} {op.name} {bound}"))
    # narrow outputs compare the decoded 64-bit value
    encoder = rlev2.Encoder(True)
    encoder.direct(list(range(-128, 128)))
    jobs.append(env.job(bytes(encoder.data), 256, width=8, signed=True, mode=Mode.PRED, op_a=Op.GE,
                        bound_a=-3, op_b=Op.LT, bound_b=100, bmo_enable=True, label="w8 window"))
    await env.run(jobs)
    for job in jobs:
        assert job.expected.status == orc.STATUS_DONE, f"model gives {job.expected.outcomes} for '{job.label}'"
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_bitmaps(dut):
    env = await orc.make_env(dut, "test_filter_bitmaps")
    require_filter(env)
    env.mem.set_latency(write=60, write_jitter=120)
    jobs = []
    for count in (1, 7, 8, 9, 1001, 4096 + 13):
        for signed in (False, True):
            data, values = mixed_stream(env.rng, count, 32, signed)
            kind = "signed" if signed else "unsigned"
            jobs.append(env.job(data, len(values), width=32, signed=signed, mode=Mode.BITMAP,
                                label=f"bitmap {kind} x{count}"))
            jobs.append(env.job(data, len(values), width=32, signed=signed, mode=Mode.PRED_BITMAP,
                                op_a=Op.GT, bound_a=values[len(values) // 2], op_b=Op.NE, bound_b=values[0],
                                label=f"predicate and bitmap {kind} x{count}"))
            jobs.append(env.job(data, len(values), width=32, signed=signed, mode=Mode.PRED, op_a=Op.LE,
                                bound_a=values[-1], op_b=Op.GE, bound_b=values[0] if signed else 0,
                                bmo_enable=False, label=f"predicate without bitmap {kind} x{count}"))

    # nothing selected, everything selected, and the edges of the window
    data, values = mixed_stream(env.rng, 700, 16)
    jobs.append(env.job(data, 700, width=16, mode=Mode.PRED, op_a=Op.LT, bound_a=0, bmo_enable=True,
                        label="nothing selected"))
    jobs.append(env.job(data, 700, width=16, mode=Mode.PRED, op_a=Op.GE, bound_a=0, op_b=Op.LE,
                        bound_b=MASK64, bmo_enable=True, label="everything selected"))
    jobs.append(env.job(data, 700, width=16, mode=Mode.BITMAP, bitmap_in=bytes([0xFF] * 88), capacity=700,
                        label="all marked, capacity short"))
    jobs.append(env.job(data, 650, width=16, mode=Mode.BITMAP, label="bitmap with excess values"))
    jobs.append(env.job(b"", 0, width=16, mode=Mode.PRED_BITMAP, label="empty predicate and bitmap"))
    await env.run(jobs)
    expected = {"all marked, capacity short": Err.OUT_OVERFLOW, "bitmap with excess values": Err.DEC_COUNT_OVER}
    for job in jobs:
        code = expected.get(job.label, Err.NONE)
        assert job.expected.record.code == code, f"model gives {job.expected.outcomes} for '{job.label}'"
    await env.finish()

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_chained(dut):
    env = await orc.make_env(dut, "test_filter_chained")
    require_filter(env)
    env.mem.set_latency(read=30, read_jitter=30, write=80, write_jitter=300)
    env.mem.set_stall(aw=0.3, w=0.3, b=0.3)
    for round_number in range(3):
        data, values = mixed_stream(env.rng, 3000, 64, True)
        count = len(values)
        ordered = sorted(values)
        first = env.job(data, count, signed=True, mode=Mode.PRED, op_a=Op.GE, bound_a=ordered[count // 4],
                        op_b=Op.LE, bound_b=ordered[-1], bmo_enable=True, label=f"round {round_number} predicate")
        shared = first.fields["bmo_addr"]
        second = env.job(data, count, signed=True, mode=Mode.PRED_BITMAP, op_a=Op.LE,
                         bound_a=ordered[3 * count // 4], op_b=Op.GE, bound_b=ordered[0], bmi_addr=shared,
                         bmo_addr=shared,
                         label=f"round {round_number} refine in place")
        third = env.job(data, count, signed=True, mode=Mode.BITMAP, bmi_addr=shared,
                        label=f"round {round_number} gather")
        await env.run([first, second, third])
        for job in (first, second, third):
            assert job.expected.status == orc.STATUS_DONE
        selected = [value for value in values if ordered[count // 4] <= value <= ordered[3 * count // 4]]
        assert third.expected.rows == len(selected), "the chain does not narrow as meant"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_filter_bitmap_retire(dut):
    env = await orc.make_env(dut, "test_filter_bitmap_retire")
    require_filter(env)
    for mode, enable in ((Mode.PRED, True), (Mode.PRED_BITMAP, False), (Mode.PRED, False), (Mode.BITMAP, False)):
        data, values = mixed_stream(env.rng, 100, 32)
        job = env.job(data, len(values), width=32, mode=mode, op_a=Op.GE, bound_a=values[7], op_b=Op.LE,
                      bound_b=MASK64, bmo_enable=enable, label=f"mode {mode.name} bitmap-out {enable}")
        await env.run([job])

        # the slot is handed back on the record's B response, with no later job to push it out
        async def retired():
            while await env.read(orc.RING_DONE) != env.tail:
                await cocotb.triggers.ClockCycles(dut.clk, 10)
        await env.watch(retired(), 3000, f"RING_DONE passing '{job.label}' after its record")
    await env.finish()

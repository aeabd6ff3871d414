import cocotb
from cocotb.triggers import ClockCycles
from orcmodel import Err, Mode, Op, rlev2

import orc_env as orc
from orc_env import WID_BITMAP, WID_OUTPUT
from orc_mem import BEAT_BYTES, PAGE_BYTES, cycle_now
from orc_stim import bounds, shaped_values

WIDTHS = (8, 16, 32, 64)
MODES = (Mode.NONE, Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP)
BURST_BYTES = 32 * BEAT_BYTES
# bytes asked for past the capacity; the job overflows by the next whole value
OVERFLOWS = (("a byte", 1), ("a beat", BEAT_BYTES), ("many beats", 40 * BEAT_BYTES))
HOLD_CYCLES = 2500


def beats_of(length):
    return -(-length // BEAT_BYTES)


class Chain:
    # windows back to back, each starting at the first beat after the last one the window before
    # touches, so that a beat past one window lands in the next job's window; bitmap-out windows
    # form a chain of their own
    def __init__(self, env, room=1 << 20, bitmaps=True):
        self.start = env.allocate(room, align=PAGE_BYTES)
        self.end = self.start + room
        self.cursor = self.start
        self.bitmaps = Chain(env, 1 << 16, bitmaps=False) if bitmaps else None

    def take(self, capacity):
        address = self.cursor
        self.cursor += beats_of(capacity) * BEAT_BYTES
        assert self.cursor <= self.end, "chain of output windows ran out of room"
        return address

    def page(self, offset):
        # the next window starts at this offset into a fresh page
        self.cursor = -(-self.cursor // PAGE_BYTES) * PAGE_BYTES + PAGE_BYTES + offset


class BurstOwners:
    # the strobe and beat monitors of the environment accept a write into the window of any job in
    # flight, so a stray beat into a neighbour's window needs this stricter check
    def __init__(self, env):
        self.env = env
        self.last = {}
        self.reached = set()
        env.mem.write_observers.append(self.on_write)

    def on_write(self, burst, beats):
        if burst.ident not in (WID_OUTPUT, WID_BITMAP):
            return
        kind = "output" if burst.ident == WID_OUTPUT else "bitmap-out"
        owners = []
        for address, _, _ in beats:
            holders = [job for job in self.env.live if job.windows.get(burst.ident) is not None
                       and job.windows[burst.ident].touches_beat(address)]
            if len(holders) != 1:
                raise AssertionError(f"{kind} beat {address:#x} of the burst at {burst.address:#x} touches the "
                                     f"windows of {len(holders)} jobs in flight")
            if holders[0] not in owners:
                owners.append(holders[0])
        if len(owners) > 1:
            names = ", ".join(f"'{job.label}' (ring {job.index})" for job in owners)
            raise AssertionError(f"{kind} burst at {burst.address:#x} of {burst.beats} beats spans the windows of "
                                 f"{names}")

        # a burst of an earlier job after one of a later job
        job = owners[0]
        position = self.env.submitted.index(job)
        if position < self.last.get(burst.ident, -1):
            later = self.env.submitted[self.last[burst.ident]]
            raise AssertionError(f"{kind} burst at {burst.address:#x} of '{job.label}' (ring {job.index}) after "
                                 f"a burst of the later '{later.label}' (ring {later.index})")
        self.last[burst.ident] = position
        if burst.ident == WID_OUTPUT:
            self.check_data(job, beats)
            window = job.windows[WID_OUTPUT]
            if any(address + BEAT_BYTES >= window.address + window.length for address, _, _ in beats):
                self.reached.add(job)

    def summary(self, jobs):
        overflowed = [job for job in jobs if job.expected.code == Err.OUT_OVERFLOW]
        reached = sum(job in self.reached for job in overflowed)
        return f"{reached} of {len(overflowed)} overflowing jobs wrote the last beat of their window"

    def check_data(self, job, beats):
        window = job.windows[WID_OUTPUT]
        result = job.expected.output
        for address, data, strobe in beats:
            for lane in range(BEAT_BYTES):
                if not strobe >> lane & 1:
                    continue
                offset = address + lane - window.address
                if offset >= len(result):
                    raise AssertionError(f"'{job.label}' (ring {job.index}) wrote output byte {offset} at "
                                         f"{address + lane:#x}, past its {len(result)} result bytes")
                if data[lane] != result[offset]:
                    raise AssertionError(f"'{job.label}' (ring {job.index}) output byte {offset} at "
                                         f"{address + lane:#x}: written {data[lane]:#04x}, model "
                                         f"{result[offset]:#04x}")


def make_job(env, chain, width, capacity, rows, mode=Mode.NONE, label=""):
    # rows is the number of rows the filter keeps; the predicate drops the rows that hold the
    # width's top value and the bitmap-in drops its own share
    rng = env.rng
    signed = rng.random() < 0.5
    low, high = bounds(width, signed)
    count = rows if mode == Mode.NONE else rows + rows // 3 + 1
    dropped = rng.sample(range(count), count - rows)
    by_bitmap = set(dropped[::2] if mode == Mode.PRED_BITMAP else dropped if mode == Mode.BITMAP else ())
    by_predicate = set(dropped) - by_bitmap
    values = [min(value, high - 1) for value in shaped_values(rng, count, width, signed)]
    for row in by_predicate:
        values[row] = high
    encoder = rlev2.Encoder(signed)
    stream = encoder.auto(values)

    fields = dict(mode=mode)
    if mode in (Mode.PRED, Mode.PRED_BITMAP):
        fields.update(op_a=Op.LT, bound_a=high, op_b=Op.GE, bound_b=low)
    if mode == Mode.PRED:
        fields["bmo_enable"] = rng.random() < 0.5
    if mode in (Mode.BITMAP, Mode.PRED_BITMAP):
        marked = sum(1 << row for row in range(count) if row not in by_bitmap)
        fields["bitmap_in"] = marked.to_bytes((count + 7) // 8, "little")
    if mode == Mode.PRED_BITMAP or fields.get("bmo_enable"):
        fields["bmo_addr"] = chain.bitmaps.take((count + 7) // 8)
    job = env.job(stream, count, width=width, signed=signed, capacity=capacity, out_addr=chain.take(capacity),
                  label=f"w{width} {mode.name} {label}", **fields)
    job.rows = rows
    return job


def victim(env, chain, width, capacity, over, mode=Mode.NONE, label=""):
    value_bytes = width // 8
    rows = -(-(capacity + over) // value_bytes)
    past = rows * value_bytes - capacity
    return make_job(env, chain, width, capacity, rows, mode, f"capacity {capacity} {label}over by {past}")


def neighbour(env, chain, width, mode=Mode.NONE, beats=None):
    # a job that fits its window, exactly or with a few spare bytes
    value_bytes = width // 8
    beats = beats or env.rng.choice((1, 2, 3))
    rows = beats * BEAT_BYTES // value_bytes - env.rng.choice((0, 0, 1))
    spare = env.rng.choice((0, 0, 1, value_bytes - 1))
    return make_job(env, chain, width, rows * value_bytes + spare, rows, mode, f"neighbour of {rows} rows")


def intended(job):
    # the model must agree with the test about which jobs overflow
    value_bytes = job.descriptor.width_bits // 8
    want = Err.OUT_OVERFLOW if job.rows * value_bytes > job.descriptor.out_cap else Err.NONE
    assert job.expected.code == want, \
        f"model gives {job.expected.outcomes} for '{job.label}', the test meant {want.name}"
    if want == Err.NONE:
        assert job.expected.rows == job.rows, f"'{job.label}' selects {job.expected.rows} rows, not {job.rows}"


async def overflow_env(dut, name, **latency):
    env = await orc.make_env(dut, name)
    assert env.flt_enable and orc.FILTER_BUILT, "the filter modes need a build with the filter"
    env.mem.set_latency(**latency)
    env.owners = BurstOwners(env)
    return env


async def run_checked(env, jobs):
    await env.run(jobs)
    for job in jobs:
        intended(job)
    env.dut._log.info(env.owners.summary(jobs))
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overflow_small_capacities(dut):
    env = await overflow_env(dut, "test_overflow_small_capacities", write=30, write_jitter=60)
    env.mem.set_stall(aw=0.2, w=0.2, b=0.2)
    chain = Chain(env)
    jobs = []
    for capacity in (0, 1, 63, 64, 65):
        for width in WIDTHS:
            for label, over in OVERFLOWS:
                jobs += [victim(env, chain, width, capacity, over, label=f"asked {label} more, "),
                         neighbour(env, chain, width)]
    await run_checked(env, jobs)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overflow_bursts_and_pages(dut):
    env = await overflow_env(dut, "test_overflow_bursts_and_pages", write=30, write_jitter=30)
    chain = Chain(env, room=1 << 22)
    # capacity, offset of the window into its page
    places = [
        (BURST_BYTES - BEAT_BYTES, 0),
        (BURST_BYTES - BEAT_BYTES, PAGE_BYTES - BURST_BYTES + BEAT_BYTES),
        (BURST_BYTES - BEAT_BYTES + 1, BEAT_BYTES),
        (BURST_BYTES, PAGE_BYTES - BURST_BYTES),
        (1024 + 65, PAGE_BYTES - 1024),
        (PAGE_BYTES, 0),
        (PAGE_BYTES - 1, BEAT_BYTES),
        (PAGE_BYTES + 1, 3 * BEAT_BYTES),
    ]
    jobs = []
    number = 0
    for capacity, offset in places:
        for label, over in OVERFLOWS:
            width = WIDTHS[number % len(WIDTHS)]
            number += 1

            # the neighbour before ends where the window under test starts
            chain.page(offset - 2 * BEAT_BYTES)
            jobs += [neighbour(env, chain, width, beats=2),
                     victim(env, chain, width, capacity, over, label=f"at page offset {offset}, asked {label} more, "),
                     neighbour(env, chain, width)]

    # large windows over several pages
    for capacity, offset, width, over in ((3 * PAGE_BYTES + 700, 1536, 16, 200 * BEAT_BYTES),
                                          (16 * PAGE_BYTES + 1, 0, 32, 1)):
        chain.page(offset - BEAT_BYTES)
        jobs += [neighbour(env, chain, width, beats=1),
                 victim(env, chain, width, capacity, over, label=f"at page offset {offset}, "),
                 neighbour(env, chain, width)]
    await run_checked(env, jobs)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overflow_filter_modes(dut):
    env = await overflow_env(dut, "test_overflow_filter_modes", write=20, write_jitter=40)
    env.mem.set_stall(w=0.1)
    rng = env.rng
    chain = Chain(env)
    jobs = []
    for width in WIDTHS:
        value_bytes = width // 8
        for mode in MODES:
            # the first value past the window starts at a random lane of beat 0, 31 or 32 of the
            # job, or straddles the end of the window where the width allows it
            beat = rng.choice((0, 31, 32))
            lane = rng.randrange(0, BEAT_BYTES, value_bytes)
            if value_bytes > 1 and rng.random() < 0.5:
                lane += rng.randrange(1, value_bytes)
            jobs.append(victim(env, chain, width, beat * BEAT_BYTES + lane, 1, mode,
                               label=f"first value past at beat {beat} lane {lane}, "))
            jobs.append(neighbour(env, chain, width, mode))
            jobs.append(victim(env, chain, width, rng.randrange(1, 6 * BEAT_BYTES), 20 * BEAT_BYTES, mode))
            jobs.append(neighbour(env, chain, width, rng.choice(MODES)))
    await run_checked(env, jobs)


def stall_jobs(env, chain, rng):
    # the first victim's bursts fit in the eight that may be outstanding, but not in the write
    # buffer; the bitmap-in job comes last, because its reads wait for the B responses of every
    # job before it
    jobs = [victim(env, chain, 16, 3 * PAGE_BYTES - BEAT_BYTES, BEAT_BYTES)]
    jobs.append(neighbour(env, chain, 64, Mode.NONE))
    jobs.append(victim(env, chain, 8, rng.randrange(1, 4 * BEAT_BYTES), 30 * BEAT_BYTES, Mode.PRED))
    jobs.append(victim(env, chain, 32, 0, BEAT_BYTES))
    jobs.append(victim(env, chain, 64, BURST_BYTES, 1))
    jobs.append(neighbour(env, chain, 32, Mode.PRED))
    jobs.append(victim(env, chain, 16, rng.randrange(1, 8 * BEAT_BYTES), 8 * BEAT_BYTES, Mode.PRED_BITMAP))
    return jobs


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overflow_write_stalls(dut):
    env = await overflow_env(dut, "test_overflow_write_stalls", write=40)
    rng = env.rng

    # awready, wready and bvalid each held low while the jobs overflow, then the same with aborts
    # of the first two victims in the middle of the hold
    everything = []
    for channel, aborts in (("aw", False), ("w", False), ("b", False), ("aw", True), ("b", True)):
        chain = Chain(env)
        jobs = stall_jobs(env, chain, rng)
        everything += jobs
        env.mem.set_stall(**{channel: 1.0})
        before = env.mem.stats["w"]
        for job in jobs:
            await env.submit(job)
        await ClockCycles(dut.clk, HOLD_CYCLES // 2)
        if aborts:
            for job in (jobs[0], jobs[2]):
                await env.write_ok(orc.ABORT, job.index)
                job.outcomes = job.expected.outcomes + [env.aborted()]
        await ClockCycles(dut.clk, HOLD_CYCLES // 2)
        dut._log.info("%s held: %d W beats taken, %d records", channel, env.mem.stats["w"] - before,
                      sum(job.record is not None for job in jobs))
        env.mem.set_stall(**{channel: 0.0})
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
            intended(job)
            dut._log.info("'%s': %s", job.label, orc.describe_record(job.record))
        await env.write_ok(orc.ABORT_INFO, 1)
    dut._log.info(env.owners.summary(everything))
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overflow_abort_sweep(dut):
    env = await overflow_env(dut, "test_overflow_abort_sweep", write=30)

    def trio():
        chain = Chain(env)
        return [neighbour(env, chain, 32, beats=3),
                victim(env, chain, 64, 20 * BEAT_BYTES + 24, 1, label="swept, "),
                neighbour(env, chain, 32, Mode.PRED, beats=2)]

    # the victim's record without an abort, counted from the hand-over
    jobs = trio()
    await env.submit_all(jobs)
    start = cycle_now()
    for job in jobs:
        await env.wait_job(job)
        if job is jobs[1]:
            last = cycle_now() - start
        env.check(job)
        intended(job)
    dut._log.info("victim record %d cycles after the hand-over, %s", last, env.owners.summary(jobs))

    # aborts of the victim every five cycles over the stretch before its record where the
    # overflow is found, then of the job after it and abort-all in the same stretch
    points = [("victim", last - delay) for delay in range(200, 120, -40)]
    points += [("victim", last - delay) for delay in range(120, 15, -5)]
    points += [("next", last - delay) for delay in (60, 45, 30, 15)]
    points += [("all", last - delay) for delay in (55, 40, 25)]
    seen = {}
    for target, delay in points:
        jobs = trio()
        await env.submit_all(jobs)
        start = cycle_now()
        await ClockCycles(dut.clk, delay)
        aborted_at = cycle_now() - start
        if target == "all":
            await env.write_ok(orc.ABORT, orc.ABORT_ALL)
            for job in jobs:
                job.outcomes = job.expected.outcomes + [env.aborted()]
        else:
            job = jobs[1] if target == "victim" else jobs[2]
            await env.write_ok(orc.ABORT, job.index)
            job.outcomes = job.expected.outcomes + [env.aborted()]
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
            intended(job)
        status = orc.STATUS_NAMES[(jobs[1].record[0] >> 8) & 3]
        if target == "victim":
            seen[status] = seen.get(status, 0) + 1
        info = await env.read(orc.ABORT_INFO)
        dut._log.info("abort of %s at cycle %d: victim %s, next %s, ABORT_INFO %#x", target, aborted_at,
                      orc.describe_record(jobs[1].record), orc.describe_record(jobs[2].record), info)
        if target == "victim" and status == "aborted":
            assert not info & 1, f"abort of active ring {jobs[1].index} flagged as ignored"
        await env.write_ok(orc.ABORT_INFO, 1)
        if target == "all":
            await env.wait_idle()
            await env.enable()
    assert seen.get("aborted") and seen.get("error"), f"the aborts did not straddle the overflow: {seen}"
    dut._log.info(env.owners.summary(env.submitted))
    await env.finish()

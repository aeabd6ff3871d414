import os

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from orcmodel import Mode, Op, chunks

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_OUTPUT, WID_RECORD
from orc_mem import PAGE_BYTES, cycle_now
from orc_stim import auto_stream, delta_stream, direct_stream, mixed_stream, repeat_stream

ENGINES = 8
TARGET_CYCLES = 4000
TARGET_LATENCY = 150
SLOT_DRAINING = 2
CASES = ("ring", "mixed", "draining")


async def first_cycle(dut, condition):
    while True:
        await RisingEdge(dut.clk)
        if condition():
            return cycle_now()


def abort_accepted(env):
    # the register takes the write once both AW and W have been accepted
    dut = env.dut
    seen = {}

    def condition():
        if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1 \
                and int(dut.s_axil_awaddr.value) & 0xFFC == orc.ABORT:
            seen["aw"] = True
        if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1 \
                and int(dut.s_axil_wdata.value) >> 31 & 1:
            seen["w"] = True
        if len(seen) < 2:
            return False
        seen["records"] = len(env.records)
        seen["answered"] = env.records_answered
        seen["live"] = list(env.live)
        return True
    return seen, cocotb.start_soon(first_cycle(dut, condition))


def reading_jobs(env):
    # jobs with a read burst still queued in the memory model
    busy = []
    for queue in env.mem.read_queues.values():
        for burst in queue:
            for job in env.live:
                kind = "bitmap_in" if burst.ident == 9 else "stream"
                window = job.windows.get(kind)
                if window is not None and window.touches_beat(burst.address // 64 * 64) and job not in busy:
                    busy.append(job)
    return busy


class AbortAll:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.start = None
        self.idle = None

    async def fire(self, active=()):
        env = self.env
        seen, accepted = abort_accepted(env)
        self.idle = cocotb.start_soon(first_cycle(self.dut, lambda: self.dut.irq.value == 1))
        await env.write_ok(orc.ABORT, orc.ABORT_ALL)
        self.start = await env.watch(accepted, 100, "ABORT write handshake")

        # slots held by records still waiting for their B response leave fewer for fetched jobs,
        # and a job past them was never fetched, so it reads and writes nothing but its record
        fetched_at_most = 4 - (seen["records"] - seen["answered"])
        for position, job in enumerate(seen["live"]):
            if job in active:
                job.outcomes = [env.aborted()]
            elif position >= fetched_at_most:
                job.outcomes = [env.aborted()]
                job.windows = {WID_RECORD: job.windows[WID_RECORD]}
            else:
                job.outcomes = [env.aborted()] + job.expected.outcomes
        return seen["live"]

    async def settle(self, jobs, label):
        env = self.env
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        done = await env.watch(self.idle, 20000, f"IDLE interrupt after abort-all ({label})")
        cycles = done - self.start
        status = await env.read(orc.STATUS)
        assert status & 3 == 1, f"STATUS {status:#x} after the IDLE interrupt ({label})"
        assert await env.read(orc.CTRL) == 0, "abort-all left ENABLE set"
        await env.write_ok(orc.IRQ_STATUS, 0x3F)
        self.dut._log.info("abort-all %s: idle after %d cycles", label, cycles)
        return cycles


async def fresh_job(env, label):
    env.mem.set_latency(read=30, read_jitter=30, write=30, write_jitter=30)
    env.mem.set_stall(ar=0.1, r=0.1, aw=0.1, w=0.1, b=0.1)
    await env.enable()
    data, values = auto_stream(env.rng, 3000, 32, True)
    kinds = chunks.ZLIB if env.inf_enable else chunks.STORED
    cut = len(data) // 3
    stream = chunks.frame(data, [(cut, kinds), (cut, chunks.STORED), (len(data) - 2 * cut, kinds)])
    jobs = [env.job(stream, len(values), width=32, signed=True, codec=CODEC_ZLIB, label=f"{label} zlib"),
            env.job(data, len(values), width=32, signed=True, label=f"{label} none")]
    await env.run(jobs)
    for job in jobs:
        assert job.expected.status == orc.STATUS_DONE
    await env.finish()


def big_jobs(env, number, values=6000, width=64, label="job"):
    jobs = []
    for index in range(number):
        data, decoded = direct_stream(env.rng, values, width)
        jobs.append(env.job(data, len(decoded), width=width, label=f"{label} {index}"))
    return jobs


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_abort_all_reads_outstanding(dut):
    env = await orc.make_env(dut, "test_abort_all_reads_outstanding", irq=orc.IRQ_IDLE)
    env.mem.set_latency(read=1500, read_jitter=300)
    jobs = big_jobs(env, 7)
    await env.submit_all(jobs)

    async def reads_out():
        while env.mem.reads_outstanding < 12:
            await ClockCycles(dut.clk, 5)
    await env.watch(reads_out(), 5000, "twelve reads outstanding")
    abort = AbortAll(env)
    active = reading_jobs(env)
    assert active, "no job has reads outstanding"
    waiting = await abort.fire(active)
    await abort.settle(waiting, "reads outstanding")
    await fresh_job(env, "after reads outstanding")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_abort_all_half_burst(dut):
    env = await orc.make_env(dut, "test_abort_all_half_burst", irq=orc.IRQ_IDLE)
    env.mem.set_latency(read=20, write=40)
    env.mem.set_stall(w=0.8)
    jobs = big_jobs(env, 5, values=8000)
    victim = jobs[0]
    halfway = Event()
    progress = {}

    def on_beat(burst, address, strobe):
        if burst.ident != WID_OUTPUT:
            return
        progress[burst] = progress.get(burst, 0) + 1
        window = victim.windows[WID_OUTPUT]
        if not halfway.is_set() and burst.beats >= 16 and window.holds(burst.address) \
                and burst.address > window.address and progress[burst] == burst.beats // 2:
            progress["chosen"] = burst
            halfway.set()

    env.mem.w_beat_observers.append(on_beat)
    await env.submit_all(jobs)
    await env.watch(halfway.wait(), 50000, "an output burst of the victim half sent")
    burst = progress["chosen"]
    abort = AbortAll(env)
    waiting = await abort.fire([victim])
    sent = progress[burst]
    dut._log.info("abort-all took with %d of %d beats of the burst at %#x sent", sent, burst.beats, burst.address)
    assert sent < burst.beats, "the burst was complete before abort-all took effect"
    await abort.settle(waiting, "write burst half sent")
    assert progress[burst] == burst.beats, "the half-sent burst was not completed"
    await fresh_job(env, "after a half-sent burst")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_abort_all_record_in_flight(dut):
    env = await orc.make_env(dut, "test_abort_all_record_in_flight", irq=orc.IRQ_IDLE)
    env.mem.set_latency(read=40, write=900)
    jobs = []
    for index in range(6):
        data, values = mixed_stream(env.rng, 200 if index == 0 else 5000, 32)
        jobs.append(env.job(data, len(values), width=32, label=f"record window {index}"))
    record_sent = Event()

    def on_write(burst, beats):
        if burst.ident == WID_RECORD and not record_sent.is_set():
            record_sent.set()

    env.mem.write_observers.append(on_write)
    await env.submit_all(jobs)
    await env.watch(record_sent.wait(), 50000, "the first record write")
    first = jobs[0]
    assert first.record is not None and env.records_answered == 0
    abort = AbortAll(env)
    waiting = await abort.fire()
    assert first not in waiting
    await abort.settle(waiting, "record write in flight")
    env.check(first)
    await ClockCycles(dut.clk, 200)
    assert len(env.records) == len(jobs), f"{len(env.records)} records for {len(jobs)} jobs"
    assert await env.read(orc.GLOBAL_ERR) == 0
    assert await env.read(orc.RING_DONE) == env.tail
    await fresh_job(env, "after a record in flight")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_abort_all_pool_empty(dut):
    env = await orc.make_env(dut, "test_abort_all_pool_empty", irq=orc.IRQ_IDLE)
    env.mem.set_latency(read=30, write=30)
    env.mem.set_stall(aw=1.0)
    data, values = direct_stream(env.rng, 45000, 64)
    victim = env.job(data, len(values), label="fills the staging pool")
    reads = []
    env.mem.read_observers.append(lambda burst: reads.append((cycle_now(), burst.beats)))
    await env.submit(victim)

    # with every write held the stream backs up until staging has no free page
    async def stalled():
        while not reads or cycle_now() - reads[-1][0] < 3000:
            await ClockCycles(dut.clk, 100)
    await env.watch(stalled(), 60000, "stream reads stalling behind a full staging pool")
    fetched = 64 * sum(beats for _, beats in reads)
    dut._log.info("stream reads stalled after %d bytes", fetched)
    assert fetched >= 240 * 1024, f"stream reads stalled after {fetched} bytes, before staging can be full"
    assert fetched < len(data), "the whole stream was read"
    abort = AbortAll(env)
    waiting = await abort.fire([victim])
    env.mem.set_stall(aw=0.0)
    await abort.settle(waiting, "staging pool empty")
    await fresh_job(env, "after an empty pool")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_abort_all_engines_busy(dut):
    env = await orc.make_env(dut, "test_abort_all_engines_busy", irq=orc.IRQ_IDLE)
    assert env.inf_enable, "every engine busy needs an INF_ENABLE = 1 build"
    env.mem.set_latency(read=600, read_jitter=100)
    jobs = []
    for index in range(3):
        # chunks of 40 KB that barely compress keep an engine fetching for about 20 read latencies
        data, values = direct_stream(env.rng, 45000, 64)
        step = len(data) // 9
        plan = [(step, chunks.ZLIB)] * 8 + [(len(data) - 8 * step, chunks.ZLIB)]
        jobs.append(env.job(chunks.frame(data, plan), len(values), codec=CODEC_ZLIB, label=f"engines {index}"))
    await env.submit_all(jobs)

    def engines_reading():
        return {ident for ident, queue in env.mem.read_queues.items() if 1 <= ident <= ENGINES and queue}

    async def all_busy():
        while len(engines_reading()) < ENGINES:
            await ClockCycles(dut.clk, 4)
    await env.watch(all_busy(), 30000, "reads outstanding on all eight engines")
    abort = AbortAll(env)
    waiting = await abort.fire(reading_jobs(env))
    await abort.settle(waiting, "every engine busy")
    await fresh_job(env, "after every engine busy")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_abort_all_idle_rate(dut):
    env = await orc.make_env(dut, "test_abort_all_idle_rate", irq=orc.IRQ_IDLE)
    worst = 0
    for moment in (300, 1500, 4000):
        env.mem.set_latency(read=150, write=150)
        env.mem.set_stall(ar=0, r=0, aw=0, w=0, b=0)
        jobs = big_jobs(env, 4, values=9000, label=f"at {moment}")
        if env.inf_enable:
            data, values = mixed_stream(env.rng, 9000, 64)
            step = len(data) // 8
            plan = [(step, chunks.ZLIB)] * 7 + [(len(data) - 7 * step, chunks.ZLIB)]
            jobs.insert(1, env.job(chunks.frame(data, plan), len(values), codec=CODEC_ZLIB,
                                   label=f"at {moment} compressed"))
        jobs += big_jobs(env, 3, values=200, label=f"queued at {moment}")
        await env.submit_all(jobs)
        await ClockCycles(dut.clk, moment)
        abort = AbortAll(env)
        waiting = await abort.fire(reading_jobs(env))
        worst = max(worst, await abort.settle(waiting, f"{moment} cycles in"))
        await env.enable()
    print(f"RATE abort-all idle {worst} cycles (target {TARGET_CYCLES})", flush=True)
    assert worst <= TARGET_CYCLES, f"abort-all took {worst} cycles to idle"
    await fresh_job(env, "after the idle measurements")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_recovery_rate(dut):
    env = await orc.make_env(dut, "test_recovery_rate", enable=False)
    env.mem.set_latency(read=150, write=150)
    worst = 0
    for which in (1, 6, 20):
        victim = big_jobs(env, 1, values=12000, label=f"read error on burst {which}")[0]
        behind = big_jobs(env, 3, values=5000, label=f"behind burst {which}")
        victim.outcomes = [env.bus_error("BUS_READ")]
        bursts = []

        def fault(burst):
            stream = victim.windows.get("stream")
            if burst.ident == 0 and stream is not None and stream.touches_beat(burst.address // 64 * 64):
                bursts.append(burst)
                if len(bursts) == which:
                    return burst.beats - 1
            return None

        env.mem.read_fault = fault
        await env.submit_all([victim] + behind)
        record = victim.fields["record_addr"] & ~0x3F
        error_seen = cocotb.start_soon(first_cycle(dut, lambda: dut.m_axi_rvalid.value == 1
                                                   and dut.m_axi_rready.value == 1 and int(dut.m_axi_rresp.value)))
        record_written = cocotb.start_soon(first_cycle(dut, lambda: dut.m_axi_awvalid.value == 1
                                                       and dut.m_axi_awready.value == 1
                                                       and int(dut.m_axi_awid.value) == WID_RECORD
                                                       and int(dut.m_axi_awaddr.value) == record))
        await env.enable()
        for job in [victim] + behind:
            await env.wait_job(job)
            env.check(job)
        detected = await env.watch(error_seen, 1000, "the RRESP error beat")
        written = await env.watch(record_written, 1000, "the record AW of the failed job")
        cycles = written - detected
        dut._log.info("read error on burst %d: record %d cycles after the error beat", which, cycles)
        worst = max(worst, cycles)
        env.mem.read_fault = None
        await env.finish()
        await env.enable(False)
    print(f"RATE recovery {worst} cycles (target {TARGET_CYCLES})", flush=True)
    assert worst <= TARGET_CYCLES, f"the failed job's record came {worst} cycles after the error"


class WritePeaks:
    # write bursts and records still without a B response, at their peak since the last clear
    def __init__(self, env):
        self.env = env
        self.output_seen = Event()
        self.clear()
        env.mem.write_observers.append(self.on_write)

    def clear(self):
        self.writes = 0
        self.records = 0
        self.first_record = None

    def on_write(self, burst, beats):
        env = self.env
        self.writes = max(self.writes, env.mem.writes_outstanding + 1)
        if burst.ident == WID_OUTPUT:
            self.output_seen.set()
        if burst.ident == WID_RECORD:
            self.records = max(self.records, len(env.records) - env.records_answered)
            if self.first_record is None:
                self.first_record = cycle_now()


def mixed_job(env, label):
    # 5,000 to 20,000 values of one run mix at one width, zlib and filter modes where built
    rng = env.rng
    width = rng.choice((8, 16, 32, 64))
    signed = rng.random() < 0.5
    count = rng.randint(5000, 20000)
    maker = rng.choice((auto_stream, mixed_stream, direct_stream, delta_stream, repeat_stream))
    if maker is repeat_stream:
        data, values = repeat_stream(rng, count // 6, width, signed)
    elif maker is auto_stream:
        data, values = auto_stream(rng, count, width, signed, patched=orc.PB_BUILT)
    else:
        data, values = maker(rng, count, width, signed)
    fields = {}
    stream = data
    if env.inf_enable and rng.random() < 0.3:
        pieces = rng.randint(1, 6)
        step = len(data) // pieces
        kinds = [rng.choice((chunks.ZLIB, chunks.ZLIB, chunks.STORED)) for _ in range(pieces)]
        plan = [(step, kind) for kind in kinds[:-1]] + [(len(data) - step * (pieces - 1), kinds[-1])]
        stream = chunks.frame(data, plan)
        fields["codec"] = CODEC_ZLIB
    if env.flt_enable and orc.FILTER_BUILT and rng.random() < 0.4:
        ordered = sorted(values)
        fields.update(mode=rng.choice((Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP)), op_a=Op.GE,
                      bound_a=ordered[rng.randrange(len(ordered) // 2)], op_b=Op.LE,
                      bound_b=ordered[-1 - rng.randrange(len(ordered) // 4)], bmo_enable=rng.random() < 0.7)
    name = f"{label} w{width} x{len(values)}{' zlib' if 'codec' in fields else ''}" \
           f"{' mode %d' % fields['mode'] if 'mode' in fields else ''}"
    return env.job(stream, len(values), width=width, signed=signed, label=name, **fields)


def oldest_draining(dut):
    # the oldest job has passed its end of job and a burst of its waits for an address slot
    slots = dut.u_job.u_slots
    writer = dut.u_job.u_wr
    oldest = int(slots.free_ptr_q.value) % 4
    state = int(slots.state_q.value) >> (2 * oldest) & 3
    queued = int(writer.wr_out_burst_valid.value) or int(writer.wr_bmp_burst_valid.value)
    return state == SLOT_DRAINING and queued


async def full_ring_trial(env, peaks, write_latency, case, order, label):
    dut = env.dut
    env.mem.set_latency(read=TARGET_LATENCY, write=write_latency, read_jitter=0, write_jitter=0)
    env.mem.set_stall(ar=0, r=0, aw=0, w=0, b=0)
    if case == "ring":
        jobs = big_jobs(env, 4, values=32000, label=f"{label} running")
        jobs += big_jobs(env, orc.RING_SLOTS - 1 - len(jobs), values=200, label=f"{label} queued")
    else:
        first = 1 if case == "draining" else 0
        jobs = [mixed_job(env, f"{label} {index}") for index in range(first, orc.RING_SLOTS - 1)]
    if case == "draining":
        # With page-aligned output, bursts 8 k + 1 and 8 k + 2 fill the two halves while the bursts
        # before them hold every address slot, so a job of that many bursts ends with its last
        # bursts waiting for a slot at long latencies.
        bursts = 8 * env.rng.randint(2, 4) + env.rng.randint(1, 2)
        beats = 32 * (bursts - 1) + env.rng.randint(1, 32)
        data, values = direct_stream(env.rng, 8 * beats, 64)
        jobs.insert(0, env.job(data, len(values), out_addr=env.allocate(64 * beats, align=PAGE_BYTES),
                               label=f"{label} leader"))
    peaks.output_seen.clear()
    await env.submit_all(jobs)

    if case == "ring":
        await env.watch(peaks.output_seen.wait(), 20000, f"the first output write ({label})")
        await ClockCycles(dut.clk, order)
    elif case == "mixed":
        await ClockCycles(dut.clk, order)
    else:
        async def leader_draining():
            while not oldest_draining(dut):
                await RisingEdge(dut.clk)
        await env.watch(leader_draining(), 60000, f"the leader draining ({label})")

    abort = AbortAll(env)
    retired = len(env.records)
    waiting = await abort.fire(reading_jobs(env))
    peaks.clear()
    if case == "ring":
        assert len(waiting) == len(jobs), \
            f"{len(jobs) - len(waiting)} jobs had their record before abort-all ({label})"
        assert env.mem.writes_outstanding, f"no write outstanding at abort-all ({label})"
    cycles = await abort.settle(waiting, label)
    assert len(env.records) == len(env.submitted), f"{len(env.records)} records for {len(env.submitted)} jobs"
    assert await env.read(orc.RING_DONE) == env.tail
    dut._log.info("%s: %d records left at abort-all, records began %d cycles after it, at most %d records and "
                  "%d writes outstanding", label, len(env.records) - retired,
                  peaks.first_record - abort.start, peaks.records, peaks.writes)

    await env.enable()
    data, values = direct_stream(env.rng, 3000, 64)
    follower = env.job(data, len(values), label=f"{label} follower")
    await env.run(follower)
    assert follower.expected.status == orc.STATUS_DONE
    assert len(env.records) == len(env.submitted), f"{len(env.records)} records for {len(env.submitted)} jobs"
    return cycles


def idle_bound(latency):
    # The records of the four slots held at the abort wait for two write latencies, one for the
    # eight bursts holding every address slot and one for the bursts of a draining job queued
    # behind them (81 buffered beats and 19 cycles of pipeline), or at short latencies for the
    # teardown of a killed job (its reads and the staging walk). Fifteen records in order then
    # take four rounds of a latency, each slot being freed by its record's B response, plus 30
    # cycles a round, two more descriptor fetches of 22 cycles and 8 cycles to the irq pin.
    first_records = max(2 * latency + 100, 504)
    return first_records + 4 * latency + 142


# ABORT_ALL_LATENCIES (write-response latencies, comma-separated), ABORT_ALL_TRIALS (per latency) and
# ABORT_ALL_CASES set up a sweep. The regression runs the target latency alone, and make rate adds
# 1,500 cycles. Trials take the cases in turn: the running jobs and small queued jobs of "ring",
# the random jobs of "mixed" aborted 500 to 5,000 cycles after the hand-over, and "draining", whose
# oldest job is aborted once it has ended and waits with a burst for the writer's address slots.
@cocotb.test(timeout_time=10000, timeout_unit="ms")
async def test_abort_all_full_ring_rate(dut):
    env = await orc.make_env(dut, "test_abort_all_full_ring_rate", irq=orc.IRQ_IDLE)
    latencies = [int(item) for item in os.environ.get("ABORT_ALL_LATENCIES", str(TARGET_LATENCY)).split(",")]
    trials = int(os.environ.get("ABORT_ALL_TRIALS", "9"))
    cases = os.environ.get("ABORT_ALL_CASES", ",".join(CASES)).split(",")
    assert trials > 0 and latencies and set(cases) <= set(CASES), "no abort-all trial to run"
    peaks = WritePeaks(env)
    worst = {}
    for latency in latencies:
        figures = {case: [] for case in cases}
        for trial in range(trials):
            case = cases[trial % len(cases)]
            turn = trial // len(cases)
            if case == "ring":
                turns = -(-trials // len(cases))
                order = turn * 3000 // turns + env.rng.randrange(300)
                label = f"{latency}-cycle writes, abort {order} cycles after the first output"
            elif case == "mixed":
                order = env.rng.randint(500, 5000)
                label = f"{latency}-cycle writes, mixed jobs, abort {order} cycles after the hand-over"
            else:
                order = 0
                label = f"{latency}-cycle writes, abort with the oldest job draining, trial {turn}"
            cycles = await full_ring_trial(env, peaks, latency, case, order, label)
            print(f"TRIAL abort-all {case} {latency} {cycles}", flush=True)
            figures[case].append(cycles)
        every = [cycles for case in cases for cycles in figures[case]]
        worst[latency] = max(every)
        detail = ", ".join(f"{case} {max(figures[case])}" for case in cases if figures[case])
        print(f"RATE abort-all idle, full ring, {latency}-cycle write responses {worst[latency]} cycles, "
              f"worst of {trials} from {min(every)} ({detail}), bound {idle_bound(latency)}, "
              f"margin {idle_bound(latency) - worst[latency]} (target {TARGET_CYCLES} at {TARGET_LATENCY})",
              flush=True)

    reached = max(latency for latency in range(TARGET_CYCLES) if idle_bound(latency) <= TARGET_CYCLES)
    print(f"RATE abort-all idle, full ring, the bound meets the target up to {reached}-cycle write responses",
          flush=True)
    over = {latency: cycles for latency, cycles in worst.items() if cycles > idle_bound(latency)}
    assert not over, f"abort-all idle times above the bound: {over}"
    if TARGET_LATENCY in worst:
        assert worst[TARGET_LATENCY] <= TARGET_CYCLES, \
            f"abort-all on a full ring took {worst[TARGET_LATENCY]} cycles to idle"

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from orcmodel import chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_OUTPUT, WID_RECORD
from orc_mem import cycle_now
from orc_stim import auto_stream, direct_stream, mixed_stream


def small_job(env, label, values=200):
    width = env.rng.choice((8, 16, 32, 64))
    data, decoded = mixed_stream(env.rng, values, width)
    return env.job(data, len(decoded), width=width, label=label)


def unrun(job):
    # a job retired without running reads and writes nothing but its record
    job.windows = {WID_RECORD: job.windows[WID_RECORD]}


def short_chunk_job(env, label, values, width):
    data, decoded = auto_stream(env.rng, values, width)
    plan = []
    left = len(data)
    while left:
        size = min(left, env.rng.randint(40, 160))
        plan.append((size, chunks.ZLIB))
        left -= size
    job = env.job(chunks.frame(data, plan), len(decoded), width=width, codec=CODEC_ZLIB, label=label)
    return job, len(plan)


def wide_run(values):
    encoder = rlev2.Encoder(False)
    encoder.direct(values)
    return bytes(encoder.data)


def engine_request_stream(rng, chunk_count):
    # A compressed body that crosses two 1 KiB lines within 32 beats is fetched as three
    # requests raised at once, so its engine waits behind a full request slice while reads are
    # held. Long stored-block chunks keep the other engines asking for 16 beats at a time.
    stream = bytearray()
    values = []
    for _ in range(chunk_count):
        if rng.random() < 0.15:
            count = rng.randint(400, 1200)
            run = [rng.getrandbits(63) for _ in range(count)]
            raw = b"".join(wide_run(run[start:start + 512]) for start in range(0, count, 512))
            body = chunks.deflate(raw, 0)
            stream += chunks.header(len(body), False) + body
            values += run
            continue

        # stored filler that moves the body into the upper part of its line
        start = (len(stream) + 3) % 1024
        if start < 384:
            count = ((rng.randint(512, 1000) - len(stream) - 8) % 1024) // 8
            filler = [rng.getrandbits(63) for _ in range(max(count, 1))]
            raw = wide_run(filler)
            stream += chunks.header(len(raw), True) + raw
            values += filler
            start = (len(stream) + 3) % 1024

        low = 2048 - start + 1
        high = 2048 - start % 64
        pool = [rng.getrandbits(63) for _ in range(300)]
        count = rng.randint(low, high) // 8
        while True:
            body = chunks.deflate(wide_run(pool[:count]))
            if len(body) < low:
                count += 1
            elif len(body) > high:
                count -= 1
            else:
                break
        stream += chunks.header(len(body), False) + body
        values += pool[:count]
    return bytes(stream), values


class KilledRequestCount:
    # Counts engine requests of the killed slot that wait in front of a full request slice at
    # the kill, and how long each waits until the read streamer takes it. Only counted, never
    # used for an expected value.
    def __init__(self, dut):
        self.dut = dut
        self.inf = dut.g_inf.u_inf
        self.killed_before = None
        self.kill_cycle = None
        self.pending = {}
        self.waits = []
        self.at_kill = 0
        self.tickets = 0
        self.task = cocotb.start_soon(self._sample())

    def arm(self):
        self.killed_before = int(self.inf.job_kill.value)
        self.kill_cycle = None
        self.pending = {}
        self.waits = []
        self.at_kill = 0
        self.tickets = 0

    async def _sample(self):
        inf = self.inf
        while True:
            await FallingEdge(self.dut.clk)
            if self.killed_before is None:
                continue
            valid = int(inf.rd_req_valid.value)
            ready = int(inf.rd_req_ready.value)
            if self.kill_cycle is None:
                new = int(inf.job_kill.value) & ~self.killed_before
                if not new:
                    continue
                slot = new.bit_length() - 1
                slots = int(inf.rd_req_slot.value)
                self.kill_cycle = cycle_now()
                for engine in range(8):
                    if valid >> engine & 1 and not ready >> engine & 1 and slots >> (2 * engine) & 3 == slot:
                        self.pending[engine] = self.kill_cycle
                self.at_kill = len(self.pending)
                continue
            for engine in list(self.pending):
                if ready >> engine & 1:
                    self.waits.append(cycle_now() - self.pending.pop(engine))
            if self.pending and int(inf.tk_valid.value) and int(inf.tk_ready.value):
                self.tickets += 1


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_reads_outstanding(dut):
    env = await orc.make_env(dut, "test_abort_reads_outstanding", irq=orc.IRQ_JOB_ERROR)
    env.mem.set_latency(read=3000)
    data, values = direct_stream(env.rng, 4000, 64)
    victim = env.job(data, len(values), label="aborted with reads out")
    first_read = Event()
    window = {}

    def on_read(burst):
        if "stream" in window and window["stream"].touches_beat(burst.address // 64 * 64):
            first_read.set()

    env.mem.read_observers.append(on_read)
    await env.submit(victim)
    window.update(victim.windows)
    await env.watch(first_read.wait(), 2000, "first stream read of the victim")
    await ClockCycles(dut.clk, 20)
    assert env.mem.reads_outstanding > 0
    await env.write_ok(orc.ABORT, victim.index)
    victim.outcomes = [env.aborted()]
    await env.wait_job(victim)
    env.check(victim)
    await env.wait_idle()
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_JOB_ERROR, "aborted record did not set JOB_ERROR"
    assert await env.read(orc.ABORT_INFO) & 1 == 0, "abort of an active job was flagged as ignored"

    env.mem.set_latency(read=30)
    await env.run([small_job(env, "after abort")])
    await env.wait_idle()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_record_window(dut):
    env = await orc.make_env(dut, "test_abort_record_window")
    env.mem.set_latency(write=800)
    job = small_job(env, "abort against its record")
    await env.submit(job)
    await env.wait_job(job)
    written = cycle_now()
    await env.write_ok(orc.ABORT, job.index)
    assert cycle_now() - written < 700, "abort came after the record B response"
    env.check(job)
    info = await env.read(orc.ABORT_INFO)
    assert info == 1 | job.index << 4, f"ABORT_INFO {info:#x}, expected ring {job.index} valid"
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_ABORT_IGNORED, "ignored abort not flagged"
    await env.wait_idle()
    await ClockCycles(dut.clk, 200)
    assert len(env.records) == 1, "a second record was written"
    assert await env.read(orc.RING_DONE) == 1
    await env.run([small_job(env, "after ignored abort")])


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_queued(dut):
    env = await orc.make_env(dut, "test_abort_queued", enable=False)
    jobs = [small_job(env, f"queued {index}") for index in range(5)]
    await env.submit_all(jobs)
    await env.write_ok(orc.ABORT, jobs[2].index)
    await env.write_ok(orc.ABORT, jobs[4].index)
    assert await env.read(orc.ABORT_INFO) == 0, "abort of a queued job flagged as ignored"
    for victim in (jobs[2], jobs[4]):
        victim.outcomes = [env.aborted()]
        unrun(victim)
    await env.enable()
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    await env.wait_idle()
    assert await env.read(orc.RING_DONE) == 5


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_waiting_order_entry(dut):
    name = "test_abort_waiting_order_entry"
    # stimulus follows COCOTB_RANDOM_SEED, which the regression derives from the test name
    env = orc.OrcEnv(dut, name, seed=cocotb.RANDOM_SEED)
    await env.start()
    assert env.inf_enable, "the test needs an INF_ENABLE = 1 build"
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_JOB_ERROR)
    await env.enable()
    stage = dut.u_stg

    # hold the write data channel so the order queue fills
    env.mem.set_stall(w=1.0)
    jobs = []
    counts = []
    for index in range(4):
        job, count = short_chunk_job(env, f"short chunks {index}", env.rng.randint(2000, 3000),
                                     env.rng.choice((32, 64)))
        jobs.append(job)
        counts.append(count)
    await env.submit_all(jobs)
    dut._log.info("chunks per job: %s", ", ".join(str(count) for count in counts))

    async def entry_waiting():
        slot = None
        held = 0
        while held < 16:
            await FallingEdge(dut.clk)
            waiting = int(stage.oq_valid.value) == 1 and int(stage.oq_ready.value) == 0
            current = int(stage.oq_slot.value)
            held = held + 1 if waiting and current == slot else int(waiting)
            slot = current if waiting else None
        return slot
    slot = await env.watch(entry_waiting(), 100_000, "an order-queue entry waiting on a full queue")
    ring = int(dut.u_job.u_slots.ring_index_q[slot].value)
    victim = next((job for job in jobs if job.index == ring), None)
    assert victim is not None, f"slot {slot} holds ring {ring}, which is none of the submitted jobs"
    assert victim.record is None, f"'{victim.label}' already has its record"
    assert env.write_beats[WID_OUTPUT] == 0, "output was written while the write channel was held"
    assert int(stage.job_kill.value) >> slot & 1 == 0, f"slot {slot} killed before the abort"

    async def first_kill():
        while True:
            await FallingEdge(dut.clk)
            if int(stage.job_kill.value) >> slot & 1:
                return (cycle_now(), int(stage.oq_valid.value), int(stage.oq_ready.value),
                        int(stage.oq_slot.value))

    kill_seen = cocotb.start_soon(first_kill())
    await env.write_ok(orc.ABORT, ring)
    cycle, valid, ready, offered = await env.watch(kill_seen, 200, f"kill of slot {slot}")
    dut._log.info("slot %d (ring %d, '%s') killed at cycle %d with oq_valid %d, oq_ready %d, oq_slot %d",
                  slot, ring, victim.label, cycle, valid, ready, offered)
    assert (valid, ready, offered) == (1, 0, slot), \
        (f"kill of slot {slot} missed the waiting entry: oq_valid {valid}, oq_ready {ready}, "
         f"oq_slot {offered} in its first cycle")
    assert await env.read(orc.ABORT_INFO) == 0, "abort of the waiting job was flagged as ignored"
    victim.outcomes = [env.aborted()]

    env.mem.set_stall(w=0.0)
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        if job is not victim:
            assert job.expected.status == orc.STATUS_DONE, f"model ends '{job.label}' with {job.expected.status}"
    await env.wait_idle()
    await ClockCycles(dut.clk, 200)
    assert env.records == jobs, f"{len(env.records)} records for {len(jobs)} jobs"
    aborted = [job for job in env.records if job.record[0] >> 8 & 3 == orc.STATUS_ABORTED]
    assert aborted == [victim], f"aborted records: {[job.label for job in aborted]}"

    # interrupt after the aborted record
    status = await env.read(orc.IRQ_STATUS)
    assert status == orc.IRQ_RECORD | orc.IRQ_JOB_ERROR, f"IRQ_STATUS {status:#x} after the jobs"
    assert dut.irq.value == 1, "irq low with JOB_ERROR enabled and set"
    await env.write_ok(orc.IRQ_STATUS, status)
    assert await env.read(orc.IRQ_STATUS) == 0, "IRQ_STATUS not cleared"
    assert dut.irq.value == 0, "irq still high after IRQ_STATUS was cleared"

    await env.run([small_job(env, "after the waiting entry's abort")])
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_abort_all(dut):
    env = await orc.make_env(dut, "test_abort_all", irq=orc.IRQ_IDLE, enable=False)
    env.mem.set_latency(read=400, write=50)
    jobs = []
    for index in range(8):
        data, values = auto_stream(env.rng, 3000, 32)
        jobs.append(env.job(data, len(values), width=32, label=f"abort-all {index}"))
    await env.submit_all(jobs)
    await env.enable()

    async def four_fetched():
        while await env.read(orc.RING_HEAD) < 4:
            await ClockCycles(dut.clk, 4)
    await env.watch(four_fetched(), 2000, "four jobs fetched")
    async def idle_interrupt():
        while dut.irq.value != 1:
            await RisingEdge(dut.clk)
        return cycle_now()

    start = cycle_now()
    idle_seen = cocotb.start_soon(idle_interrupt())
    await env.write_ok(orc.ABORT, orc.ABORT_ALL)
    for job in jobs:
        job.outcomes = [env.aborted()]
    for job in jobs[4:]:
        unrun(job)

    # abort-one after abort-all is ignored
    await env.write_ok(orc.ABORT, jobs[5].index)
    status = await env.read(orc.STATUS)
    assert status & 2, f"STATUS {status:#x} not ABORTING after abort-all"
    assert await env.read(orc.CTRL) == 0, "abort-all left ENABLE set"
    info = await env.read(orc.ABORT_INFO)
    assert info == 1 | jobs[5].index << 4, f"ABORT_INFO {info:#x} after abort-one of a marked slot"

    # a slot handed over now waits for ENABLE
    late = small_job(env, "handed over after abort-all")
    await env.submit(late)

    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    idle = await env.watch(idle_seen, 8000, "IDLE interrupt after abort-all") - start
    dut._log.info("abort-all to idle: %d cycles", idle)
    assert idle <= 4000, f"abort-all took {idle} cycles to idle"
    status = await env.read(orc.STATUS)
    assert status & 3 == 1, f"STATUS {status:#x} after the IDLE interrupt"
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_IDLE

    await ClockCycles(dut.clk, 300)
    assert await env.read(orc.RING_HEAD) == 8, "slot handed over after abort-all was fetched without ENABLE"
    await env.enable()
    await env.wait_job(late)
    env.check(late)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    env = await orc.make_env(dut, "test_reset_mid_traffic")
    env.mem.set_latency(read=60, write=60, read_jitter=30, write_jitter=30)
    env.mem.set_stall(ar=0.2, r=0.2, aw=0.2, w=0.2, b=0.2)
    jobs = []
    for index in range(6):
        data, values = auto_stream(env.rng, 2000, 64)
        jobs.append(env.job(data, len(values), label=f"cut by reset {index}"))
    for job in jobs:
        await env.submit(job)

    async def output_moving():
        while env.write_beats[orc.WID_OUTPUT] < 20:
            await ClockCycles(dut.clk, 3)
    await env.watch(output_moving(), 20000, "output traffic before the reset")
    assert env.mem.reads_outstanding or env.mem.writes_outstanding

    # a register read is in flight when reset hits
    pending = env.lite.init_read(orc.STATUS, 4)
    await ClockCycles(dut.clk, 1)
    await env.reset(cycles=5)
    assert pending.is_set(), "register read pending across reset"
    for job in jobs:
        assert job.cancelled or job.record is not None

    for address, value in ((orc.CTRL, 0), (orc.RING_TAIL, 0), (orc.RING_HEAD, 0), (orc.RING_DONE, 0),
                           (orc.STATUS, 1), (orc.IRQ_STATUS, 0)):
        seen = await env.read(address)
        assert seen == value, f"register {address:#05x} after reset mid-traffic: {seen:#x}"

    env.mem.set_stall(ar=0, r=0, aw=0, w=0, b=0)
    await env.enable()
    data, values = auto_stream(env.rng, 3000, 16, True)
    after = env.job(data, len(values), width=16, signed=True, label="after reset")
    await env.run([after, small_job(env, "second after reset")])
    await env.wait_idle()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_abort_engine_request_waiting(dut):
    name = "test_abort_engine_request_waiting"
    # stimulus follows COCOTB_RANDOM_SEED, which the regression derives from the test name
    env = orc.OrcEnv(dut, name, seed=cocotb.RANDOM_SEED)
    await env.start()
    assert env.inf_enable, "the test needs an INF_ENABLE = 1 build"
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_JOB_ERROR)
    await env.enable()
    rng = env.rng
    count = KilledRequestCount(dut)

    # address channel held at the port, sampled for the summary
    ar_held = [0]

    async def sample_ar():
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 0:
                ar_held[0] += 1
    cocotb.start_soon(sample_ar())

    reached = 0
    longest = 0
    trials = 16
    for trial in range(trials):
        latency = rng.randint(40, 160)
        env.mem.set_latency(read=latency)
        stream, values = engine_request_stream(rng, 12)
        victim = env.job(stream, len(values), codec=CODEC_ZLIB, label=f"victim {trial}",
                         stream_addr=env.allocate(len(stream), align=1024))
        live, _ = short_chunk_job(env, f"live {trial}", rng.randint(1500, 3000), 64)
        after, _ = short_chunk_job(env, f"after {trial}", rng.randint(500, 1500), 32)
        jobs = [victim, live, after]

        engine_read = Event()

        def on_read(burst):
            if 1 <= burst.ident <= 8 and victim.windows["stream"].touches_beat(burst.address // 64 * 64):
                engine_read.set()

        env.mem.read_observers.append(on_read)
        await env.submit_all(jobs)
        await env.watch(engine_read.wait(), 20_000, f"first engine read of '{victim.label}'")

        # Reads are held for 100 to 300 cycles at a time with openings of 1 or 2 cycles. The kill
        # follows the start of the ABORT write by about six cycles, so the last hold ends within
        # two cycles of it.
        holds = rng.randint(2, 6)
        lead = rng.randint(4, 8)
        for number in range(holds):
            env.mem.set_stall(ar=1.0)
            hold = rng.randint(100, 300)
            if number < holds - 1:
                await ClockCycles(dut.clk, hold)
                env.mem.set_stall(ar=0.0)
                await ClockCycles(dut.clk, rng.randint(1, 2))
        await ClockCycles(dut.clk, hold - lead)
        assert victim.record is None, f"'{victim.label}' finished before its abort"
        count.arm()
        abort = cocotb.start_soon(env.write_ok(orc.ABORT, victim.index))
        await ClockCycles(dut.clk, lead)
        env.mem.set_stall(ar=0.0)
        await abort
        assert await env.read(orc.ABORT_INFO) == 0, f"abort of '{victim.label}' was flagged as ignored"
        victim.outcomes = [env.aborted()]

        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        for job in (live, after):
            assert job.expected.status == orc.STATUS_DONE, f"model ends '{job.label}' with {job.expected.status}"
        env.mem.read_observers.remove(on_read)
        await env.wait_idle()
        status = await env.read(orc.IRQ_STATUS)
        assert status == orc.IRQ_RECORD | orc.IRQ_JOB_ERROR, f"IRQ_STATUS {status:#x} after trial {trial}"
        await env.write_ok(orc.IRQ_STATUS, status)

        assert count.kill_cycle is not None, f"no kill seen for '{victim.label}'"
        reached += count.at_kill > 0
        longest = max([longest] + count.waits)
        dut._log.info("trial %d: read latency %d, %d holds, abort %d cycles before the release, %d killed "
                      "requests waiting at the kill, taken after %s cycles, %d tickets meanwhile",
                      trial, latency, holds, lead, count.at_kill, count.waits, count.tickets)

    dut._log.info("killed requests waiting at the kill in %d of %d trials, longest wait %d cycles, "
                  "address channel held for %d cycles", reached, trials, longest, ar_held[0])
    assert reached > 0, "stimulus: no killed engine request waited at a kill"
    await env.run([small_job(env, "after the aborts")])
    await env.finish()

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from orcmodel import chunks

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

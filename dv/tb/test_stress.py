import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiResp
from orcmodel import Err, Mode, Op, chunks

import orc_env as orc
from orc_env import CODEC_ZLIB, WID_BITMAP, WID_OUTPUT, WID_RECORD
from orc_mem import BEAT_BYTES, cycle_now
from orc_stim import auto_stream, direct_stream, mixed_stream, stored_chunks
from test_abort_all import AbortAll

SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR
STALE_CYCLES = 2500


# job kinds for a loaded table
def make_job(env, kind, values, label):
    rng = env.rng
    if kind == "inflate":
        data, decoded = mixed_stream(rng, values, 32, True)
        codec = chunks.ZLIB if env.inf_enable else chunks.STORED
        piece = max(1, len(data) // 6)
        plan = [(piece, codec)] * 5 + [(len(data) - 5 * piece, codec)]
        return env.job(chunks.frame(data, plan), len(decoded), width=32, signed=True, codec=CODEC_ZLIB,
                       label=label)
    if kind == "stored":
        data, decoded = auto_stream(rng, values, 16)
        framed, _ = stored_chunks(rng, data, largest=2000)
        return env.job(framed, len(decoded), width=16, codec=CODEC_ZLIB, label=label)
    if kind == "bitmap":
        data, decoded = mixed_stream(rng, values, 16, True)
        return env.job(data, len(decoded), width=16, signed=True, mode=Mode.PRED_BITMAP, op_a=Op.GE,
                       bound_a=decoded[len(decoded) // 2], op_b=Op.NE, bound_b=decoded[0], label=label)
    if kind == "plain":
        data, decoded = direct_stream(rng, values, 64)
        return env.job(data, len(decoded), label=label)
    if kind == "short":
        data, decoded = mixed_stream(rng, values, 8)
        return env.job(data, len(decoded) + 3, width=8, label=label)
    if kind == "rejected":
        data, decoded = mixed_stream(rng, values, 32)
        return env.job(data, len(decoded), width=32, codec=3, label=label)
    if kind == "empty":
        return env.job(b"", 0, width=16, label=label)
    data, decoded = mixed_stream(rng, min(values, 5), 8)
    return env.job(data, len(decoded), width=8, label=label)


def make_jobs(env, plan, label):
    return [make_job(env, kind, values, f"{label} {kind} {number}") for number, (kind, values) in enumerate(plan)]


def touches(job, kind, burst):
    window = job.windows.get(kind)
    if window is None:
        return False
    first = burst.address // BEAT_BYTES * BEAT_BYTES
    return any(window.touches_beat(first + BEAT_BYTES * beat) for beat in range(burst.beats))


def output_beats(job):
    return -(-len(job.expected.output) // BEAT_BYTES)


async def drained(env, job):
    # every output beat of the job has been sent and none is answered yet
    async def poll():
        while sum(burst.beats for burst in job.unanswered) < output_beats(job):
            await ClockCycles(env.dut.clk, 2)
    await env.watch(poll(), 8000, f"output of '{job.label}'")


def unrun(job):
    job.windows = {WID_RECORD: job.windows[WID_RECORD]}


class PortLog:
    # handshake cycles at the ports, sampled on every rising edge
    def __init__(self, dut):
        self.dut = dut
        self.lite_writes = []
        self.b = []
        self.aw = []
        self.r = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        address = data = None
        while True:
            await RisingEdge(dut.clk)
            now = cycle_now()
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                address = int(dut.s_axil_awaddr.value) & 0xFFC
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                data = int(dut.s_axil_wdata.value)
            if address is not None and data is not None:
                self.lite_writes.append((now, address, data))
                address = data = None
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.b.append((now, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                self.aw.append((now, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value)))
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
                self.r.append((int(dut.m_axi_rid.value), int(dut.m_axi_rlast.value), now,
                               int(dut.m_axi_rresp.value)))

    def stop(self):
        self.task.cancel()

    def write_cycle(self, address, data):
        return next(cycle for cycle, seen, value in self.lite_writes if seen == address and value == data)

    def record_aw(self, job):
        return next(cycle for cycle, ident, address in self.aw
                    if ident == WID_RECORD and address == job.record_addr & ~0x3F)


async def settle(env, jobs):
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
    await env.finish()


async def quiet(env):
    env.mem.read_observers = [env._on_read]
    env.mem.write_observers = [env._on_write]
    env.mem.w_beat_observers = []
    env.mem.b_observers = [env._on_b]
    await env.write_ok(orc.ABORT_INFO, 1)
    await env.write_ok(orc.IRQ_STATUS, 0x3F)
    await env.enable(False)
    env.mem.read_fault = None
    env.mem.write_fault = None
    env.mem.set_latency(read=40, write=40, read_jitter=20, write_jitter=20)
    env.mem.set_stall(ar=0.0, r=0.0, aw=0.0, w=0.0, b=0.0)


async def loaded_env(dut, name, irq=0, **latency):
    # the loaded table needs the engines and the filter
    env = await orc.make_env(dut, name, enable=False, irq=irq)
    assert env.inf_enable and env.flt_enable, f"{name} needs a build with inflate and the filter"
    env.mem.read_interleave = True
    await quiet(env)
    env.mem.set_latency(**latency)
    return env


async def abort_info(env):
    return await env.read(orc.ABORT_INFO)


async def expect_killed(env, job):
    info = await abort_info(env)
    assert info == 0, f"ABORT_INFO {info:#x} after the abort of active '{job.label}' (ring {job.index})"


async def expect_ignored(env, job):
    info = await abort_info(env)
    assert info == 1 | job.index << 4, \
        f"ABORT_INFO {info:#x} after the abort of retiring '{job.label}', expected ring {job.index} valid"
    assert await env.read(orc.IRQ_STATUS) & orc.IRQ_ABORT_IGNORED, "ignored abort did not set ABORT_IGNORED"


async def race(env, log, delta, release, job):
    # the abort write starts delta cycles after the release (before it when delta is negative) and the
    # cycle of its handshake is returned
    if delta >= 0:
        release()
        await ClockCycles(env.dut.clk, delta)
        await env.write_ok(orc.ABORT, job.index)
    else:
        writing = cocotb.start_soon(env.write_ok(orc.ABORT, job.index))
        await ClockCycles(env.dut.clk, -delta)
        release()
        await writing
    return log.write_cycle(orc.ABORT, job.index)


# abort-one against every phase of a job's life, with the other slots loaded
def delay_reads(env, jobs, cycles):
    # the reads of these jobs come back late, so that they hold their slots but keep the write port quiet
    def fault(burst):
        if any(touches(job, kind, burst) for job in jobs for kind in ("stream", "bitmap_in")):
            burst.due += cycles
        return None
    env.mem.read_fault = fault


async def race_rounds(env, offsets, round_of):
    # round_of(number, delta) runs one round and returns the offset of the abort handshake from the
    # event; the first round at delta 0 gives the delay from the release to the event
    reached = []
    base = None
    for number, wanted in enumerate([None] + offsets):
        offset = await round_of(number, 0 if wanted is None else wanted - base)
        if wanted is None:
            base = offset
        reached.append(offset)
        await quiet(env)
    return reached


async def fetch_round(env, number, delta, kind):
    # the victim is fifth in the ring, so it is fetched when the first record's B response frees a slot
    dut = env.dut
    env.mem.set_latency(read=40, read_jitter=0, write=40, write_jitter=0)
    ahead = make_jobs(env, [("tiny", 5), ("inflate", 300), ("bitmap", 300), ("plain", 300)], f"fetch {number}")
    victim = make_job(env, kind, 300, f"fetch {number} {kind} victim")
    jobs = ahead + [victim]
    await env.submit_all(jobs)
    delay_reads(env, ahead[1:], 500)
    await env.enable()
    await env.watch(ahead[0].done.wait(), 5000, "record of the first job")
    env.mem.set_stall(b=1.0)
    await ClockCycles(dut.clk, 20)
    log = PortLog(dut)
    accepted = await race(env, log, delta, lambda: env.mem.set_stall(b=0.0), victim)
    victim.outcomes = [env.aborted()] + (victim.expected.outcomes if victim.expected.rejected else [])
    await settle(env, jobs)
    log.stop()
    offset = accepted - next(cycle for cycle, ident, _ in log.b if ident == WID_RECORD)
    killed = victim.record[0] >> 8 & 3 == orc.STATUS_ABORTED
    info = await abort_info(env)
    dut._log.info("abort of the fifth job (%s) %d cycles after the B response that frees its slot: %s, "
                  "ABORT_INFO %#x", kind, offset, "aborted" if killed else "not aborted", info)
    return offset, killed, info == 1 | victim.index << 4


async def abort_at_fetch(env, offsets):
    async def round_of(number, delta):
        offset, killed, flagged = await fetch_round(env, number, delta, "plain")
        assert killed and not flagged, f"abort {offset} cycles around the fetch of an unrun job was not taken"
        return offset

    await race_rounds(env, offsets, round_of)


async def abort_rejected_at_fetch(env, low=-3, high=32):
    # a rejected job is retiring from its check on, so the search looks for the cycle from which the
    # abort is ignored
    results = {}
    rounds = []

    async def run(delta):
        offset, killed, flagged = await fetch_round(env, len(rounds), delta, "rejected")
        rounds.append(offset)
        results[offset] = (killed, flagged)
        await quiet(env)
        return offset, killed

    base, _ = await run(0)
    low, high = low - base, high - base
    assert (await run(low))[1] and not (await run(high))[1], \
        f"abort of a rejected job did not change outcome between {low + base} and {high + base} cycles"
    while high - low > 1:
        middle = (low + high) // 2
        if (await run(middle))[1]:
            low = middle
        else:
            high = middle
    await run(high + 1)
    check_order(results, "abort of a rejected job around its fetch")
    return high + base


async def abort_on_event(env, plan, victim_at, trigger, label, **latency):
    env.mem.set_latency(**latency)
    jobs = make_jobs(env, plan, label)
    victim = jobs[victim_at]
    await env.submit_all(jobs)
    fired = Event()
    await env.enable()
    await trigger(env, jobs, victim, fired)
    await env.watch(fired.wait(), 60000, f"trigger of '{label}'")
    await env.write_ok(orc.ABORT, victim.index)
    victim.outcomes = [env.aborted()]
    await settle(env, jobs)
    await expect_killed(env, victim)
    await quiet(env)
    return victim


async def on_stream_read(env, jobs, victim, fired):
    def observer(burst):
        if burst.ident == 0 and touches(victim, "stream", burst):
            fired.set()
    env.mem.read_observers.append(observer)


async def on_engine_reads(env, jobs, victim, fired):
    # the engine reads of the job ahead are held back, so the victim's chunks go to the engines left
    # while that job's chunks wait in theirs. The abort fires once the victim holds two engines, or at
    # its sixth engine burst.
    seen = []
    ahead = jobs[:jobs.index(victim)]

    def slow(burst):
        if 1 <= burst.ident <= 8 and any(touches(job, "stream", burst) for job in ahead):
            burst.due += 1500
        return None
    env.mem.read_fault = slow

    def observer(burst):
        if not 1 <= burst.ident <= 8 or not touches(victim, "stream", burst) or fired.is_set():
            return
        seen.append(burst.ident)
        others = sorted(ident for ident, queue in env.mem.read_queues.items()
                        if 1 <= ident <= 8 and ident not in seen
                        and any(not touches(victim, "stream", item) for item in queue))
        if len(set(seen)) >= 2 and others or len(seen) == 6:
            env.dut._log.info("abort with victim engines %s and engines of other jobs %s reading",
                              sorted(set(seen)), others)
            fired.set()
    env.mem.read_observers.append(observer)


async def on_later_engines(env, jobs, victim, fired):
    # the victim's engine reads are held back, and it is aborted once the job behind it has chunks in
    # two engines, whose lines then wait behind the victim's entries in staging
    later = jobs[jobs.index(victim) + 1]
    seen = set()

    def slow(burst):
        if 1 <= burst.ident <= 8 and touches(victim, "stream", burst):
            burst.due += 1500
        elif 1 <= burst.ident <= 8 and touches(later, "stream", burst):
            seen.add(burst.ident)
            if len(seen) == 2:
                fired.set()
        return None
    env.mem.read_fault = slow


async def on_output(env, jobs, victim, fired, beats=24):
    sent = []

    def observer(burst, address, strobe):
        if burst.ident == WID_OUTPUT and victim.windows[WID_OUTPUT].holds(address):
            sent.append(address)
            if len(sent) == beats:
                fired.set()
    env.mem.w_beat_observers.append(observer)


async def on_half_burst(env, jobs, victim, fired):
    progress = {}

    def observer(burst, address, strobe):
        if burst.ident != WID_OUTPUT or not victim.windows[WID_OUTPUT].holds(burst.address):
            return
        progress[burst] = progress.get(burst, 0) + 1
        if not fired.is_set() and burst.beats >= 16 and burst.address > victim.windows[WID_OUTPUT].address \
                and progress[burst] == burst.beats // 2:
            progress["chosen"] = burst
            fired.set()
    env.mem.w_beat_observers.append(observer)
    env.half_burst = progress


async def abort_draining(env):
    # with every output beat sent and no B response back the abort is ignored
    env.mem.set_latency(read=30, write=1200)
    jobs = make_jobs(env, [("plain", 100), ("inflate", 600), ("bitmap", 400), ("plain", 400)], "draining")
    victim = jobs[0]
    await env.submit_all(jobs)
    await env.enable()
    await drained(env, victim)
    await ClockCycles(env.dut.clk, 100)
    assert victim.unanswered and victim.record is None, "the victim's B response came back before the abort"
    await env.write_ok(orc.ABORT, victim.index)
    await settle(env, jobs)
    await expect_ignored(env, victim)
    await quiet(env)


async def two_kills(env, with_error):
    # two slots torn down at once between two live jobs, by two aborts or by an abort meeting a DECERR
    env.mem.set_latency(read=150, read_jitter=100)
    jobs = make_jobs(env, [("inflate", 1200), ("inflate", 1200), ("bitmap", 1200), ("inflate", 1200),
                           ("plain", 300)], "two kills" + (" with an error" if with_error else ""))
    first, second, last = jobs[1], jobs[2], jobs[3]
    await env.submit_all(jobs)
    due = {}
    last_reads = []

    # the first victim's engine reads are held back, so it is still active when the second one ends
    def fault(burst):
        if 1 <= burst.ident <= 8 and touches(first, "stream", burst):
            burst.due += 1000
        if 1 <= burst.ident <= 8 and touches(last, "stream", burst):
            last_reads.append(burst)
        if not with_error or burst.ident != 0 or not touches(second, "stream", burst) or due:
            return None
        burst.due = cycle_now() + 400
        burst.error_response = DECERR
        due["cycle"] = burst.due
        return 0
    env.mem.read_fault = fault
    await env.enable()

    async def loaded():
        while not (due if with_error else last_reads):
            await ClockCycles(env.dut.clk, 2)
    await env.watch(loaded(), 20000, "the moment of the kills")
    if with_error:
        await ClockCycles(env.dut.clk, max(1, due["cycle"] - cycle_now()))
        await env.write_ok(orc.ABORT, first.index)
        second.outcomes = [env.bus_error("BUS_READ")]
    else:
        writes = [cocotb.start_soon(env.write_ok(orc.ABORT, job.index)) for job in (first, second)]
        for write in writes:
            await write
        second.outcomes = [env.aborted()]
    first.outcomes = [env.aborted()]
    await settle(env, jobs)
    await quiet(env)


async def abort_at_record(env, offsets):
    # the record's AW is held at the port and released so that the abort meets its handshake
    dut = env.dut

    async def round_of(number, delta):
        env.mem.set_latency(read=30, read_jitter=0, write=60, write_jitter=0)
        jobs = make_jobs(env, [("plain", 150), ("tiny", 5), ("stored", 200), ("bitmap", 200)], f"record {number}")
        victim = jobs[0]
        await env.submit_all(jobs)
        delay_reads(env, jobs[1:], 400)
        env.mem.set_stall(b=1.0)
        await env.enable()
        await drained(env, victim)
        env.mem.set_stall(aw=1.0)
        await ClockCycles(dut.clk, 20)
        env.mem.set_stall(b=0.0)

        async def presented():
            while not (dut.m_axi_awvalid.value == 1 and int(dut.m_axi_awid.value) == WID_RECORD):
                await RisingEdge(dut.clk)
        await env.watch(presented(), 2000, f"record AW of '{victim.label}'")
        log = PortLog(dut)
        accepted = await race(env, log, delta, lambda: env.mem.set_stall(aw=0.0), victim)
        await settle(env, jobs)
        log.stop()
        offset = accepted - log.record_aw(victim)
        dut._log.info("abort %d cycles after the record AW of its job", offset)
        await expect_ignored(env, victim)
        return offset

    reached = await race_rounds(env, offsets, round_of)
    assert min(reached) <= 0 <= max(reached), f"abort offsets {reached} do not meet the record write"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_abort_life(dut):
    env = await loaded_env(dut, "test_stress_abort_life", irq=orc.IRQ_JOB_ERROR | orc.IRQ_ABORT_IGNORED)

    # a job that would run is aborted at every cycle, also where a rejected one no longer is
    boundary = await abort_rejected_at_fetch(env)
    await abort_at_fetch(env, [-1, boundary, boundary + 1])
    await abort_on_event(env, [("inflate", 1000), ("bitmap", 1000), ("plain", 3000), ("tiny", 5), ("plain", 500)],
                         2, on_stream_read, "stream reads", read=500, read_jitter=100)
    await abort_on_event(env, [("inflate", 3000), ("inflate", 4000), ("inflate", 1000), ("bitmap", 500),
                               ("plain", 500)], 1, on_engine_reads, "inflate", read=300, read_jitter=100)
    await abort_on_event(env, [("inflate", 2000), ("inflate", 2000), ("bitmap", 500), ("plain", 500)], 0,
                         on_later_engines, "ahead of inflate", read=100, read_jitter=50)
    await abort_on_event(env, [("bitmap", 800), ("stored", 800), ("plain", 5000), ("inflate", 800),
                               ("tiny", 5)], 2, on_output, "decode", read=80, read_jitter=40)

    env.mem.set_stall(w=0.7)
    victim = await abort_on_event(env, [("tiny", 5), ("inflate", 600), ("plain", 4000), ("bitmap", 600),
                                        ("short", 200)], 2, on_half_burst, "half burst", read=20, write=40)
    burst = env.half_burst["chosen"]
    assert env.half_burst[burst] == burst.beats, \
        f"burst at {burst.address:#x} of '{victim.label}' ended after {env.half_burst[burst]} of {burst.beats} beats"

    await two_kills(env, False)
    await two_kills(env, True)
    await abort_draining(env)
    await abort_at_record(env, [-1, 0, 1])


# a slot used again right after its record while reads or writes of its last job are still out
class Stale:
    def __init__(self, env, victim):
        self.env = env
        self.victim = victim
        self.record_cycle = None
        self.last_due = 0
        env.mem.write_observers.append(self._on_write)

    def _on_write(self, burst, beats):
        if burst.ident == WID_RECORD and burst.address == self.victim.record_addr & ~0x3F:
            self.record_cycle = cycle_now()

    def slow(self, burst):
        burst.due += STALE_CYCLES
        self.last_due = max(self.last_due, burst.due)

    def report(self, label):
        self.env.dut._log.info("%s: record at cycle %s, last stale read due at %d", label, self.record_cycle,
                               self.last_due)


BEHIND = [("plain", 1200), ("inflate", 1500), ("bitmap", 800), ("plain", 600), ("stored", 500)]


async def reuse_case(env, label, victim, prepare, **latency):
    env.mem.set_latency(**latency)
    behind = make_jobs(env, BEHIND, f"behind {label}")
    jobs = [victim] + behind
    await env.submit_all(jobs)
    stale = Stale(env, victim)
    fire = await prepare(env, victim, stale)
    await env.enable()
    if fire is not None:
        await fire()
    await settle(env, jobs)
    stale.report(label)
    await quiet(env)


async def abort_with_stale_reads(env, victim, stale):
    bursts = []

    def fault(burst):
        # the stale bursts end in error responses, which a killed job drops
        if burst.ident == 0 and touches(victim, "stream", burst):
            stale.slow(burst)
            bursts.append(burst)
            burst.error_response = (SLVERR, DECERR)[len(bursts) % 2]
            return 0
        return None
    env.mem.read_fault = fault

    async def fire():
        async def issued():
            while len(bursts) < 8:
                await ClockCycles(env.dut.clk, 4)
        await env.watch(issued(), 5000, "eight stream bursts of the victim")
        await env.write_ok(orc.ABORT, victim.index)
        victim.outcomes = [env.aborted()]
    return fire


async def read_error_with_stale_engines(env, victim, stale):
    hits = []

    def fault(burst):
        if not 1 <= burst.ident <= 8 or not touches(victim, "stream", burst):
            return None
        hits.append(burst)
        if len(hits) == 1:
            burst.error_response = DECERR
            return 0
        stale.slow(burst)
        return None
    env.mem.read_fault = fault
    victim.outcomes = [env.bus_error("BUS_READ")]
    return None


async def abort_with_failing_writes(env, victim, stale):
    answered = []
    env.mem.write_fault = lambda burst: DECERR if burst.ident == WID_OUTPUT and touches(victim, WID_OUTPUT, burst) \
        else False
    env.mem.b_observers.append(lambda burst: answered.append(cycle_now())
                               if burst.ident == WID_OUTPUT and touches(victim, WID_OUTPUT, burst) else None)

    async def fire():
        async def written():
            while len(victim.unanswered) < 3:
                await ClockCycles(env.dut.clk, 2)
        await env.watch(written(), 8000, "three output bursts of the victim")
        start = cycle_now()
        await env.write_ok(orc.ABORT, victim.index)
        assert not answered or answered[0] > start, "a B response of the victim came back before its abort"
        # a DECERR that meets the abort may still win, an error after it is dropped
        victim.outcomes = [env.aborted()] if not answered else [env.aborted(), env.bus_error("BUS_WRITE")]
    return fire


async def count_over_with_stale_reads(env, victim, stale):
    # the count is passed in the first kilobytes, and every burst from 8 KiB on is late and fails
    far = victim.fields["stream_addr"] + 8192

    def fault(burst):
        if burst.ident == 0 and touches(victim, "stream", burst) and burst.address >= far:
            stale.slow(burst)
            burst.error_response = DECERR
            return burst.beats - 1
        return None
    env.mem.read_fault = fault
    assert victim.expected.code == Err.DEC_COUNT_OVER, f"model gives {victim.expected.outcomes}"
    return None


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_slot_reuse(dut):
    env = await loaded_env(dut, "test_stress_slot_reuse")
    await reuse_case(env, "abort with stream reads out", make_job(env, "plain", 8000, "abort with reads out"),
                     abort_with_stale_reads, read=60, read_jitter=40)
    await reuse_case(env, "engine DECERR with engine reads out", make_job(env, "inflate", 8000, "engine DECERR"),
                     read_error_with_stale_engines, read=60, read_jitter=40)
    await reuse_case(env, "abort with DECERR writes out", make_job(env, "plain", 6000, "abort with writes out"),
                     abort_with_failing_writes, read=30, write=1500, write_jitter=300)

    # a count far below the stream's values ends the job while the rest of its stream is on the way
    head, _ = direct_stream(env.rng, 200, 64)
    tail, _ = direct_stream(env.rng, 8000, 64)
    victim = env.job(head + tail, 100, label="count over with reads out")
    await reuse_case(env, "count over with stream reads out", victim, count_over_with_stale_reads,
                     read=60, read_jitter=40)


# descriptor ring at empty, full and across its wrap, with the tail moved while jobs run
RING_KINDS = [("tiny", 5), ("plain", 200), ("stored", 300), ("inflate", 400), ("bitmap", 200), ("short", 50),
              ("rejected", 20), ("empty", 0)]


async def stage(env, job):
    # like submit without the tail write, and allowed to fill all 15 slots
    env._expect(job)
    job.index = env.tail
    await env.write_slot(job.index, job.descriptor.words(job.noise))
    env.tail = (env.tail + 1) % orc.RING_SLOTS
    env.live.append(job)
    env.submitted.append(job)
    env.handed_over += 1


class Ring:
    def __init__(self, env):
        self.env = env
        self.answered = []
        self.number = 0
        self.jobs = []
        env.mem.b_observers.append(lambda burst: self.answered.append(cycle_now())
                                   if burst.ident == WID_RECORD else None)

    def next_job(self):
        kind, values = self.env.rng.choice(RING_KINDS)
        job = make_job(self.env, kind, values, f"ring {self.number} {kind}")
        self.number += 1
        self.jobs.append(job)
        return job

    def owned(self):
        return self.env.handed_over - self.env.records_answered

    async def room(self):
        return orc.RING_SLOTS - 1 - (self.env.tail - await self.env.read(orc.RING_DONE)) % orc.RING_SLOTS

    async def check(self, where):
        env = self.env
        start = cycle_now()
        before = sum(cycle < start - 10 for cycle in self.answered)
        done = await env.read(orc.RING_DONE)
        head = await env.read(orc.RING_HEAD)
        tail = await env.read(orc.RING_TAIL)
        status = await env.read(orc.STATUS)
        after = len(self.answered)
        state = f"RING_DONE {done}, RING_HEAD {head}, RING_TAIL {tail}, STATUS {status:#x} {where}"
        assert tail == env.tail, f"{state}, {env.tail} slots handed over"
        assert (head - done) % 16 <= (tail - done) % 16, f"{state}: the block fetched past the tail"
        assert (done - before) % 16 <= after - before, \
            f"{state}: {before} to {after} record B responses seen while reading"
        assert status >> 4 & 15 <= 4, f"{state}: more than four job slots in use"
        assert not status & 1 or status >> 4 & 15 == 0, f"{state}: idle with job slots in use"

        # the memory model counts a transfer as done no later than the block does
        if status & 1 and not env.live:
            outstanding = (env.handed_over - env.records_answered, env.mem.reads_outstanding,
                           env.mem.writes_outstanding)
            assert outstanding == (0, 0, 0), \
                f"{state}: idle with records, reads and writes {outstanding} unanswered"

    async def refusals(self):
        env = self.env
        if self.owned() >= 3:
            response = await env.write(orc.RING_TAIL, (env.tail - 1) % orc.RING_SLOTS)
            assert response == SLVERR, f"RING_TAIL moved back with {self.owned()} slots owned answered {response!r}"
            assert await env.read(orc.RING_TAIL) == env.tail, "refused RING_TAIL write took effect"
        queued = next((job for job in reversed(env.live) if job.record is None), None)
        if queued is not None:
            # the job runs from the descriptor as written, so a write that got through shows in its record
            response = await env.write(orc.RING_BASE + 64 * queued.index + 4 * 4, 0x7FFF_FFFF)
            assert response == SLVERR, f"write to owned ring slot {queued.index} answered {response!r}"

    async def hold_enable(self):
        env = self.env
        await env.enable(False)
        first = await env.read(orc.RING_HEAD)
        await ClockCycles(env.dut.clk, 300)
        second = await env.read(orc.RING_HEAD)
        await ClockCycles(env.dut.clk, 200)
        third = await env.read(orc.RING_HEAD)
        assert (second - first) % 16 <= 1 and third == second, \
            f"RING_HEAD {first}, {second}, {third} with ENABLE 0"
        await env.enable()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_ring_moves(dut):
    env = await loaded_env(dut, "test_stress_ring_moves", read=60, read_jitter=120, write=40, write_jitter=200)
    rng = env.rng
    ring = Ring(env)
    await env.enable()

    # empty: one job at a time
    for _ in range(3):
        job = ring.next_job()
        await stage(env, job)
        await env.hand_over()
        await settle(env, [job])
        await ring.check("after a lone job")
    ring.jobs = []

    # groups of slots handed over while jobs run, with refused writes and ENABLE dropped between them
    for step in range(14):
        size = min(rng.choice((1, 2, 3, 5, 7)), await ring.room())
        for _ in range(size):
            await stage(env, ring.next_job())
        await env.hand_over()
        if rng.random() < 0.3:
            await env.hand_over()
        await ring.check(f"after handing over {size}")
        if step % 3 == 1:
            await ring.refusals()
        if step % 5 == 3:
            await ring.hold_enable()
        await ClockCycles(dut.clk, rng.randrange(10, 400))
        await ring.check("between groups")

    # full: every slot the block can own is handed over, and each freed slot is refilled at once
    await env.enable(False)
    while await ring.room():
        await stage(env, ring.next_job())
    await env.hand_over()
    assert (await env.read(orc.RING_TAIL) - await env.read(orc.RING_DONE)) % 16 == 15, "ring not full"
    await env.enable()
    for _ in range(24):
        async def freed():
            while not await ring.room():
                await ClockCycles(dut.clk, 3)
        await env.watch(freed(), orc.RECORD_TIMEOUT, "a ring slot handed back")
        await stage(env, ring.next_job())
        await env.hand_over()
        await ring.check("with the ring refilled")
        if rng.random() < 0.2:
            await ring.refusals()
    await settle(env, ring.jobs)
    await ring.check("at the end")
    dut._log.info("%d jobs through the ring", ring.number)


# SLVERR and DECERR on every read client and write stream of a job between loaded neighbours
async def bus_error_case(env, label, kind, values, side, idents, pick, beat, response, write=80):
    env.mem.set_latency(read=60, read_jitter=80, write=write, write_jitter=80)
    before = make_jobs(env, [("inflate", 800), ("bitmap", 400)], f"before {label}")
    victim = make_job(env, kind, values, label)
    after = make_jobs(env, [("stored", 400), ("inflate", 800)], f"after {label}")
    jobs = before + [victim] + after
    await env.submit_all(jobs)
    victim.outcomes = [env.bus_error("BUS_READ" if side == "read" else "BUS_WRITE")]
    hits = []

    def read_fault(burst):
        window = "bitmap_in" if 9 in idents else "stream"
        if burst.ident not in idents or not touches(victim, window, burst):
            return None
        hits.append(burst)
        if pick != "every" and len(hits) != pick:
            return None
        burst.error_response = response
        return {"first": 0, "last": burst.beats - 1}.get(beat, env.rng.randrange(burst.beats))

    def write_fault(burst):
        if burst.ident != side or not touches(victim, side, burst):
            return False
        window = victim.windows[side]
        last = window.address + len(orc.window_result(victim.expected, side)) - 1
        chosen = burst.address <= last < burst.address + BEAT_BYTES * burst.beats if pick == "last" else not hits
        if chosen:
            hits.append(burst)
            return response
        return False

    if side == "read":
        env.mem.read_fault = read_fault
    else:
        env.mem.write_fault = write_fault
    await env.enable()
    await settle(env, jobs)
    assert hits, f"no burst of '{label}' took the error"
    assert victim.expected.status == orc.STATUS_DONE, f"model gives {victim.expected.outcomes} for '{label}'"
    await quiet(env)


ENGINE_IDS = frozenset(range(1, 9))
BUS_CASES = [
    ("stream DECERR on the first beat", "plain", 3000, "read", {0}, 1, "first", DECERR),
    ("stream SLVERR inside the third burst", "plain", 3000, "read", {0}, 3, "any", SLVERR),
    ("stream DECERR on the last beat of every burst", "stored", 3000, "read", {0}, "every", "last", DECERR),
    ("engine DECERR", "inflate", 4000, "read", ENGINE_IDS, 2, "any", DECERR),
    ("bitmap-in DECERR", "bitmap", 6000, "read", {9}, 1, "last", DECERR),
    ("output DECERR on the first burst", "plain", 3000, WID_OUTPUT, None, 1, None, DECERR),
    ("bitmap-out DECERR on the first burst", "bitmap", 6000, WID_BITMAP, None, 1, None, DECERR),
]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_bus_errors(dut):
    env = await loaded_env(dut, "test_stress_bus_errors")
    for case in BUS_CASES:
        await bus_error_case(env, *case)

    # the last burst answered long after the job's end of job passed the writers
    await bus_error_case(env, "output DECERR on the last burst while draining", "plain", 3000, WID_OUTPUT, None,
                         "last", None, DECERR, write=600)


# EXOKAY is not OKAY, so on a read or an output write it ends the job like the error responses
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_exokay(dut):
    env = await loaded_env(dut, "test_stress_exokay")
    await bus_error_case(env, "stream EXOKAY inside the second burst", "plain", 3000, "read", {0}, 2, "any",
                         AxiResp.EXOKAY)
    await bus_error_case(env, "output EXOKAY on the first burst", "plain", 3000, WID_OUTPUT, None, 1, None,
                         AxiResp.EXOKAY)


# interrupt status bits against the events seen at the ports
IRQ_MARGIN = 4


class IrqLog:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.events = {bit: [] for bit in range(6)}
        self.statuses = []
        self.reads = []
        self.writes = []
        self.irq = {}
        env.mem.write_observers.append(self._on_write)
        self.task = cocotb.start_soon(self._run())

    def _on_write(self, burst, beats):
        if burst.ident == WID_RECORD:
            self.statuses.append(beats[0][1][1] & 3)

    async def _run(self):
        dut = self.dut
        pending_reads = []
        pending_writes = []
        address = data = None
        while True:
            await RisingEdge(dut.clk)
            now = cycle_now()
            self.irq[now] = int(dut.irq.value)
            if dut.s_axil_arvalid.value == 1 and dut.s_axil_arready.value == 1:
                pending_reads.append([now, int(dut.s_axil_araddr.value) & 0xFFC, None, None])
            if dut.s_axil_rvalid.value == 1 and dut.s_axil_rready.value == 1:
                entry = pending_reads.pop(0)
                entry[2:] = [now, int(dut.s_axil_rdata.value)]
                self.reads.append(entry)
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                address = int(dut.s_axil_awaddr.value) & 0xFFC
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                data = int(dut.s_axil_wdata.value)
            if address is not None and data is not None:
                pending_writes.append([now, address, data, None])
                if address == orc.ABORT and not data >> 31:
                    self.abort_accepted(now, data & 15)
                address = data = None
            if dut.s_axil_bvalid.value == 1 and dut.s_axil_bready.value == 1:
                entry = pending_writes.pop(0)
                entry[3] = now
                self.writes.append(entry)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1 and int(dut.m_axi_bid.value) == WID_RECORD:
                status = self.statuses.pop(0)
                if int(dut.m_axi_bresp.value):
                    self.events[3].append(now)
                else:
                    self.events[0].append(now)
                    if status != orc.STATUS_DONE:
                        self.events[1].append(now)

    def abort_accepted(self, now, index):
        env = self.env
        if not any(job.index == index for job in env.live):
            self.events[2].append(now)

    def stop(self):
        self.task.cancel()

    def last(self, entries, address):
        return next(entry for entry in reversed(entries) if entry[1] == address)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_irq(dut):
    env = await loaded_env(dut, "test_stress_irq", read=30, read_jitter=40, write=30, write_jitter=80)
    rng = env.rng
    enabled = orc.IRQ_RECORD | orc.IRQ_JOB_ERROR | orc.IRQ_ABORT_IGNORED | orc.IRQ_GLOBAL_ERR
    await env.write_ok(orc.IRQ_ENABLE, enabled)
    log = IrqLog(env)
    failing = set()
    env.mem.write_fault = lambda burst: DECERR if burst.ident == WID_RECORD and burst.address in failing else False

    kinds = [("tiny", 5), ("plain", 150), ("short", 40), ("rejected", 10), ("stored", 200), ("empty", 0)]
    jobs = []
    for number in range(36):
        kind, values = kinds[number % len(kinds)] if number % 7 else rng.choice(kinds)
        jobs.append(make_job(env, kind, values, f"irq {number} {kind}"))
    for job in jobs[9::13]:
        failing.add(job.record_addr & ~0x3F)
    await env.enable()

    cleared = (0, 0)
    global_cleared = 0
    checks = 0
    queue = list(jobs)
    while queue or env.live:
        if queue and env.handed_over - env.records_answered < 6:
            for _ in range(rng.randint(1, 3)):
                if queue:
                    await env.submit(queue.pop(0))
        if rng.random() < 0.25 and env.handed_over - env.records_answered < 12:
            # a slot past the tail belongs to software
            index = (env.tail + rng.randint(2, 3)) % orc.RING_SLOTS
            await env.write_ok(orc.ABORT, index)
            info = await abort_info(env)
            assert info == 1 | index << 4, f"ABORT_INFO {info:#x} after the abort of software's slot {index}"
        if rng.random() < 0.15:
            enabled ^= orc.IRQ_JOB_ERROR
            await env.write_ok(orc.IRQ_ENABLE, enabled)
        await ClockCycles(dut.clk, rng.randrange(0, 60))

        seen = await env.read(orc.IRQ_STATUS)
        asked, _, answered, value = log.last(log.reads, orc.IRQ_STATUS)
        assert value == seen
        accepted, done = cleared
        for bit, events in log.events.items():
            must = [cycle for cycle in events if done + IRQ_MARGIN <= cycle <= asked - IRQ_MARGIN]
            may = [cycle for cycle in events if accepted - IRQ_MARGIN <= cycle <= answered]
            state = f"IRQ_STATUS {seen:#x} read at cycle {asked}, cleared at {accepted} to {done}"
            assert not must or seen >> bit & 1, f"{state}: bit {bit} clear after events at {must}"
            assert may or not seen >> bit & 1, f"{state}: bit {bit} set with no event since the clear"

        # the pin follows the status and enable registers when nothing moved around the read
        quiet_window = range(asked - 8, answered + 3)
        moved = any(cycle in quiet_window for events in log.events.values() for cycle in events)
        enable_write = log.last(log.writes, orc.IRQ_ENABLE) if any(entry[1] == orc.IRQ_ENABLE
                                                                   for entry in log.writes) else None
        if not moved and (enable_write is None or enable_write[3] < asked):
            assert log.irq[answered] == int(bool(seen & enabled)), \
                f"irq {log.irq[answered]} at cycle {answered} with IRQ_STATUS {seen:#x}, IRQ_ENABLE {enabled:#x}"
            checks += 1

        if seen & orc.IRQ_GLOBAL_ERR:
            failed = [job for job in env.records if job.record_fault]
            recent = [cycle for cycle in log.events[3] if cycle > global_cleared]
            error = await env.read(orc.GLOBAL_ERR)
            if len(recent) == 1:
                assert error == 1 | failed[-1].index << 4, \
                    f"GLOBAL_ERR {error:#x} after the failed record write of ring {failed[-1].index}"
            await env.write_ok(orc.GLOBAL_ERR, 1)
            global_cleared = log.last(log.writes, orc.GLOBAL_ERR)[0]
        await env.write_ok(orc.IRQ_STATUS, 0x3F)
        entry = log.last(log.writes, orc.IRQ_STATUS)
        cleared = (entry[0], entry[3])
        for job in [item for item in jobs if item.record is not None and not getattr(item, "checked", False)]:
            env.check(job)
            job.checked = True
    for job in jobs:
        await env.wait_job(job)
        if not getattr(job, "checked", False):
            env.check(job)
    await env.finish()
    log.stop()
    dut._log.info("%d pin checks; events %s", checks, {bit: len(events) for bit, events in log.events.items()})
    assert checks >= 10, f"only {checks} reads of IRQ_STATUS came with nothing moving around them"
    assert all(log.events[bit] for bit in range(4)), "an interrupt event never happened"

    # alone, a failed record write sets GLOBAL_ERR only, also for a job that ended in error or was
    # aborted before its fetch
    await env.write_ok(orc.IRQ_STATUS, 0x3F)
    await env.write_ok(orc.ABORT_INFO, 1)
    for kind in ("tiny", "short", "aborted"):
        job = make_job(env, kind, 30, f"alone {kind}, record DECERR")
        failing.add(job.record_addr & ~0x3F)
        if kind == "aborted":
            await env.enable(False)
            await env.submit(job)
            await env.write_ok(orc.ABORT, job.index)
            job.outcomes = [env.aborted()]
            unrun(job)
            await env.enable()
            await env.wait_job(job)
            env.check(job)
        else:
            await env.run([job])
        await env.wait_idle()
        status = await env.read(orc.IRQ_STATUS)
        assert status == orc.IRQ_GLOBAL_ERR, f"IRQ_STATUS {status:#x} after the failed record of '{job.label}'"
        error = await env.read(orc.GLOBAL_ERR)
        assert error == 1 | job.index << 4, f"GLOBAL_ERR {error:#x} after the failed record of ring {job.index}"
        await env.write_ok(orc.GLOBAL_ERR, 1)
        await env.write_ok(orc.IRQ_STATUS, 0x3F)


# every read id at once under reordered and interleaved read data and long, reordered write responses
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_axi_mix(dut):
    env = await loaded_env(dut, "test_stress_axi_mix", read=40, read_jitter=700, write=200, write_jitter=2500)
    env.mem.set_stall(ar=0.3, r=0.3, aw=0.3, w=0.3, b=0.3)
    plan = [("inflate", 4000), ("bitmap", 2000), ("inflate", 3000), ("plain", 1500), ("bitmap", 1500),
            ("stored", 1000), ("inflate", 2000)]
    jobs = make_jobs(env, plan, "mix")
    log = PortLog(dut)
    await env.submit_all(jobs)
    await env.enable()
    await settle(env, jobs)
    log.stop()

    ids = {beat[0] for beat in log.r}
    assert ids == set(range(10)), f"read data came for ids {sorted(ids)} only"
    interleaved = sum(previous[1] == 0 and beat[0] != previous[0] for previous, beat in zip(log.r, log.r[1:]))
    issued = [ident for _, ident, _ in log.aw]
    answered = [ident for _, ident, _ in log.b]
    overtaken = sum(1 for position, ident in enumerate(answered) if ident != issued[position])
    dut._log.info("%d read beats, %d switches of id inside a burst, %d B responses out of AW order",
                  len(log.r), interleaved, overtaken)
    assert interleaved and overtaken, "read data was never interleaved or write responses never reordered"


# an error and an abort of one job meeting, where the error wins a tie and an earlier abort kills the job
async def error_round(env, number, delta, side):
    dut = env.dut
    env.mem.set_latency(read=200 if side == "write" else 40, read_jitter=0, write=300, write_jitter=0)
    victim = make_job(env, "plain", 4000 if side == "write" else 1200, f"{side} error {number}")
    after = make_job(env, "tiny", 5, f"after {side} error {number}")
    await env.submit_all([victim, after])
    due = {}
    bursts = []

    def read_fault(burst):
        if burst.ident != 0 or not touches(victim, "stream", burst):
            return None
        bursts.append(burst)
        if len(bursts) != 3:
            return None
        burst.due = cycle_now() + 300
        burst.error_response = DECERR
        due["cycle"] = burst.due + burst.beats
        return burst.beats - 1

    def write_fault(burst):
        if burst.ident != WID_OUTPUT or not touches(victim, WID_OUTPUT, burst) or due:
            return False
        due["cycle"] = cycle_now() + env.mem.write_latency
        return DECERR

    env.mem.read_fault = read_fault if side == "read" else None
    env.mem.write_fault = write_fault if side == "write" else None
    log = PortLog(dut)
    await env.enable()

    async def known():
        while not due:
            await ClockCycles(dut.clk, 1)
    await env.watch(known(), 5000, f"the {side} burst that takes the error")
    await ClockCycles(dut.clk, max(1, due["cycle"] + delta - cycle_now()))
    await env.write_ok(orc.ABORT, victim.index)
    victim.outcomes = [env.aborted(), env.bus_error("BUS_READ" if side == "read" else "BUS_WRITE")]
    await settle(env, [victim, after])
    log.stop()
    accepted = log.write_cycle(orc.ABORT, victim.index)
    if side == "read":
        failed = next(cycle for _, _, cycle, response in log.r if response)
    else:
        failed = next(cycle for cycle, ident, response in log.b if response)
    killed = victim.record[0] >> 8 & 3 == orc.STATUS_ABORTED
    info = await abort_info(env)
    dut._log.info("abort %d cycles after the %s error response: %s, ABORT_INFO %#x", accepted - failed, side,
                  "aborted" if killed else "error", info)
    return accepted - failed, killed, info == 1 | victim.index << 4


def check_order(results, label):
    # results maps the abort's offset to (killed, flagged). An abort kills the job up to some offset and
    # is ignored and flagged after it, and at the first offset that leaves the job it may go unflagged.
    order = sorted(results)
    tie = next((offset for offset in order if not results[offset][0]), None)
    summary = ", ".join(f"{offset}: {'aborted' if results[offset][0] else 'not aborted'}" for offset in order)
    assert tie is not None and results[order[0]][0], f"{label} did not reach both outcomes ({summary})"
    for offset in order:
        killed, flagged = results[offset]
        assert killed == (offset < tie), f"{label}: outcomes not ordered by the abort's offset ({summary})"
        assert not (killed and flagged), f"{label}: an abort that ended the job was flagged ({summary})"
        assert killed or flagged or offset == tie, \
            f"{label}: abort {offset} cycles after the event left the job and was not flagged ({summary})"


async def error_sweep(env, side, offsets):
    results = {}

    async def round_of(number, delta):
        offset, killed, flagged = await error_round(env, number, delta, side)
        results[offset] = (killed, flagged)
        return offset

    await race_rounds(env, offsets, round_of)
    check_order(results, f"{side} error sweep")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_error_meets_abort(dut):
    env = await orc.make_env(dut, "test_stress_error_meets_abort", enable=False)
    await quiet(env)
    await error_sweep(env, "read", list(range(-2, 5)))
    await error_sweep(env, "write", list(range(-2, 5)))


# a draining job is left to finish by both aborts, and a DECERR on its last output burst still ends it
async def draining_error(env, abort_all):
    env.mem.set_latency(read=30, write=1500)
    jobs = make_jobs(env, [("plain", 100), ("inflate", 300), ("bitmap", 300), ("plain", 300), ("stored", 200)],
                     "draining error" + (" abort-all" if abort_all else ""))
    victim = jobs[0]
    await env.submit_all(jobs)
    env.mem.write_fault = lambda burst: DECERR if burst.ident == WID_OUTPUT and touches(victim, WID_OUTPUT, burst) \
        else False
    victim.outcomes = [env.bus_error("BUS_WRITE")]
    await env.enable()
    await drained(env, victim)
    await ClockCycles(env.dut.clk, 50)
    assert victim.unanswered, "the victim's B response came back before the abort"
    if abort_all:
        abort = AbortAll(env)
        await abort.fire()
        victim.outcomes = [env.bus_error("BUS_WRITE")]
        await abort.settle(jobs, "a draining job with a failing write")
    else:
        await env.write_ok(orc.ABORT, victim.index)
        await settle(env, jobs)
        await expect_ignored(env, victim)
    await quiet(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_draining_error(dut):
    env = await loaded_env(dut, "test_stress_draining_error", irq=orc.IRQ_IDLE | orc.IRQ_ABORT_IGNORED)
    await draining_error(env, False)
    await draining_error(env, True)

    # live after abort-all
    jobs = make_jobs(env, [("inflate", 500), ("bitmap", 300)], "after abort-all")
    await env.submit_all(jobs)
    await env.enable()
    await settle(env, jobs)


# aborts at random moments of short jobs that keep every slot turning over
CHURN_KINDS = [("tiny", 5), ("plain", 60), ("stored", 100), ("inflate", 150), ("bitmap", 80), ("short", 30),
               ("rejected", 10), ("empty", 0)]


async def abort_churn(env, count, latency_jitter=60):
    rng = env.rng
    await env.enable()
    jobs = []
    flagged = {}
    for number in range(count):
        kind, values = rng.choice(CHURN_KINDS)
        job = make_job(env, kind, values, f"churn {number} {kind}")
        await env.submit(job)
        jobs.append(job)
        targets = [item for item in env.live if item not in flagged]
        if not targets or rng.random() < 0.4:
            continue

        # a target whose record is written meanwhile is retiring, and its ring index is not reused before
        # the next hand-over
        target = rng.choice(targets)
        await ClockCycles(env.dut.clk, rng.randrange(0, latency_jitter))
        target.outcomes = [env.aborted()] + target.expected.outcomes
        await env.write_ok(orc.ABORT, target.index)
        info = await abort_info(env)
        assert info in (0, 1 | target.index << 4), f"ABORT_INFO {info:#x} after the abort of ring {target.index}"
        flagged[target] = bool(info)
        if info:
            await env.write_ok(orc.ABORT_INFO, 1)
    await settle(env, jobs)

    for target, ignored in flagged.items():
        killed = target.record[0] >> 8 & 3 == orc.STATUS_ABORTED
        assert killed != ignored, f"'{target.label}' (ring {target.index}) ended " \
                                  f"{'aborted' if killed else 'not aborted'} and its abort was " \
                                  f"{'flagged' if ignored else 'not flagged'}"
    env.dut._log.info("%d aborts, %d taken, %d ignored", len(flagged), sum(not item for item in flagged.values()),
                      sum(flagged.values()))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stress_abort_churn(dut):
    env = await loaded_env(dut, "test_stress_abort_churn", read=20, read_jitter=60, write=20, write_jitter=120)
    await abort_churn(env, 70)

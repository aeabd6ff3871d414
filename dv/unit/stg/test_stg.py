import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

PRODUCERS = 9
ENGINES = 8
SLOTS = 4
PAGES = 256
PAGE_CAP = 32
LINE_BYTES = 128
BEAT_BYTES = 64
LINE_MASK = (1 << (LINE_BYTES * 8)) - 1
WORDS = 16
WORD_BITS = 64
CHECK_BITS = 8
ERR_STG_ECC = 0x30
KILL_DELAY = 4


class Job:
    def __init__(self, name, slot):
        self.name = name
        self.slot = slot
        self.entries = []
        self.killed = False
        self.released = False
        self.beats = []
        self.errors = []
        self.expect_error = None
        self.stop_at = None
        self.fixed = 0
        self.expect_fixed = 0

    def expected(self):
        beats = []
        decoded = 0
        stream_len = 0
        for entry in self.entries:
            if entry.eoj:
                stream_len = entry.hdr_off
                continue
            for start in range(0, len(entry.data), BEAT_BYTES):
                piece = entry.data[start : start + BEAT_BYTES]
                beats.append((piece, entry.hdr_off, decoded, False))
                decoded += len(piece)
        beats.append((b"", stream_len, decoded, True))
        return beats


class Entry:
    def __init__(self, job, producer, eoj, hdr_off, data=b""):
        self.job = job
        self.producer = producer
        self.eoj = eoj
        self.hdr_off = hdr_off
        self.data = data
        self.live = False
        self.killed = False


class Producer:
    def __init__(self, index, rate, rng):
        self.index = index
        self.rate = rate
        self.rng = rng
        self.entries = deque()
        self.lines = None
        self.line = None
        self.accepted = 0

    def split(self, entry):
        data = entry.data
        lines = [data[i : i + LINE_BYTES] for i in range(0, len(data), LINE_BYTES)]
        if not lines or (len(data) % LINE_BYTES == 0 and self.rng.random() < 0.5):
            lines.append(b"")
        return deque(lines)

    def step(self):
        """Choose the line to present this cycle, or None."""
        if self.line is not None:
            return self.line
        while self.entries:
            entry = self.entries[0]
            if not entry.pushed_done:
                return None
            if not entry.live:
                self.entries.popleft()
                continue
            if self.lines is None:
                self.lines = self.split(entry)
            if self.rng.random() >= self.rate:
                return None
            if entry.killed:
                self.line = (entry, b"", True)
            else:
                data = self.lines[0]
                self.line = (entry, data, len(self.lines) == 1)
            return self.line
        return None

    def accept(self):
        entry, data, last = self.line
        self.line = None
        self.accepted += 1
        if not entry.killed or data:
            self.lines.popleft()
        if last:
            self.lines = None
            self.entries.popleft()


class Harness:
    def __init__(self, dut, seed, rates=None, sb_ready_rate=0.8, oq_rate=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.jobs = []
        self.stream = deque()
        rates = rates or [self.rng.choice([0.3, 0.6, 1.0]) for _ in range(PRODUCERS)]
        self.producers = [Producer(p, rates[p], self.rng) for p in range(PRODUCERS)]
        self.sb_ready_rate = sb_ready_rate
        self.oq_rate = oq_rate
        self.kill = 0
        self.cycle = 0
        self.oq_current = None
        self.oq_wait = 0
        self.oq_gap = False
        self.withdrawn = 0
        self.slot_jobs = {s: deque() for s in range(SLOTS)}
        self.min_free = PAGES
        self.max_held_by_non_head = 0
        self.first_beat = None
        self.last_beat = None
        self.beat_count = 0
        self.backdoor = None

    def add_job(self, job):
        self.jobs.append(job)
        for entry in job.entries:
            entry.pushed_done = False
            self.stream.append(entry)
            if not entry.eoj:
                self.producers[entry.producer].entries.append(entry)
        self.slot_jobs[job.slot].append(job)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.oq_valid.value = 0
        dut.oq_slot.value = 0
        dut.oq_producer.value = 0
        dut.oq_eoj.value = 0
        dut.oq_hdr_off.value = 0
        dut.pl_valid.value = 0
        dut.pl_data.value = 0
        dut.pl_bytes.value = 0
        dut.pl_last.value = 0
        dut.sb_ready.value = 0
        dut.job_kill.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def start_kill(self, job):
        job.killed = True
        self.kill |= 1 << job.slot
        for entry in job.entries:
            if entry.live:
                entry.killed = True

    def oq_pick(self):
        if self.oq_current is not None:
            return self.oq_current
        if self.oq_gap:
            self.oq_gap = False
            return None
        while self.stream:
            entry = self.stream[0]
            if entry.job.killed:
                entry.pushed_done = True
                self.stream.popleft()
                continue
            # a slot is reused only once its previous job has left
            if (self.kill >> entry.job.slot) & 1 or self.slot_jobs[entry.job.slot][0] is not entry.job:
                return None
            if self.rng.random() >= self.oq_rate:
                return None
            self.oq_current = entry
            return entry
        return None

    async def run(self, max_cycles, kill_at=None, kill_job=None, sb_hold=0, kill_wait=None):
        dut = self.dut
        killing = False
        busy_low = 0
        while self.cycle < max_cycles:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.backdoor is not None:
                self.backdoor.step(self.cycle)

            # a kill names the job that holds the slot now, and one whose end has passed is not killed
            if (
                kill_at is not None
                and self.cycle == kill_at
                and self.slot_jobs[kill_job.slot]
                and self.slot_jobs[kill_job.slot][0] is kill_job
            ):
                self.start_kill(kill_job)
                killing = True

            # or once an entry of the job has waited kill_wait cycles on a full queue
            if (
                kill_wait is not None
                and not kill_job.killed
                and self.oq_current is not None
                and self.oq_current.job is kill_job
                and self.oq_wait >= kill_wait
            ):
                self.start_kill(kill_job)
                killing = True

            entry = self.oq_pick()
            if entry is not None:
                dut.oq_valid.value = 1
                dut.oq_slot.value = entry.job.slot
                dut.oq_producer.value = entry.producer
                dut.oq_eoj.value = int(entry.eoj)
                dut.oq_hdr_off.value = entry.hdr_off
            else:
                dut.oq_valid.value = 0

            valid = 0
            last = 0
            data = 0
            nbytes = 0
            presented = []
            for producer in self.producers:
                line = producer.step()
                if line is None:
                    continue
                _, payload, is_last = line
                p = producer.index
                valid |= 1 << p
                last |= int(is_last) << p
                data |= int.from_bytes(payload.ljust(LINE_BYTES, b"\xa5"), "little") << (p * LINE_BYTES * 8)
                nbytes |= len(payload) << (p * 8)
                presented.append(producer)
            dut.pl_valid.value = valid
            dut.pl_last.value = last
            dut.pl_data.value = data
            dut.pl_bytes.value = nbytes
            sb_ready = int(self.cycle > sb_hold and self.rng.random() < self.sb_ready_rate)
            dut.sb_ready.value = sb_ready
            dut.job_kill.value = self.kill

            await ReadOnly()
            free = int(dut.pg_free_count.value)
            self.min_free = min(self.min_free, free)
            # as in the parser, a killed slot's entry leaves at the next edge, taken or not, and
            # no entry is offered in the cycle after a withdrawal
            if entry is not None:
                oq_ready = int(dut.oq_ready.value)
                entry_killed = (self.kill >> entry.job.slot) & 1
                if oq_ready or entry_killed:
                    if not oq_ready:
                        self.withdrawn += 1
                        self.oq_gap = True
                    entry.pushed_done = True
                    entry.live = not entry_killed
                    self.stream.popleft()
                    self.oq_current = None
                    self.oq_wait = 0
                else:
                    self.oq_wait += 1
            ready = int(dut.pl_ready.value)
            for producer in presented:
                if (ready >> producer.index) & 1:
                    producer.accept()
            if int(dut.sb_valid.value) and sb_ready:
                self.take_beat()
            if self.backdoor is not None:
                self.backdoor.sample()
            if int(dut.stg_ecc_fixed.value):
                slot = int(dut.stg_ecc_fixed_slot.value)
                assert self.slot_jobs[slot], f"corrected word reported for idle slot {slot}"
                self.slot_jobs[slot][0].fixed += 1
            if int(dut.stg_err_valid.value):
                slot = int(dut.stg_err_slot.value)
                assert self.slot_jobs[slot], f"error reported for idle slot {slot}"
                failed = self.slot_jobs[slot][0]
                failed.errors.append(
                    (int(dut.stg_err_code.value), int(dut.stg_err_soff.value), int(dut.stg_err_doff.value))
                )
                # the job table kills the failed job a few cycles later
                if not killing and not failed.killed:
                    kill_at = self.cycle + KILL_DELAY
                    kill_job = failed
            busy = int(dut.stg_busy.value)

            if killing:
                if not (busy >> kill_job.slot) & 1:
                    busy_low += 1
                else:
                    busy_low = 0
                if busy_low >= 2:
                    await RisingEdge(dut.clk)
                    self.kill &= ~(1 << kill_job.slot)
                    kill_job.released = True
                    self.slot_jobs[kill_job.slot].remove(kill_job)
                    killing = False
                    continue

            if self.finished():
                break
        if not self.finished():
            self.report()
        return self.cycle

    def report(self):
        dut = self.dut
        log = dut._log
        log.warning(f"stuck at cycle {self.cycle}: kill {self.kill:#x}, {len(self.stream)} entries not pushed")
        for job in self.jobs:
            log.warning(f"  {job.name} slot {job.slot} killed {job.killed} released {job.released} beats {len(job.beats)}")
        for producer in self.producers:
            if producer.entries:
                entry = producer.entries[0]
                log.warning(
                    f"  producer {producer.index}: {len(producer.entries)} entries, first of {entry.job.name} "
                    f"live {entry.live} killed {entry.killed} pushed {entry.pushed_done} line {producer.line is not None}"
                )
        for name in ("oq_head_valid", "oq_head_entry", "oq_head_dead", "oq_head_done", "oq_head_eoj",
                     "oq_head_written", "oq_head_alloc", "pg_free_count", "stg_busy"):
            log.warning(f"  {name} = {getattr(dut, name).value}")

    def take_beat(self):
        dut = self.dut
        slot = int(dut.sb_slot.value)
        nbytes = int(dut.sb_bytes.value)
        data = int(dut.sb_data.value).to_bytes(BEAT_BYTES, "little")[:nbytes]
        beat = (data, int(dut.sb_chunk_off.value), int(dut.sb_dec_off.value), bool(int(dut.sb_eoj.value)))
        assert self.slot_jobs[slot], f"beat for slot {slot} with no job"
        job = self.slot_jobs[slot][0]
        job.beats.append(beat)
        if beat[3]:
            self.slot_jobs[slot].popleft()
        if self.first_beat is None:
            self.first_beat = self.cycle
        self.last_beat = self.cycle
        self.beat_count += 1

    def finished(self):
        for job in self.jobs:
            if job.killed:
                if not job.released:
                    return False
            elif not job.beats or not job.beats[-1][3]:
                return False
        return True

    async def settle(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.oq_valid.value = 0
        dut.pl_valid.value = 0
        dut.sb_ready.value = 1
        for _ in range(20):
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.sb_valid.value) == 0, "beat left over"
        assert int(dut.stg_busy.value) == 0, f"busy {int(dut.stg_busy.value):#x} when idle"
        assert int(dut.pg_free_count.value) == PAGES, f"{int(dut.pg_free_count.value)} pages free when idle"
        assert int(dut.oq_head_valid.value) == 0, "order queue not empty"

    def check(self):
        for job in self.jobs:
            assert job.fixed == job.expect_fixed, f"{job.name}: {job.fixed} corrected words reported, expected {job.expect_fixed}"
            if job.expect_error is None:
                assert not job.errors, f"{job.name}: unexpected error {job.errors}"
            else:
                assert job.errors == [job.expect_error], f"{job.name}: errors {job.errors}, expected {job.expect_error}"
                assert job.killed, f"{job.name}: not killed after its error"
                for beat in job.beats:
                    assert beat[2] + len(beat[0]) <= job.stop_at, f"{job.name}: beat at {beat[2]} delivered past the bad line"
            expected = job.expected()
            got = job.beats
            if job.killed:
                assert got == expected[: len(got)], f"{job.name}: beats before the kill differ"
                continue
            assert len(got) == len(expected), f"{job.name}: {len(got)} beats, expected {len(expected)}"
            for index, (have, want) in enumerate(zip(got, expected)):
                assert have == want, (
                    f"{job.name} beat {index}: got bytes {len(have[0])} chunk {have[1]} dec {have[2]} eoj {have[3]}, "
                    f"expected bytes {len(want[0])} chunk {want[1]} dec {want[2]} eoj {want[3]}"
                    + ("" if have[0] == want[0] else " (data differs)")
                )


class Backdoor:
    """Flips bits of staged lines in the bank arrays, found by the data they were written with."""

    def __init__(self, dut, flip_cycle):
        self.dut = dut
        self.flip_cycle = flip_cycle
        self.where = {}
        self.read = set()
        self.flips = []
        self.flipped = 0

    def plan(self, value, bits):
        self.flips.append((value, bits))

    def sample(self):
        ram = self.dut.u_ram
        if int(ram.ram_wr_valid_c.value):
            place = (int(ram.ram_wr_bank_c.value), int(ram.ram_wr_addr_c.value))
            self.where[int(ram.ram_wr_data_c.value)] = place
            self.read.discard(place)
        if int(ram.rd_ram_valid_r1.value):
            self.read.add((int(ram.rd_ram_bank_r1.value), int(ram.rd_ram_addr_r1.value)))

    def step(self, cycle):
        if cycle != self.flip_cycle:
            return
        for value, bits in self.flips:
            assert value in self.where, "planned line was never written"
            bank, addr = self.where[value]
            assert (bank, addr) not in self.read, f"planned line at bank {bank} address {addr} already read"
            mem = self.dut.u_ram.g_bank[bank].u_bank.g_array.ram_mem
            word = int(mem[addr].value)
            for bit in bits:
                word ^= 1 << bit
            mem[addr].value = word
            self.flipped += 1


def line_value(entry, line):
    payload = entry.data[line * LINE_BYTES : (line + 1) * LINE_BYTES]
    return int.from_bytes(payload.ljust(LINE_BYTES, b"\xa5"), "little")


def line_offset(job, index, line):
    return sum(len(entry.data) for entry in job.entries[:index]) + line * LINE_BYTES


def data_bit(word, bit):
    return word * WORD_BITS + bit


def check_bit(word, bit):
    return LINE_BYTES * 8 + word * CHECK_BITS + bit


def stored_job(rng, name, slot, lengths, producers):
    job = Job(name, slot)
    offset = 0
    for length, producer in zip(lengths, producers):
        data = bytes(rng.getrandbits(8) for _ in range(length))
        job.entries.append(Entry(job, producer, False, offset, data))
        offset += 3 + length
    job.entries.append(Entry(job, 0, True, offset))
    return job


def make_job(rng, name, slot, chunks, producers=None, max_len=3000, empty_rate=0.1):
    job = Job(name, slot)
    offset = 0
    for _ in range(chunks):
        producer = rng.choice(producers) if producers else rng.randrange(PRODUCERS)
        if producer != 0 and rng.random() < empty_rate:
            length = 0
        else:
            length = rng.randrange(1 if producer == 0 else 0, max_len + 1)
        data = bytes(rng.getrandbits(8) for _ in range(length))
        job.entries.append(Entry(job, producer, False, offset, data))
        offset += 3 + rng.randrange(1, max_len + 1)
    job.entries.append(Entry(job, 0, True, offset))
    return job


@cocotb.test()
async def test_stream_rate(dut):
    """one long stored chunk at full rate: one beat per cycle"""
    rng = random.Random(1)
    harness = Harness(dut, 1, rates=[1.0] * PRODUCERS, sb_ready_rate=1.0, oq_rate=1.0)
    await harness.reset()
    job = Job("rate", 0)
    data = bytes(rng.getrandbits(8) for _ in range(64 * 1024))
    job.entries = [Entry(job, 0, False, 0, data), Entry(job, 0, True, len(data) + 3)]
    harness.add_job(job)
    await harness.run(20000)
    harness.check()
    beats = harness.beat_count
    span = harness.last_beat - harness.first_beat + 1
    dut._log.info(f"RATE {beats} beats in {span} cycles, {beats / span:.3f} beats per cycle")
    assert beats / span > 0.95, "stream rate below one beat per cycle"
    await harness.settle()


@cocotb.test()
async def test_random_jobs(dut):
    """interleaved chunks of several jobs from the bypass and eight engines, sb backpressure"""
    rng = random.Random(2)
    harness = Harness(dut, 2, sb_ready_rate=0.7)
    await harness.reset()
    for index in range(30):
        harness.add_job(make_job(rng, f"job{index}", index % SLOTS, rng.randrange(0, 14), max_len=rng.choice([300, 3000, 12000])))
    cycles = await harness.run(400000)
    harness.check()
    dut._log.info(f"PASS random jobs in {cycles} cycles, fewest free pages {harness.min_free}")
    await harness.settle()


@cocotb.test()
async def test_small_chunks(dut):
    """many tiny and empty chunks, empty jobs, full sb rate"""
    rng = random.Random(3)
    harness = Harness(dut, 3, rates=[1.0] * PRODUCERS, sb_ready_rate=1.0, oq_rate=1.0)
    await harness.reset()
    for index in range(16):
        harness.add_job(make_job(rng, f"tiny{index}", index % SLOTS, rng.randrange(0, 12), max_len=200, empty_rate=0.3))
    await harness.run(100000)
    harness.check()
    await harness.settle()


@cocotb.test()
async def test_kill_mid_job(dut):
    """kill of a job whose chunks are being written and read; the jobs around it stay exact"""
    rng = random.Random(4)
    harness = Harness(dut, 4, sb_ready_rate=0.6)
    await harness.reset()
    before = make_job(rng, "before", 0, 4, max_len=4000)
    victim = make_job(rng, "victim", 1, 12, max_len=6000, empty_rate=0.0)
    after = make_job(rng, "after", 2, 5, max_len=4000)
    reuse = make_job(rng, "reuse", 1, 4, max_len=4000)
    for job in (before, victim, after, reuse):
        harness.add_job(job)
    await harness.run(200000, kill_at=400, kill_job=victim)
    harness.check()
    assert victim.released, "kill never released"
    dut._log.info(f"PASS kill, {len(victim.beats)} beats of the killed job before the kill")
    await harness.settle()


@cocotb.test()
async def test_kill_at_head(dut):
    """kill while the killed job is the head and sb is stalled"""
    rng = random.Random(5)
    harness = Harness(dut, 5, sb_ready_rate=0.5)
    await harness.reset()
    victim = make_job(rng, "victim", 0, 10, max_len=8000, empty_rate=0.0)
    after = make_job(rng, "after", 1, 6, max_len=4000)
    harness.add_job(victim)
    harness.add_job(after)
    await harness.run(200000, kill_at=150, kill_job=victim, sb_hold=300)
    harness.check()
    await harness.settle()


@cocotb.test()
async def test_kill_waiting_entry(dut):
    """an entry waiting on a full queue is withdrawn when its slot is killed; the other jobs stay exact"""
    rng = random.Random(11)
    harness = Harness(dut, 11, sb_ready_rate=0.7, oq_rate=1.0)
    await harness.reset()
    first = make_job(rng, "first", 0, 20, max_len=300)
    second = make_job(rng, "second", 1, 20, max_len=300)
    victim = make_job(rng, "victim", 2, 40, max_len=300, empty_rate=0.0)
    after = make_job(rng, "after", 3, 6, max_len=2000)
    reuse = make_job(rng, "reuse", 2, 4, max_len=2000)
    for job in (first, second, victim, after, reuse):
        harness.add_job(job)

    # sb stays stalled until long after the kill, so the queue is still full when the entry leaves
    await harness.run(200000, kill_job=victim, kill_wait=5, sb_hold=600)
    assert harness.withdrawn == 1, f"{harness.withdrawn} entries withdrawn, expected one"
    assert victim.killed and victim.released, "kill of the waiting entry's slot never released"
    assert not victim.beats, f"{len(victim.beats)} beats of the killed job delivered"
    harness.check()
    dut._log.info(f"PASS waiting entry withdrawn on a kill, {harness.beat_count} beats of the other jobs exact")
    await harness.settle()


@cocotb.test()
async def test_empty_pool(dut):
    """the pool drains to the head reserve and to zero while the head keeps moving"""
    rng = random.Random(6)
    rates = [1.0] * PRODUCERS
    rates[1] = 0.2
    harness = Harness(dut, 6, rates=rates, sb_ready_rate=0.5, oq_rate=1.0)
    await harness.reset()
    job = Job("pool", 0)
    offset = 0
    # slow head chunk from engine 1, then 40 KiB chunks from every other producer
    for producer in [1, 0, 2, 3, 4, 5, 6, 7, 8, 1]:
        length = 20000 if producer == 1 else 40000
        data = bytes(rng.getrandbits(8) for _ in range(length))
        job.entries.append(Entry(job, producer, False, offset, data))
        offset += length + 3
    job.entries.append(Entry(job, 0, True, offset))
    harness.add_job(job)
    await harness.run(400000, sb_hold=3000)
    harness.check()
    dut._log.info(f"COVER fewest free pages {harness.min_free}")
    assert harness.min_free <= 2, "head reserve never reached"
    await harness.settle()


@cocotb.test()
async def test_page_cap(dut):
    """a long stored chunk behind a slow engine chunk holds at most 32 pages until it is the head"""
    rng = random.Random(7)
    rates = [1.0] * PRODUCERS
    rates[1] = 0.05
    harness = Harness(dut, 7, rates=rates, sb_ready_rate=1.0, oq_rate=1.0)
    await harness.reset()
    job = Job("cap", 0)
    head = bytes(rng.getrandbits(8) for _ in range(6000))
    body = bytes(rng.getrandbits(8) for _ in range(256 * 1024))
    job.entries = [
        Entry(job, 1, False, 0, head),
        Entry(job, 0, False, len(head) + 3, body),
        Entry(job, 0, True, len(head) + len(body) + 6),
    ]
    harness.add_job(job)

    held_max = 0

    async def watch():
        nonlocal held_max
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.oq_head_valid.value) and int(dut.oq_head_entry.value) == 0:
                held_max = max(held_max, PAGES - int(dut.pg_free_count.value))

    watcher = cocotb.start_soon(watch())
    await harness.run(400000)
    watcher.cancel()
    harness.check()
    head_pages = (len(head) + 1023) // 1024
    dut._log.info(f"COVER pages held while the engine chunk was the head: {held_max}")
    assert held_max <= head_pages + PAGE_CAP, f"{held_max} pages held, cap exceeded"
    assert held_max >= PAGE_CAP, "bypass chunk never reached the cap"
    await harness.settle()


@cocotb.test()
async def test_random_kills(dut):
    """rounds of random jobs, each with one job killed at a random time, without reset between rounds"""
    rng = random.Random(8)
    first = True
    withdrawn = 0
    for round_index in range(6):
        harness = Harness(dut, 100 + round_index, sb_ready_rate=rng.choice([0.3, 0.7, 1.0]))
        if first:
            await harness.reset()
            first = False
        jobs = [
            make_job(rng, f"r{round_index}j{index}", index % SLOTS, rng.randrange(1, 10), max_len=rng.choice([500, 5000]))
            for index in range(rng.randrange(2, 7))
        ]
        for job in jobs:
            harness.add_job(job)
        victim = rng.choice(jobs)
        await harness.run(400000, kill_at=rng.randrange(20, 1500), kill_job=victim)
        harness.check()
        await harness.settle()
        withdrawn += harness.withdrawn
    dut._log.info(f"COVER entries withdrawn on a kill: {withdrawn}")
    dut._log.info("PASS random kills")


@cocotb.test()
async def test_ecc_single(dut):
    """single flips in data and check bits of every word position are corrected and counted per job"""
    rng = random.Random(9)
    harness = Harness(dut, 9, rates=[1.0] * PRODUCERS, sb_ready_rate=0.8, oq_rate=1.0)
    await harness.reset()
    backdoor = Backdoor(dut, 400)
    harness.backdoor = backdoor
    first = stored_job(rng, "first", 0, [4096, 3000], [0, 3])
    second = stored_job(rng, "second", 1, [2000], [2])
    harness.add_job(first)
    harness.add_job(second)

    # the reader runs a few lines ahead of sb, so lines 0 to 7 of the head chunk are left alone
    lines = [(0, k) for k in range(8, 32)] + [(1, k) for k in range(0, 23)]
    for index in range(2 * WORDS):
        entry, line = lines[index]
        word = index % WORDS
        bit = data_bit(word, rng.randrange(WORD_BITS)) if index < WORDS else check_bit(word, rng.randrange(CHECK_BITS))
        backdoor.plan(line_value(first.entries[entry], line), [bit])
    entry, line = lines[2 * WORDS]
    backdoor.plan(
        line_value(first.entries[entry], line),
        [data_bit(0, 5), data_bit(7, 63), data_bit(15, 0), check_bit(9, 7)],
    )

    # the last line holds 56 bytes, so a double flip in its padding is never seen
    backdoor.plan(line_value(first.entries[1], 23), [data_bit(3, 17), data_bit(12, 1), data_bit(12, 2)])
    first.expect_fixed = 2 * WORDS + 4 + 1

    backdoor.plan(line_value(second.entries[0], 3), [check_bit(4, 0)])
    backdoor.plan(line_value(second.entries[0], 9), [data_bit(11, 40)])
    second.expect_fixed = 2

    await harness.run(100000, sb_hold=600)
    assert backdoor.flipped == len(backdoor.flips), "not every planned flip was placed"
    harness.check()
    dut._log.info(f"PASS corrected {first.fixed} + {second.fixed} words, data exact")
    await harness.settle()


@cocotb.test()
async def test_ecc_double(dut):
    """a double flip in each word position ends its job with STG_ECC and its offsets; the next jobs stay exact"""
    rng = random.Random(10)
    kinds = [("data", "data"), ("data", "check"), ("check", "check")]
    first = True
    for word in range(WORDS):
        harness = Harness(dut, 200 + word, rates=[1.0] * PRODUCERS, sb_ready_rate=rng.choice([0.5, 1.0]), oq_rate=1.0)
        if first:
            await harness.reset()
            first = False
        backdoor = Backdoor(dut, 300)
        harness.backdoor = backdoor
        slot = word % SLOTS
        victim = stored_job(
            rng, f"victim{word}", slot, [rng.randrange(1500, 3000), rng.randrange(2000, 4000)], [0, rng.randrange(1, PRODUCERS)]
        )
        after = stored_job(rng, f"after{word}", (slot + 1) % SLOTS, [rng.randrange(500, 5000)], [rng.randrange(PRODUCERS)])
        reuse = stored_job(rng, f"reuse{word}", slot, [rng.randrange(500, 3000)], [0])
        for job in (victim, after, reuse):
            harness.add_job(job)

        if word % 2 == 0:
            index, line = 0, rng.randrange(9, len(victim.entries[0].data) // LINE_BYTES)
        else:
            index, line = 1, rng.randrange(0, len(victim.entries[1].data) // LINE_BYTES)
        bits = []
        for kind in kinds[word % len(kinds)]:
            while True:
                bit = data_bit(word, rng.randrange(WORD_BITS)) if kind == "data" else check_bit(word, rng.randrange(CHECK_BITS))
                if bit not in bits:
                    break
            bits.append(bit)
        backdoor.plan(line_value(victim.entries[index], line), bits)

        # a corrected word ahead of the bad one still counts for the failed job
        backdoor.plan(line_value(victim.entries[0], 8), [data_bit((word + 1) % WORDS, 9)])
        victim.expect_fixed = 1

        start = line_offset(victim, index, line)
        victim.stop_at = start
        victim.expect_error = (ERR_STG_ECC, victim.entries[index].hdr_off, start + (BEAT_BYTES if word >= 8 else 0))

        await harness.run(200000, sb_hold=400)
        assert backdoor.flipped == len(backdoor.flips), "not every planned flip was placed"
        harness.check()
        await harness.settle()
    dut._log.info("PASS double flips in every word position")

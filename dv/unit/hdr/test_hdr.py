import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import rle_runs as rl

LANES = 16
SEED = int(os.environ.get("HDR_SEED", "1"))


@dataclass
class Job:
    slot: int
    signed: bool
    beats: list
    expected: list
    error: tuple = None
    kill_after: int = None
    received: list = field(default_factory=list)
    accepts: list = field(default_factory=list)
    done: bool = False
    killed: bool = False
    start_cycle: int = None
    end_cycle: int = None


def chunk_sizes(rng, total, style):
    if style == "none":
        return [total]
    sizes = []
    left = total
    while left > 0:
        if style == "tiny":
            size = rng.randint(1, 3)
        else:
            size = rng.choice([rng.randint(1, 8), rng.randint(1, 300), rng.randint(100, 4000)])
        size = min(size, left)
        sizes.append(size)
        left -= size
    return sizes


def make_job(rng, slot, signed, runs, style="zlib", beat_max=64, cut=None, full=False):
    """Frame the runs as a decoded stream, chunks and sb beats.

    runs is a list of rle_runs.Run or raw byte lists (for malformed runs). cut ends the
    stream after that many bytes.
    """
    stream = []
    starts = []
    for run in runs:
        starts.append(len(stream))
        stream += run.data if isinstance(run, rl.Run) else run
    if cut is not None:
        stream = stream[:cut]
    sizes = chunk_sizes(rng, len(stream), style)
    chunks = []
    doff = 0
    soff = 0
    for size in sizes:
        chunks.append((doff, size, 0 if style == "none" else soff))
        doff += size
        soff += 3 + size
    stream_len = len(stream) if style == "none" else soff

    def soff_of(offset):
        for start, size, chunk_off in chunks:
            if start <= offset < start + size:
                return chunk_off
        raise AssertionError("offset outside the stream")

    beats = []
    for start, size, chunk_off in chunks:
        pos = start
        while pos < start + size:
            n = beat_max if full or rng.random() < 0.7 else rng.randint(1, beat_max)
            n = min(n, start + size - pos)
            beats.append((bytes(stream[pos:pos + n]), chunk_off, pos, False))
            pos += n
    beats.append((b"", stream_len, len(stream), True))

    expected = []
    for run, start in zip(runs, starts):
        if isinstance(run, rl.Run) and start + len(run.data) <= len(stream):
            expected.append((run, soff_of(start), start))
    expected.append((None, stream_len, len(stream)))
    job = Job(slot, signed, beats, expected)
    job.soff_of = soff_of
    job.starts = starts
    return job


class Harness:
    def __init__(self, dut, rng, ready=0.7, valid=0.8, release_max=4):
        self.dut = dut
        self.rng = rng
        self.ready = ready
        self.valid = valid
        self.release_max = release_max
        self.cycle = 0
        self.kill = 0
        self.kill_clear = 0
        self.jobs = []
        self.queue = []
        self.beat = None
        self.reads = []
        self.read_check = None
        self.reader_busy = False
        self.reader_job = None
        self.release_wait = None
        self.release_half = 0
        self.commands = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("sb_valid", "sb_data", "sb_bytes", "sb_slot", "sb_eoj", "sb_chunk_off",
                     "sb_dec_off", "job_signed", "job_kill", "rc_ready", "rb_rd_en",
                     "rb_rd_half", "rb_rd_group", "rb_release", "rb_release_half"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def add(self, job):
        self.jobs.append(job)
        for beat in job.beats:
            self.queue.append((job, beat))

    def owner(self, slot):
        for job in self.jobs:
            if job.slot == slot and not job.done:
                return job
        raise AssertionError(f"command for slot {slot} with no job open")

    def slot_free(self, job):
        for other in self.jobs:
            if other is job:
                return True
            if other.slot == job.slot and not other.done:
                return False
        return True

    def kill_job(self, job):
        if job.killed or job.done:
            return
        job.killed = True
        self.kill |= 1 << job.slot
        self.queue = [item for item in self.queue if item[0] is not job]
        if self.reader_job is job:
            self.reads = []
            self.release_wait = None
            self.reader_busy = False
            self.reader_job = None

    def drive(self):
        dut = self.dut
        rng = self.rng
        signed = 0
        seen = set()
        for job in self.jobs:
            if not job.done and job.slot not in seen:
                seen.add(job.slot)
                signed |= int(job.signed) << job.slot
        dut.job_signed.value = signed
        dut.job_kill.value = self.kill

        # kill on time
        for job in self.jobs:
            if (job.kill_after is not None and job.start_cycle is not None and not job.done
                    and self.cycle - job.start_cycle >= job.kill_after):
                self.kill_job(job)
        dut.job_kill.value = self.kill

        # stream beats
        if self.beat is None and self.queue and rng.random() < self.valid:
            job = self.queue[0][0]
            if not self.kill >> job.slot & 1 and self.slot_free(job):
                self.beat = self.queue.pop(0)
        if self.beat is not None:
            job, (data, chunk_off, dec_off, eoj) = self.beat
            if job.start_cycle is None:
                job.start_cycle = self.cycle
            junk = rng.getrandbits(512)
            word = int.from_bytes(data, "little") | (junk & ~((1 << (8 * len(data))) - 1))
            dut.sb_valid.value = 1
            dut.sb_data.value = word
            dut.sb_bytes.value = len(data)
            dut.sb_slot.value = job.slot
            dut.sb_eoj.value = int(eoj)
            dut.sb_chunk_off.value = chunk_off
            dut.sb_dec_off.value = dec_off
        else:
            dut.sb_valid.value = 0

        # run commands and buffer reads
        dut.rc_ready.value = int(not self.reader_busy and rng.random() < self.ready)
        dut.rb_rd_en.value = 0
        dut.rb_release.value = 0
        if self.reads:
            half, group, check = self.reads.pop(0)
            dut.rb_rd_en.value = 1
            dut.rb_rd_half.value = half
            dut.rb_rd_group.value = group
            self.read_check = check
            if not self.reads:
                self.release_wait = rng.randint(0, self.release_max)
                self.release_half = half
        else:
            self.read_check = None
        if self.release_wait is not None and not self.reads:
            if self.release_wait == 0:
                dut.rb_release.value = 1
                dut.rb_release_half.value = self.release_half
                self.release_wait = None
                self.reader_busy = False
                self.reader_job = None
            else:
                self.release_wait -= 1

    def sample(self, last_check):
        dut = self.dut
        if self.beat is not None and int(dut.sb_ready.value):
            self.beat = None

        if last_check is not None:
            job, run, group = last_check
            data = int(dut.rb_rd_data.value)
            if not job.killed:
                for lane in range(LANES):
                    index = 16 * group + lane
                    if index in run.buffer:
                        got = (data >> (64 * lane)) & rl.MASK
                        assert got == run.buffer[index], (
                            f"slot {job.slot} value {index}: got {got:#x} want "
                            f"{run.buffer[index]:#x}")

        if int(dut.rc_valid.value) and int(dut.rc_ready.value):
            self.command()

        if int(dut.hdr_err_valid.value):
            slot = int(dut.hdr_err_slot.value)
            job = self.owner(slot)
            got = (int(dut.hdr_err_code.value), int(dut.hdr_err_soff.value),
                   int(dut.hdr_err_doff.value))
            assert job.error is not None, f"unexpected error {got} on slot {slot}"
            assert got == job.error, f"error {got} want {job.error}"
            job.error_seen = True
            self.kill_job(job)

        busy = int(dut.hdr_busy.value)
        for slot in range(4):
            if self.kill >> slot & 1 and not busy >> slot & 1:
                self.kill &= ~(1 << slot)
                for job in self.jobs:
                    if job.slot == slot and job.killed and not job.done:
                        job.done = True
                        job.end_cycle = self.cycle

    def command(self):
        dut = self.dut
        slot = int(dut.rc_slot.value)
        job = self.owner(slot)
        assert not job.killed, f"command for killed slot {slot}"
        got_eoj = int(dut.rc_eoj.value)
        index = len(job.received)
        assert index < len(job.expected), f"slot {slot}: extra command"
        run, soff, doff = job.expected[index]
        got_off = (int(dut.rc_soff.value), int(dut.rc_doff.value))
        assert got_off == (soff, doff), f"slot {slot} cmd {index}: offsets {got_off} want {(soff, doff)}"
        if run is None:
            assert got_eoj, f"slot {slot} cmd {index}: want end of job"
            assert job.error is None, f"slot {slot}: end of job after an error"
            job.done = True
            job.end_cycle = self.cycle
        else:
            assert not got_eoj, f"slot {slot} cmd {index}: early end of job"
            got = (int(dut.rc_type.value), int(dut.rc_len.value), int(dut.rc_first.value),
                   int(dut.rc_delta.value), int(dut.rc_fixed.value))
            want = run.command()
            if run.kind == rl.DIRECT:
                got = got[:2]
                want = want[:2]
            elif run.kind == rl.SHORT_REPEAT:
                got = got[:3]
                want = want[:3]
            assert got == want, f"slot {slot} cmd {index}: got {got} want {want}"
            if run.buffered:
                half = int(dut.rc_half.value)
                groups = (run.length + 15) // 16
                self.reads = [(half, g, (job, run, g)) for g in range(groups)]
                self.reader_busy = True
                self.reader_job = job
        job.received.append(run)
        job.accepts.append(self.cycle)
        self.commands += 1

    async def run(self, max_cycles=200000):
        dut = self.dut
        last_check = None
        while True:
            await FallingEdge(dut.clk)
            self.drive()
            check = self.read_check
            await ReadOnly()
            self.sample(last_check)
            last_check = check
            self.cycle += 1
            if all(job.done for job in self.jobs) and not self.queue and self.beat is None:
                break
            assert self.cycle < max_cycles, "time-out"
        for _ in range(4):
            await FallingEdge(dut.clk)
            dut.sb_valid.value = 0
            dut.rc_ready.value = 0
            dut.rb_rd_en.value = 0
            dut.rb_release.value = 0
            dut.job_kill.value = 0
        await ReadOnly()
        assert int(dut.hdr_busy.value) == 0, "busy after the last job"
        assert int(dut.rc_valid.value) == 0, "command left over"
        for job in self.jobs:
            if job.error is not None:
                assert getattr(job, "error_seen", False), f"slot {job.slot}: error not reported"
            elif not job.killed:
                assert len(job.received) == len(job.expected), f"slot {job.slot}: missing commands"


def random_runs(rng, signed, count):
    return [rl.random_run(rng, signed) for _ in range(count)]


@cocotb.test()
async def test_random_mix(dut):
    """Random run mixes, beat sizes, chunking and backpressure."""
    rng = random.Random(SEED)
    h = Harness(dut, rng)
    await h.reset()
    for n in range(16):
        signed = rng.random() < 0.5
        style = rng.choice(["none", "zlib", "zlib", "tiny"])
        runs = random_runs(rng, signed, rng.randint(0, 25) if style != "tiny" else 6)
        h.add(make_job(rng, n % 4, signed, runs, style=style,
                       beat_max=rng.choice([1, 7, 64])))
    await h.run()
    dut._log.info("random mix: %d commands in %d cycles", h.commands, h.cycle)


@cocotb.test()
async def test_widths(dut):
    """Every width code for direct and delta runs, edge counts and delta cases."""
    rng = random.Random(SEED + 1)
    h = Harness(dut, rng, ready=0.9, valid=0.9, release_max=2)
    await h.reset()
    n = 0
    for signed in (False, True):
        runs = []
        for code in range(32):
            for count in (1, 15, 16, 17, 33, rng.randint(1, 512)):
                runs.append(rl.direct(rng, signed, code=code, count=count))
            for count in (1, 2, 3, 4, 18, rng.randint(3, 512)):
                runs.append(rl.delta(rng, signed, code=code, count=count))
        # fixed, decreasing and wrapping deltas
        runs.append(rl.delta(rng, signed, code=0, count=512, base=5, slope=-3))
        runs.append(rl.delta(rng, signed, code=0, count=1, base=7, slope=0))
        runs.append(rl.delta(rng, signed, code=7, count=300, base=1000, slope=-1))
        runs.append(rl.delta(rng, signed, code=27, count=512, base=rl.MASK - 10, slope=3))
        runs.append(rl.delta(rng, signed, code=31, count=100, base=1 << 63, slope=-(1 << 62)))
        for size in range(1, 9):
            runs.append(rl.short_repeat(rng, signed, size=size))
        rng.shuffle(runs)
        for part in range(0, len(runs), 40):
            h.add(make_job(rng, n % 4, signed, runs[part:part + 40]))
            n += 1
    await h.run(max_cycles=400000)
    dut._log.info("widths: %d commands in %d cycles", h.commands, h.cycle)


@cocotb.test()
async def test_errors(dut):
    """Each error with its offsets, then a clean job in the same slot."""
    rng = random.Random(SEED + 2)
    h = Harness(dut, rng)
    await h.reset()
    n = 0

    def add_error(runs, code, bad, cut=None):
        nonlocal n
        job = make_job(rng, n % 4, False, runs, cut=cut)
        start = job.starts[bad]
        job.error = (code, job.soff_of(start), start)
        job.expected = [e for e in job.expected if e[0] is not None and e[2] < start]
        h.add(job)
        n += 1
        signed = rng.random() < 0.5
        h.add(make_job(rng, n % 4, signed, random_runs(rng, signed, 5)))
        n += 1

    for _ in range(3):
        # truncated short repeat, direct header, delta varint and packed data
        lead = random_runs(rng, False, rng.randint(0, 4))
        for victim in (rl.short_repeat(rng, False, size=8), rl.direct(rng, False, code=9, count=40),
                       rl.delta(rng, False, code=5, count=60, base=1 << 40, slope=1 << 30)):
            runs = lead + [victim]
            total = sum(len(r.data) for r in runs)
            start = total - len(victim.data)
            cut = rng.randint(start + 1, total - 1)
            add_error(runs, rl.HDR_TRUNCATED, len(lead), cut=cut)
        # truncation inside the first header byte pair
        runs = lead + [rl.direct(rng, False, code=3, count=10)]
        total = sum(len(r.data) for r in runs)
        add_error(runs, rl.HDR_TRUNCATED, len(lead), cut=total - len(runs[-1].data) + 1)
        # overlong varints and patched base
        add_error(lead + [rl.bad_varint_run("base")], rl.HDR_VARINT, len(lead))
        add_error(lead + [rl.bad_varint_run("delta")], rl.HDR_VARINT, len(lead))
        add_error(lead + [[0x80 | 0x3E, 0x10, 0x20, 0x30] + [0] * 20], rl.HDR_PB_UNBUILT,
                  len(lead))
    await h.run()
    dut._log.info("errors: %d commands in %d cycles", h.commands, h.cycle)


@cocotb.test()
async def test_kill(dut):
    """Kill jobs mid-run, then check the jobs that follow."""
    rng = random.Random(SEED + 3)
    h = Harness(dut, rng, release_max=20)
    await h.reset()
    for n in range(24):
        signed = rng.random() < 0.5
        runs = random_runs(rng, signed, rng.randint(5, 20))
        job = make_job(rng, n % 4, signed, runs)
        if n % 2 == 0:
            job.kill_after = rng.randint(0, 120)
        h.add(job)
    await h.run()
    dut._log.info("kill: %d commands in %d cycles", h.commands, h.cycle)


@cocotb.test()
async def test_throughput(dut):
    """512-value runs at 32 bits and back-to-back short repeats."""
    rng = random.Random(SEED + 4)
    h = Harness(dut, rng, ready=1.0, valid=1.0, release_max=0)
    await h.reset()
    runs = 24
    job = make_job(rng, 0, False, [rl.direct(rng, False, code=27, count=512)
                                   for _ in range(runs)], style="none", full=True)
    h.add(job)
    job2 = make_job(rng, 1, True, [rl.delta(rng, True, code=27, count=512)
                                   for _ in range(runs)], style="none", full=True)
    h.add(job2)
    job3 = make_job(rng, 2, False, [rl.short_repeat(rng, False) for _ in range(400)],
                    style="none", full=True)
    h.add(job3)
    await h.run()
    # steady state, from the second run command to the last
    for name, j, limit in (("direct", job, 33.0), ("delta", job2, 34.0)):
        per_run = (j.accepts[-2] - j.accepts[1]) / (runs - 2)
        total = (j.end_cycle - j.start_cycle) / runs
        dut._log.info("%s 512 x 32-bit: %.2f cycles per run, %.2f with job start and end",
                      name, per_run, total)
        assert per_run <= limit, f"{name}: {per_run:.2f} cycles per run"
    per_repeat = (job3.accepts[-2] - job3.accepts[0]) / (len(job3.accepts) - 2)
    dut._log.info("short repeat: %.3f cycles per run", per_repeat)
    assert per_repeat <= 1.1, f"short repeat: {per_repeat:.2f} cycles per run"

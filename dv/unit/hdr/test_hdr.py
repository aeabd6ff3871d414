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
    def __init__(self, dut, rng, ready=0.7, valid=0.8, release_max=4, overlap=False):
        self.dut = dut
        self.rng = rng
        self.ready = ready
        self.valid = valid
        self.release_max = release_max
        # like hw_dec, take the next command while the current half is read, read its first
        # group two cycles after the command, and return each half with its last read
        self.overlap = overlap
        self.read_delay = 2 if overlap else 1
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
        self.tables = [{}, {}]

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
        if self.reads and self.reads[0][4] <= self.cycle:
            half, group, check, last, _ = self.reads.pop(0)
            dut.rb_rd_en.value = 1
            dut.rb_rd_half.value = half
            dut.rb_rd_group.value = group
            self.read_check = check
            if last:
                self.release_wait = rng.randint(0, self.release_max)
                self.release_half = half
        else:
            self.read_check = None
        if self.release_wait is not None:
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

        if int(dut.pt_wr_valid.value):
            self.table_write()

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

    def table_write(self):
        dut = self.dut
        half = int(dut.pt_wr_half.value)
        if int(dut.pt_wr_clear.value):
            self.tables[half] = {}
        lanes = int(dut.pt_wr_lanes.value)
        ordinals = int(dut.pt_wr_ordinal.value)
        indices = int(dut.pt_wr_index.value)
        values = int(dut.pt_wr_value.value)
        for lane in range(LANES):
            if lanes >> lane & 1:
                index = indices >> (9 * lane) & 0x1FF
                self.tables[half][index] = (ordinals >> (5 * lane) & 0x1F,
                                            values >> (64 * lane) & rl.MASK)

    def check_table(self, slot, index, run, half):
        table = self.tables[half]
        assert sorted(table) == sorted(run.patches), (
            f"slot {slot} cmd {index}: patched indices {sorted(table)} want {sorted(run.patches)}")
        for ordinal, patched in enumerate(sorted(run.patches)):
            got = table[patched]
            want = (ordinal, run.patches[patched])
            assert got == want, f"slot {slot} cmd {index} patch at {patched}: got {got} want {want}"

    def command(self):
        dut = self.dut
        slot = int(dut.rc_slot.value)
        # the command slice may still offer a command in the first cycle of its slot's kill,
        # and hw_dec drops it there
        if self.kill >> slot & 1:
            return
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
            elif run.kind in (rl.SHORT_REPEAT, rl.PATCHED):
                got = got[:3]
                want = want[:3]
            assert got == want, f"slot {slot} cmd {index}: got {got} want {want}"
            if run.kind == rl.PATCHED:
                self.check_table(slot, index, run, int(dut.rc_half.value))
            if run.buffered:
                half = int(dut.rc_half.value)
                groups = (run.length + 15) // 16
                start = self.cycle + self.read_delay
                self.reads += [(half, g, (job, run, g), g == groups - 1, start) for g in range(groups)]
                self.reader_busy = not self.overlap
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
            if (all(job.done for job in self.jobs) and not self.queue and self.beat is None
                    and not self.reads and self.release_wait is None):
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
        # patch width 64 with any gap width
        add_error(lead + [[0x80 | 0x3E, 0x10, 0x1F, 0x01] + [0] * 20], rl.HDR_PB_WIDTH,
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


@cocotb.test()
async def test_half_handoff(dut):
    """Runs back to back with the reader one run behind: a half is taken again as it is released."""
    rng = random.Random(SEED + 7)
    h = Harness(dut, rng, ready=1.0, valid=1.0, release_max=0, overlap=True)
    await h.reset()
    runs = 24
    job = make_job(rng, 0, False, [rl.direct(rng, False, code=27, count=512)
                                   for _ in range(runs)], style="none", full=True)
    h.add(job)
    mixed = [rl.direct(rng, False, code=rng.choice([7, 15, 27]), count=rng.choice([1, 16, 17, 200, 512]))
             for _ in range(40)]
    h.add(make_job(rng, 1, False, mixed, style="none", full=True))
    await h.run()
    per_run = (job.accepts[-2] - job.accepts[1]) / (runs - 2)
    dut._log.info("direct 512 x 32-bit, reader one run behind: %.2f cycles per run", per_run)
    assert per_run <= 33.0, f"direct: {per_run:.2f} cycles per run"


def patched_case(rng, width, base, count, patch_width, gap_width, indices, base_bytes=None,
                 entries=None):
    diffs = [rl.random_field(rng, width) for _ in range(count)]
    patches = [(index, rl.random_field(rng, patch_width) or 1) for index in sorted(indices)]
    if entries is None:
        entries = rl.patch_entries(patches, patch_width, gap_width)
    data = rl.patched_bytes(width, base, diffs, patch_width, gap_width, entries, base_bytes)
    return rl.patched_from_bytes(data)


def spaced(rng, count, widest, limit):
    indices = [rng.randint(0, widest)]
    while len(indices) < count:
        indices.append(min(indices[-1] + rng.randint(1, widest), limit - count + len(indices)))
    return indices


def patched_cases(rng):
    runs = []
    # the document run 2030, 2000, 2020, 1026010, 2040
    entries = rl.patch_entries([(3, 4000)], 12, 2)
    spec = rl.patched_bytes(8, 2000, [30, 0, 20, 10, 40], 12, 2, entries)
    assert spec == [0x8E, 0x04, 0x2B, 0x21, 0x07, 0xD0, 0x1E, 0x00, 0x14, 0x0A, 0x28, 0xFE, 0x80]
    runs.append(rl.patched_from_bytes(spec))
    # fillers for gaps above 255, a patch right after a filler, and an empty list
    runs.append(patched_case(rng, 6, 17, 512, 10, 8, [0, 300, 301, 511]))
    runs.append(patched_case(rng, 9, -5, 512, 7, 8, [256, 511]))
    runs.append(rl.patched_from_bytes(rl.patched_bytes(
        4, 0, [1] * 300, 4, 8, [255 << 4, 0 << 4 | 1, 1 << 4 | 2, 3 << 4 | 7])))
    runs.append(rl.patched_from_bytes(rl.patched_bytes(
        4, 0, [2] * 512, 4, 8, [255 << 4, 0 << 4 | 1, 1 << 4 | 2, 255 << 4, 0 << 4 | 7])))
    runs.append(patched_case(rng, 12, 99, 40, 8, 1, []))
    # 64-bit entries, wrapped patches and 64-bit data
    runs.append(patched_case(rng, 8, -(1 << 62), 512, 56, 8, rng.sample(range(512), 20)))
    runs.append(patched_case(rng, 56, 1 << 50, 100, 16, 3, [0, 3, 7, 9, 10]))
    runs.append(patched_case(rng, 64, 3, 64, 8, 8, [1, 2, 63]))
    # 35- to 40-bit, 48- and 56-bit entries with full lists
    for patch_width, gap_width in ((32, 3), (32, 8), (30, 6), (40, 8), (48, 8), (24, 2)):
        indices = spaced(rng, 31, (1 << gap_width) - 1, 512)
        runs.append(patched_case(rng, 5, 1000, 512, patch_width, gap_width, indices))
    # every base size and both signs
    for size in range(1, 9):
        magnitude = rng.getrandbits(8 * size - 1)
        for base in (magnitude, -magnitude):
            runs.append(patched_case(rng, 3, base, 20, 2, 2, [1, 4], base_bytes=size))
    # a patch on every value of a group
    runs.append(patched_case(rng, 7, 0, 48, 9, 5, list(range(16, 32))))
    return runs


@cocotb.test()
async def test_patched(dut):
    """Patched-base runs: document run, fillers, wide and 64-bit entries, chunk straddles."""
    rng = random.Random(SEED + 5)
    h = Harness(dut, rng)
    await h.reset()
    runs = patched_cases(rng)
    n = 0
    for style, beat_max in (("none", 64), ("zlib", 64), ("tiny", 7), ("zlib", 1)):
        signed = n % 2 == 1
        picked = runs if style != "tiny" else runs[:12]
        h.add(make_job(rng, n % 4, signed, picked, style=style, beat_max=beat_max))
        n += 1
    for _ in range(8):
        signed = rng.random() < 0.5
        mix = [rl.patched(rng, signed) for _ in range(rng.randint(1, 6))]
        mix += random_runs(rng, signed, rng.randint(0, 10))
        rng.shuffle(mix)
        h.add(make_job(rng, n % 4, signed, mix, style=rng.choice(["zlib", "tiny"]),
                       beat_max=rng.choice([3, 64])))
        n += 1
    await h.run(max_cycles=400000)
    dut._log.info("patched: %d commands in %d cycles", h.commands, h.cycle)


def bad_patched(width, count, patch_width, gap_width, entries):
    return rl.patched_bytes(width, 100, [i % (1 << width) for i in range(count)], patch_width,
                            gap_width, entries)


@cocotb.test()
async def test_patched_errors(dut):
    """Patched-base faults and truncations with their offsets, then a clean job in the slot."""
    rng = random.Random(SEED + 6)
    h = Harness(dut, rng)
    await h.reset()
    n = 0

    def add_error(runs, code, bad, cut=None):
        nonlocal n
        job = make_job(rng, n % 4, False, runs, cut=cut, style=rng.choice(["zlib", "tiny"]))
        start = job.starts[bad]
        job.error = (code, job.soff_of(start), start)
        job.expected = [e for e in job.expected if e[0] is not None and e[2] < start]
        h.add(job)
        n += 1
        signed = rng.random() < 0.5
        h.add(make_job(rng, n % 4, signed, [rl.patched(rng, signed)] + random_runs(rng, signed, 4)))
        n += 1

    steps16 = [1 << 32 | 5] * 20
    steps8 = [1 << 40 | 5] * 12
    cases = [
        (rl.HDR_PB_WIDTH, [0x80 | 0x3E, 0x10, 0x1F, 0x01] + [0] * 20),
        (rl.HDR_PB_WIDTH, [0x80 | 0x3E, 0x10, 0xFF, 0xE0] + [0] * 20),
        (rl.HDR_PB_INDEX, bad_patched(8, 20, 12, 8, [20 << 12 | 5])),
        (rl.HDR_PB_INDEX, bad_patched(8, 20, 12, 8, [1 << 12 | 5, 0 << 12 | 6])),
        (rl.HDR_PB_INDEX, bad_patched(8, 20, 12, 8, [0 << 12 | 5, 0 << 12 | 6])),
        (rl.HDR_PB_INDEX, bad_patched(8, 300, 12, 8, [255 << 12, 100 << 12 | 1])),
        (rl.HDR_PB_INDEX, bad_patched(8, 40, 32, 3, steps16[:16] + [0 << 32 | 5] + steps16[:3])),
        (rl.HDR_PB_INDEX, bad_patched(8, 40, 32, 3, steps16[:18] + [0 << 32 | 5] + steps16[:3])),
        (rl.HDR_PB_INDEX, bad_patched(8, 10, 40, 8, steps8[:9] + [1 << 40 | 1])),
        (rl.HDR_PB_INDEX, bad_patched(8, 512, 26, 7, [5000 << 26 | 3])),
        (rl.HDR_PB_INDEX, bad_patched(8, 512, 26, 7, [1279 << 26])),
        (rl.HDR_PB_FILLER, bad_patched(8, 20, 12, 8, [3 << 12 | 5, 255 << 12])),
        (rl.HDR_PB_FILLER, bad_patched(8, 20, 12, 8, [255 << 12, 255 << 12])),
        (rl.HDR_PB_FILLER, bad_patched(8, 512, 32, 8, [1 << 32 | 1] * 20 + [255 << 32])),
    ]
    for _ in range(2):
        lead = random_runs(rng, False, rng.randint(0, 4))
        for code, bad in cases:
            add_error(lead + [bad] + random_runs(rng, False, 2), code, len(lead))
        # truncated base, data and patch list, the list holding good entries only
        victim = patched_case(rng, 9, -(1 << 40), 200, 20, 8, [3, 90, 199])
        runs = lead + [victim]
        total = sum(len(r.data) for r in runs)
        start = total - len(victim.data)
        for cut in (start + 3, start + 6, start + 50, total - 2, total - 1):
            add_error(runs, rl.HDR_TRUNCATED, len(lead), cut=cut)
    await h.run(max_cycles=400000)
    dut._log.info("patched errors: %d commands in %d cycles", h.commands, h.cycle)


@cocotb.test()
async def test_patched_throughput(dut):
    """512-value patched-base runs at the writer's patch density, 40-bit entries."""
    rng = random.Random(SEED + 7)
    h = Harness(dut, rng, ready=1.0, valid=1.0, release_max=0)
    await h.reset()
    runs = 24
    job = make_job(rng, 0, False,
                   [patched_case(rng, 4, 1 << 20, 512, 28, 8, sorted(rng.sample(range(512), 26)))
                    for _ in range(runs)], style="none", full=True)
    h.add(job)
    job2 = make_job(rng, 1, True, [rl.patched(rng, True, count=512, width=24, patch_width=8,
                                              high=8)
                                   for _ in range(runs)], style="none", full=True)
    h.add(job2)
    await h.run()
    for name, j in (("40-bit entries", job), ("24-bit data", job2)):
        per_run = (j.accepts[-2] - j.accepts[1]) / (runs - 2)
        total = (j.end_cycle - j.start_cycle) / runs
        dut._log.info("patched %s: %.2f cycles per run, %.2f with job start and end",
                      name, per_run, total)
        assert per_run <= 35.0, f"patched {name}: {per_run:.2f} cycles per run"

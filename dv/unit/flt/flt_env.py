from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from orcmodel import Descriptor, Encoder, Mode, Op, Status, run_job
from orcmodel.rlev2 import MASK64

LANES = 16
SLOTS = 4
BEAT = 64
PAGE = 4096
RUN_MAX = 512
ROWS_PER_BEAT = 8 * BEAT
READ_BEATS_MAX = 16

STREAM_ADDR = 0x40_0000_0000
OUT_ADDR = 0x10_0000_0000
BMO_ADDR = 0x20_0000_0000
RECORD_ADDR = 0x30_0000_0000
BMI_ADDR = 0x00_1234_0000

# config buses and their field widths
FIELDS = (("job_width", 2), ("job_signed", 1), ("job_count", 32), ("job_mode", 3), ("job_op_a", 3),
          ("job_op_b", 3), ("job_bound_a", 64), ("job_bound_b", 64), ("job_bmi_addr", 34),
          ("job_bmo_en", 1))


def value_range(width, signed):
    bits = 8 << width
    if signed:
        return -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return 0, (1 << bits) - 1


def split_rows(rng, count, style):
    sizes = []
    left = count
    while left:
        if style == "full":
            size = LANES
        elif style == "ones":
            size = 1
        elif style == "runs":
            # short repeats and odd direct runs, as hw_dec delivers them
            size = rng.choice([rng.randint(3, 10), rng.randint(1, 16), LANES, LANES])
        else:
            size = rng.randint(1, LANES)
        size = min(size, left)
        sizes.append(size)
        left -= size
    return sizes


@dataclass
class Job:
    desc: Descriptor
    words: list
    sizes: list
    expected: object
    bitmap_memory: bytes
    name: str = ""
    kill_tokens: int = None
    kill_beats: int = None
    kill_bitmap_beats: int = None
    kill_reads: int = None
    kill_cycles: int = None
    read_gate: dict = None
    slot: int = None
    start_cycle: int = None
    fed: int = 0
    rows_fed: int = 0
    fed_eoj: bool = False
    beats: int = 0
    bitmap_beats: int = 0
    out: bytearray = field(default_factory=bytearray)
    bits: bytearray = field(default_factory=bytearray)
    ob_partial: bool = False
    bb_partial: bool = False
    ob_done: bool = False
    bb_done: bool = False
    killed: bool = False
    done: bool = False
    reads: int = 0
    read_beats: int = 0

    @property
    def bmo(self):
        return self.desc.bmo_written

    @property
    def window_beats(self):
        return (self.desc.bitmap_len + BEAT - 1) // BEAT if self.desc.bmi_read else 0

    def __str__(self):
        d = self.desc
        text = (f"{self.name} slot {self.slot} count {d.count} width {8 << d.width} "
                f"{'signed' if d.signed else 'unsigned'} mode {Mode(d.mode).name}")
        if d.mode in (Mode.PRED, Mode.PRED_BITMAP):
            text += f" {Op(d.op_a).name} {d.bound_a:#x} {Op(d.op_b).name} {d.bound_b:#x}"
        return text + (" bmo" if self.bmo else "")


def make_job(rng, values, *, width, signed=False, mode=Mode.NONE, op_a=Op.LT, op_b=Op.LT, bound_a=0,
             bound_b=0, bmo=False, bitmap=None, split="random", bmi_addr=BMI_ADDR, name="", **kill):
    """Build a job and its expected result from the reference model.

    values are integers in the job's own range, bitmap is the bitmap-in window.
    """
    count = len(values)
    encoder = Encoder(signed)
    for first in range(0, count, RUN_MAX):
        encoder.direct(values[first:first + RUN_MAX])
    stream = bytes(encoder.data)
    desc = Descriptor(stream_addr=STREAM_ADDR, width=width, signed=signed, bmo_enable=bmo, mode=mode,
                      op_a=op_a, op_b=op_b, stream_len=len(stream), count=count,
                      out_cap=count << width, out_addr=OUT_ADDR, bmi_addr=bmi_addr, bmo_addr=BMO_ADDR,
                      record_addr=RECORD_ADDR, bound_a=bound_a & MASK64, bound_b=bound_b & MASK64)

    # bitmap-in window, with junk past its last row up to the end of its last beat
    window = b""
    if desc.bmi_read:
        window = bytes(bitmap) if bitmap is not None else rng.randbytes(desc.bitmap_len)
        assert len(window) == desc.bitmap_len
        spare = -len(window) % BEAT
        window += rng.randbytes(spare)
        if count % 8:
            last = desc.bitmap_len - 1
            junk = rng.getrandbits(8) & (0xFF << (count % 8)) & 0xFF
            window = window[:last] + bytes((window[last] | junk,)) + window[last + 1:]

    memory = {STREAM_ADDR: stream, bmi_addr: window}

    def read_mem(address, length):
        for base, data in memory.items():
            if base <= address and address + length <= base + len(data):
                return data[address - base:address - base + length]
        raise AssertionError(f"model read outside the job's windows: {address:#x} + {length}")

    expected = run_job(desc, read_mem, inf_enable=False, flt_enable=True, filter_built=True)
    assert expected.status == Status.DONE, f"{name}: model outcome {expected.record}"
    words = [value & MASK64 for value in values]
    sizes = split_rows(rng, count, split) if isinstance(split, str) else list(split)
    assert sum(sizes) == count
    return Job(desc, words, sizes, expected, window, name=name, **kill)


def random_values(rng, count, width, signed, spread=None):
    low, high = value_range(width, signed)
    if spread is not None:
        low, high = max(low, spread[0]), min(high, spread[1])
    picks = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.1:
            picks.append(rng.choice((low, high, low + 1, high - 1, 0 if low <= 0 <= high else low)))
        else:
            picks.append(rng.randint(low, high))
    return picks


class Harness:
    def __init__(self, dut, rng, valid=0.85, ob_ready=0.85, bb_ready=0.85, req_ready=0.7, latency=(3, 40),
                 beat_gap=0.2, kill_hold=3, slots=range(SLOTS), stall=None):
        self.dut = dut
        self.rng = rng
        self.valid = valid
        self.ob_ready = ob_ready
        self.bb_ready = bb_ready
        self.req_ready = req_ready
        self.latency = latency
        self.beat_gap = beat_gap
        self.kill_hold = kill_hold
        self.slots = list(slots)
        # stall is (chance per cycle, longest stall) of a window where every ready of the bench is low
        self.stall = stall
        self.stall_left = 0
        self.cycle = 0
        self.jobs = []
        self.waiting = []
        self.slot_job = [None] * SLOTS
        self.slot_turn = 0
        self.config = [dict((name, 0) for name, _ in FIELDS) for _ in range(SLOTS)]
        self.config_dirty = True
        self.kill = 0
        self.release = {}
        self.token = None
        self.withdraw = None
        self.feed_index = 0
        self.order = {"ob": 0, "bb": 0}
        self.bursts = []
        self.beat = None
        self.driven = {}
        self.ob_taken = 0
        self.bb_taken = 0
        self.dropped = 0
        self.rd_ready_now = 0
        self.ob_ready_now = 0
        self.bb_ready_now = 0

    # signals are written only when they change, which keeps the wide buses cheap
    def put(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("dv_valid", "dv_data", "dv_count", "dv_row", "dv_slot", "dv_eoj", "job_kill",
                     "rd_req_ready", "rd_data_valid", "rd_data", "rd_data_last", "ob_ready", "bb_ready"):
            self.put(name, 0)
        self.scramble_all()
        self.write_config()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def add(self, job):
        self.jobs.append(job)
        self.waiting.append(job)

    # job configuration per slot
    def scramble(self, slot):
        for name, bits in FIELDS:
            self.config[slot][name] = self.rng.getrandbits(bits)
        self.config_dirty = True

    def scramble_all(self):
        for slot in range(SLOTS):
            self.scramble(slot)

    def load(self, slot, job):
        d = job.desc
        self.config[slot].update(job_width=d.width, job_signed=int(d.signed), job_count=d.count, job_mode=d.mode,
                                 job_op_a=d.op_a, job_op_b=d.op_b, job_bound_a=d.bound_a, job_bound_b=d.bound_b,
                                 job_bmi_addr=d.bmi_addr >> 6, job_bmo_en=int(d.bmo_written))
        self.config_dirty = True

    def write_config(self):
        if not self.config_dirty:
            return
        for name, bits in FIELDS:
            bus = 0
            for slot in range(SLOTS):
                bus |= self.config[slot][name] << (bits * slot)
            self.put(name, bus)
        self.config_dirty = False

    def start_jobs(self):
        if not self.waiting:
            return
        slot = self.slots[self.slot_turn % len(self.slots)]
        if self.slot_job[slot] is not None or self.kill >> slot & 1:
            return
        job = self.waiting.pop(0)
        job.slot = slot
        job.start_cycle = self.cycle
        self.slot_job[slot] = job
        self.slot_turn += 1
        self.load(slot, job)

    def kill_job(self, job):
        if job.killed or job.done:
            return
        job.killed = True
        self.kill |= 1 << job.slot
        self.bursts = [burst for burst in self.bursts if burst["job"] is not job]
        if self.token is not None and self.token[0] is job:
            self.withdraw = self.rng.randint(0, 2)

    def feeder(self):
        while self.feed_index < len(self.jobs):
            job = self.jobs[self.feed_index]
            if job.start_cycle is None:
                return None
            if not job.killed and not job.fed_eoj:
                return job if job.start_cycle < self.cycle else None
            self.feed_index += 1
        return None

    def next_token(self):
        job = self.feeder()
        if job is None:
            return None
        rng = self.rng
        if job.fed < len(job.sizes):
            size = job.sizes[job.fed]
            row = job.rows_fed
            data = 0
            for lane in range(size):
                data |= job.words[row + lane] << (64 * lane)
            data |= rng.getrandbits(64 * (LANES - size)) << (64 * size)
            return (job, row, size, False, data)
        return (job, job.desc.count, 0, True, rng.getrandbits(64 * LANES))

    def check_kills(self):
        for job in self.slot_job:
            if job is None or job.killed:
                continue
            if ((job.kill_tokens is not None and job.fed >= job.kill_tokens)
                    or (job.kill_beats is not None and job.beats >= job.kill_beats)
                    or (job.kill_bitmap_beats is not None and job.bitmap_beats >= job.kill_bitmap_beats)
                    or (job.kill_reads is not None and job.reads >= job.kill_reads)
                    or (job.kill_cycles is not None and self.cycle - job.start_cycle >= job.kill_cycles)):
                self.kill_job(job)

    def drive(self):
        rng = self.rng
        self.check_kills()

        # kill release, the slot's job is then gone
        for slot, wait in list(self.release.items()):
            if wait:
                self.release[slot] = wait - 1
                continue
            del self.release[slot]
            self.kill &= ~(1 << slot)
            job = self.slot_job[slot]
            job.done = True
            self.slot_job[slot] = None
            self.scramble(slot)
            if self.token is not None and self.token[0] is job:
                self.token = None
                self.withdraw = None
        self.start_jobs()
        self.write_config()
        self.put("job_kill", self.kill)

        # a killed job's token may stay on offer for a cycle or two, as in hw_dec's output slice
        if self.withdraw is not None:
            if self.withdraw == 0:
                self.token = None
                self.withdraw = None
            else:
                self.withdraw -= 1
        if self.token is None and rng.random() < self.valid:
            self.token = self.next_token()
        if self.token is not None:
            _, row, size, eoj, data = self.token
            self.put("dv_valid", 1)
            self.put("dv_data", data)
            self.put("dv_count", size)
            self.put("dv_row", row)
            self.put("dv_slot", self.token[0].slot)
            self.put("dv_eoj", int(eoj))
        else:
            self.put("dv_valid", 0)

        # readies, all low through a stall window
        if self.stall_left:
            self.stall_left -= 1
        elif self.stall and rng.random() < self.stall[0]:
            self.stall_left = rng.randint(1, self.stall[1])
        stalled = self.stall_left > 0
        self.ob_ready_now = int(not stalled and rng.random() < self.ob_ready)
        self.bb_ready_now = int(not stalled and rng.random() < self.bb_ready)
        self.rd_ready_now = int(not stalled and rng.random() < self.req_ready)
        self.put("ob_ready", self.ob_ready_now)
        self.put("bb_ready", self.bb_ready_now)
        self.put("rd_req_ready", self.rd_ready_now)

        # read data, in request order, never for a killed slot
        self.beat = None
        if self.bursts and self.bursts[0]["due"] <= self.cycle and rng.random() >= self.beat_gap and self.gate_open():
            burst = self.bursts[0]
            job = burst["job"]
            offset = burst["addr"] - job.desc.bmi_addr
            self.beat = burst
            self.put("rd_data_valid", 1)
            self.put("rd_data", int.from_bytes(job.bitmap_memory[offset:offset + BEAT], "little"))
            self.put("rd_data_last", int(burst["beats"] == 1))
        else:
            self.put("rd_data_valid", 0)
            self.put("rd_data_last", 0)
            if rng.random() < 0.2:
                self.put("rd_data", rng.getrandbits(8 * BEAT))

    def gate_open(self):
        # a gated beat waits until the job has fed the rows its gate names
        burst = self.bursts[0]
        job = burst["job"]
        if not job.read_gate:
            return True
        beat = (burst["addr"] - job.desc.bmi_addr) // BEAT
        return job.rows_fed >= job.read_gate.get(beat, 0)

    def sample(self):
        dut = self.dut
        rng = self.rng

        # values
        if self.token is not None and int(dut.dv_ready.value):
            job, row, size, eoj, _ = self.token
            if not self.kill >> job.slot & 1:
                assert not job.killed
                job.fed += 1
                if eoj:
                    job.fed_eoj = True
                else:
                    job.rows_fed = row + size
            self.token = None
            self.withdraw = None

        # bitmap-in requests
        if self.rd_ready_now and int(dut.rd_req_valid.value):
            self.request(int(dut.rd_req_slot.value), int(dut.rd_req_addr.value), int(dut.rd_req_beats.value))
        if self.beat is not None:
            assert int(dut.rd_data_ready.value), "rd_data_ready low"
            burst = self.beat
            burst["addr"] += BEAT
            burst["beats"] -= 1
            if not burst["beats"]:
                self.bursts.pop(0)
            self.beat = None

        # output and bitmap beats
        if self.ob_ready_now and int(dut.ob_valid.value):
            self.output_beat()
        if self.bb_ready_now and int(dut.bb_valid.value):
            self.bitmap_beat()

        # busy: kill release and the end of a finished job
        busy = int(dut.flt_busy.value)
        for slot in range(SLOTS):
            job = self.slot_job[slot]
            if job is None or busy >> slot & 1:
                continue
            if self.kill >> slot & 1:
                if slot not in self.release:
                    self.release[slot] = rng.randint(0, self.kill_hold)
            elif job.ob_done and (job.bb_done or not job.bmo):
                job.done = True
                self.slot_job[slot] = None
                self.scramble(slot)

    def request(self, slot, addr, beats):
        if self.kill >> slot & 1:
            return
        job = self.slot_job[slot]
        assert job is not None and job.desc.bmi_read, f"bitmap-in request for slot {slot} with no bitmap job"
        base = job.desc.bmi_addr
        assert addr == base + BEAT * job.read_beats, (
            f"{job}: read at {addr:#x}, expected {base + BEAT * job.read_beats:#x}")
        assert 1 <= beats <= READ_BEATS_MAX, f"{job}: read of {beats} beats"
        assert addr // PAGE == (addr + BEAT * beats - 1) // PAGE, f"{job}: read {addr:#x} x {beats} crosses a page"
        assert job.read_beats + beats <= job.window_beats, (
            f"{job}: read of {beats} beats at beat {job.read_beats} passes the {job.window_beats}-beat window")
        job.read_beats += beats
        job.reads += 1
        low, high = self.latency
        due = max([self.cycle + self.rng.randint(low, high)] + [b["due"] for b in self.bursts])
        self.bursts.append({"job": job, "addr": addr, "beats": beats, "due": due})

    def owner(self, slot, what):
        job = self.slot_job[slot]
        assert job is not None, f"{what} for slot {slot} with no job"
        assert not job.killed
        return job

    def in_order(self, job, port, finished):
        # beats leave in job order, so every job ahead has ended or was killed
        index = self.order[port]
        while self.jobs[index] is not job:
            other = self.jobs[index]
            assert other.killed or finished(other), f"{job}: {port} beat ahead of the end of {other}"
            index += 1
        self.order[port] = index

    def output_beat(self):
        dut = self.dut
        slot = int(dut.ob_slot.value)
        if self.kill >> slot & 1:
            self.dropped += 1
            return
        job = self.owner(slot, "output beat")
        self.in_order(job, "ob", lambda other: other.ob_done)
        assert not job.ob_done, f"{job}: output beat after the end of job"
        size = int(dut.ob_bytes.value)
        want = job.expected.output
        if int(dut.ob_eoj.value):
            assert size == 0, f"{job}: end of job with {size} bytes"
            assert bytes(job.out) == want, f"{job}: {len(job.out)} output bytes, expected {len(want)}"
            got = (int(dut.ob_values.value), int(dut.ob_rows.value))
            record = job.expected.record
            assert got == (record.values, record.rows), (
                f"{job}: end of job values, rows {got}, expected {(record.values, record.rows)}")
            job.ob_done = True
        else:
            assert 1 <= size <= BEAT, f"{job}: beat of {size} bytes"
            assert not job.ob_partial, f"{job}: beat after a partial beat"
            job.ob_partial = size < BEAT
            data = int(dut.ob_data.value).to_bytes(BEAT, "little")[:size]
            start = len(job.out)
            if data != want[start:start + size]:
                index = next((i for i, (got, exp) in enumerate(zip(data, want[start:])) if got != exp), 0)
                first = start + index
                raise AssertionError(f"{job}: output byte {first} of {len(want)}: got {data[index:index + 8].hex()} "
                                     f"expected {want[first:first + 8].hex()}")
            job.out += data
            job.beats += 1
        self.ob_taken += 1

    def bitmap_beat(self):
        dut = self.dut
        slot = int(dut.bb_slot.value)
        if self.kill >> slot & 1:
            self.dropped += 1
            return
        job = self.owner(slot, "bitmap beat")
        assert job.bmo, f"{job}: bitmap beat from a job that writes no bitmap"
        assert not job.bb_done, f"{job}: bitmap beat after the end of job"
        self.in_order(job, "bb", lambda other: other.bb_done or not other.bmo)
        size = int(dut.bb_bytes.value)
        want = job.expected.bitmap
        if int(dut.bb_eoj.value):
            assert size == 0, f"{job}: bitmap end of job with {size} bytes"
            assert bytes(job.bits) == want, f"{job}: {len(job.bits)} bitmap bytes, expected {len(want)}"
            job.bb_done = True
        else:
            assert 1 <= size <= BEAT, f"{job}: bitmap beat of {size} bytes"
            assert not job.bb_partial, f"{job}: bitmap beat after a partial beat"
            job.bb_partial = size < BEAT
            data = int(dut.bb_data.value).to_bytes(BEAT, "little")[:size]
            start = len(job.bits)
            assert data == want[start:start + size], (
                f"{job}: bitmap bytes {start} to {start + size}: got {data.hex()} expected "
                f"{want[start:start + size].hex()}")
            job.bits += data
            job.bitmap_beats += 1
        self.bb_taken += 1

    async def run(self, max_cycles=400000):
        dut = self.dut
        while True:
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1
            await FallingEdge(dut.clk)
            if all(job.done for job in self.jobs) and self.token is None:
                break
            assert self.cycle < max_cycles, (
                f"time-out, open jobs: {'; '.join(str(job) for job in self.jobs if not job.done)}")

        # idle, nothing left anywhere
        self.put("dv_valid", 0)
        self.put("ob_ready", 1)
        self.put("bb_ready", 1)
        self.put("rd_req_ready", 1)
        self.put("rd_data_valid", 0)
        for _ in range(8):
            await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.flt_busy.value) == 0, f"busy {int(dut.flt_busy.value):#x} after the last job"
        for name in ("ob_valid", "bb_valid", "rd_req_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} after the last job"
        for job in self.jobs:
            if not job.killed:
                assert job.ob_done and (job.bb_done or not job.bmo), f"{job}: not finished"
                assert job.read_beats == job.window_beats, (
                    f"{job}: read {job.read_beats} bitmap-in beats of {job.window_beats}")
        await FallingEdge(dut.clk)
        return self.cycle

import random
from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from orcmodel import chunks

SLOTS = 4
ENGINES = 8
BEAT_BYTES = 64
LINE_BYTES = 128
PAGE_BYTES = 4096
ADDR_W = 40
LIMIT_MAX = 0x7F_FFFF
RD_SKID = 6
STREAM_LANDING = 12
# cycles from delivery select to the output register
SELECT_DELAY = 3
STALL_LIMIT = 20000

BYPASS = "bypass"
ENGINE = "engine"
EOJ = "eoj"


class Pins:
    # a DUT input is written only when its value changes
    def __init__(self, dut):
        self.dut = dut
        self.values = {}

    def __getitem__(self, name):
        return self.values.get(name, 0)

    def __setitem__(self, name, value):
        if self.values.get(name) != value:
            getattr(self.dut, name).value = value
            self.values[name] = value


class Entry:
    def __init__(self, kind, hdr_off, body=b"", length=0):
        self.kind = kind
        self.hdr_off = hdr_off
        self.body = body
        self.length = length

    def describe(self):
        if self.kind == EOJ:
            return f"end of job at {self.hdr_off}"
        size = len(self.body) if self.kind == BYPASS else self.length
        return f"{self.kind} chunk at {self.hdr_off}, {size} bytes"


class Job:
    def __init__(self, name, slot, stream, zlib=True, limit=LIMIT_MAX, offset=0):
        assert 1 <= limit <= LIMIT_MAX
        self.name = name
        self.slot = slot
        self.stream = bytes(stream)
        self.zlib = zlib
        self.limit = limit
        self.offset = offset
        self.entries, self.fault = self.expect()
        self.address = self.base = None
        self.image = b""

        # set by the test
        self.gap = 0
        self.kill_after = None
        self.abort_queued = False

        # what the unit did with the job
        self.started = self.kill_at = self.error = None
        self.killed = self.released = self.finished = self.eoj_seen = False
        self.accepted = self.discarded = self.tickets = 0
        self.tickets_due = deque()
        self.bodies = []

    def expect(self):
        # expected entries and framing error from the reference model
        if not self.zlib:
            entries = [Entry(BYPASS, 0, self.stream)] if self.stream else []
            return entries + [Entry(EOJ, len(self.stream))], None
        walk = chunks.walk(self.stream, self.limit)
        entries = []
        for chunk in walk.chunks:
            if chunk.stored:
                if chunk.length:
                    entries.append(Entry(BYPASS, chunk.header_offset, chunk.data))
            else:
                entries.append(Entry(ENGINE, chunk.header_offset, length=chunk.length))
        if walk.fault is None:
            entries.append(Entry(EOJ, len(self.stream)))
            return entries, None
        return entries, (int(walk.fault.code), walk.fault.offset)

    def place(self, address, rng):
        # bytes around the stream in its first and last beat are noise that the walker must skip
        self.address = address
        self.base = address - address % BEAT_BYTES
        end = address + len(self.stream)
        end += -end % BEAT_BYTES
        size = max(end - self.base, BEAT_BYTES)
        head = address - self.base
        self.image = rng.randbytes(head) + self.stream + rng.randbytes(size - head - len(self.stream))

    def beat(self, address):
        offset = address - self.base
        return int.from_bytes(self.image[offset:offset + BEAT_BYTES], "little")

    @property
    def chunk_count(self):
        return sum(1 for entry in self.entries if entry.kind != EOJ)

    def owes(self):
        return (not self.eoj_seen or any(not body.closed for body in self.bodies)
                or bool(self.tickets_due))


class Body:
    def __init__(self, job, entry):
        self.job = job
        self.entry = entry
        self.data = bytearray()
        self.lines = 0
        self.closed = False


@dataclass
class Gate:
    # ready with a given rate, broken by stalls of a given length that start with a given chance
    rng: random.Random
    rate: float = 1.0
    stall_chance: float = 0.0
    stall: tuple = (0, 0)
    hold: int = 0
    longest: int = 0

    def step(self, force=False):
        if self.hold:
            self.hold -= 1
            if not force:
                return 0
        if force:
            self.hold = 0
            return 1
        if self.stall_chance and self.rng.random() < self.stall_chance:
            self.hold = self.rng.randint(*self.stall)
            self.longest = max(self.longest, self.hold)
            return 0
        return int(self.rate >= 1.0 or self.rng.random() < self.rate)


@dataclass
class Beat:
    job: Job
    address: int
    last: bool
    due: int
    dead: bool = False

    @property
    def slot(self):
        return self.job.slot


class Streamer:
    # the stream client's side of hw_job's read streamer: register slice, landing slots,
    # delivery select under rd_data_room and a shared in-order output queue
    def __init__(self, env, latency=60, jitter=0, grant_rate=1.0, foreign_rate=0.0, blocked_rate=0.0,
                 landing=STREAM_LANDING):
        self.env = env
        self.landing_slots = landing
        self.rng = env.rng
        self.latency = latency
        self.jitter = jitter
        self.grant_rate = grant_rate
        self.foreign_rate = foreign_rate
        self.blocked_rate = blocked_rate
        self.slice = deque()
        self.landed = deque()
        self.landing = 0
        self.pipe = deque()
        self.out = None
        self.last_due = 0
        self.offer = 0
        self.cover = dict(landing=0, foreign=0, dropped=0, bursts=0)

    def busy(self, slot):
        if any(job.slot == slot for job, _, _ in self.slice):
            return True
        if any(beat.slot == slot for beat in self.landed):
            return True
        if any(entry[1] is not None and entry[1].slot == slot for entry in self.pipe):
            return True
        return self.out is not None and self.out[1] is not None and self.out[1].slot == slot

    def drop_killed(self, kill):
        # the streamer sees a kill a cycle ahead, so no beat of a killed slot is presented
        if not kill:
            return
        for beat in self.landed:
            if (kill >> beat.slot) & 1:
                beat.dead = True
        kept = deque(entry for entry in self.pipe if entry[1] is None or not (kill >> entry[1].slot) & 1)
        self.cover["dropped"] += len(self.pipe) - len(kept)
        self.pipe = kept
        if self.out is not None and self.out[1] is not None and (kill >> self.out[1].slot) & 1:
            self.out = None
            self.cover["dropped"] += 1

    def drive(self, cycle, kill):
        env = self.env
        self.offer = int(len(self.slice) < 2)
        env.pins["rd_req_ready"] = self.offer

        # grant from the slice
        if self.slice and self.landing < self.landing_slots and self.rng.random() < self.grant_rate:
            job, address, beats = self.slice.popleft()
            if not (kill >> job.slot) & 1:
                due = max(cycle + self.latency + self.rng.randint(0, self.jitter), self.last_due + 1)
                for index in range(beats):
                    self.landed.append(Beat(job, address + index * BEAT_BYTES, index == beats - 1, due + index))
                self.last_due = due + beats - 1
                self.landing += 1
                self.cover["bursts"] += 1
                self.cover["landing"] = max(self.cover["landing"], self.landing)

        self.drop_killed(kill)
        while self.landed and self.landed[0].dead and self.landed[0].due <= cycle:
            self.release(self.landed.popleft())

        if self.out is None and self.pipe and self.pipe[0][0] <= cycle:
            self.out = self.pipe.popleft()
        if self.out is None:
            env.pins["rd_data_valid"] = 0
            return
        _, beat, data, last = self.out
        env.pins["rd_data_valid"] = int(beat is not None)
        env.pins["rd_data"] = data
        env.pins["rd_data_last"] = last

    def release(self, beat):
        if beat.last:
            self.landing -= 1

    def request(self, address, beats, slot):
        # hw_chk_sva asserts the burst shape, and the reads must stay within the job's own beats
        job = self.env.slot_job[slot]
        where = f"stream read {address:#012x} x{beats} slot {slot}"
        if job is None or job.started is None or job.released:
            self.env.fail(f"{where} with no job in the slot")
        if not job.base <= address < address + beats * BEAT_BYTES <= job.base + len(job.image):
            self.env.fail(f"{where}: outside the stream of {job.name} ({job.address:#012x} + {len(job.stream)})")
        self.slice.append((job, address, beats))

    def sample(self, cycle, room, ready):
        dut = self.env.dut
        if self.offer and int(dut.rd_req_valid.value):
            self.request(int(dut.rd_req_addr.value), int(dut.rd_req_beats.value), int(dut.rd_req_slot.value))
            self.env.progress = cycle

        # the output register counts against the credit also in the cycle it is taken
        flight = len(self.pipe) + (self.out is not None)
        if self.out is not None:
            if self.out[1] is None:
                self.out = None
            elif ready:
                self.env.progress = cycle
                self.out = None
            else:
                self.env.fail(f"stream beat {self.out[1].address:#012x} not taken after its select under rd_data_room")

        # delivery select, at most HW_RD_SKID beats between select and the client
        if self.rng.random() < self.blocked_rate or flight > RD_SKID - 2:
            return
        head = self.landed[0] if self.landed else None
        stream = head is not None and head.due <= cycle and not head.dead and room and ready
        foreign = self.rng.random() < self.foreign_rate
        if stream and not (foreign and self.rng.random() < 0.5):
            for _ in range(2):
                if not self.landed or self.landed[0].due > cycle or self.landed[0].dead:
                    break
                beat = self.landed.popleft()
                self.pipe.append((cycle + SELECT_DELAY, beat, beat.job.beat(beat.address), int(beat.last)))
                self.release(beat)
                if beat.last:
                    break
        elif foreign:
            for _ in range(self.rng.randint(1, 2)):
                self.pipe.append((cycle + SELECT_DELAY, None, self.rng.getrandbits(512), self.rng.getrandbits(1)))
                self.cover["foreign"] += 1


class ChkEnv:
    def __init__(self, dut, seed, latency=60, jitter=0, grant_rate=1.0, foreign_rate=0.0, blocked_rate=0.0,
                 landing=STREAM_LANDING, oq=None, bp=None, tk=None, engine_time=(4, 40), kill_delay=(1, 8)):
        self.dut = dut
        self.pins = Pins(dut)
        self.rng = random.Random(seed)
        self.streamer = Streamer(self, latency, jitter, grant_rate, foreign_rate, blocked_rate, landing)
        self.oq_gate = Gate(self.rng, **(oq or {}))
        self.bp_gate = Gate(self.rng, **(bp or {}))
        self.tk_gate = Gate(self.rng, **(tk or {}))
        self.engine_time = engine_time
        self.kill_delay = kill_delay
        self.cycle = 0
        self.progress = 0
        self.jobs = []
        self.queue = deque()
        self.slot_job = [None] * SLOTS
        self.offer = None
        self.gap_left = None
        self.kill = 0
        self.release = 0
        self.engine_job = [None] * ENGINES
        self.engine_until = [0] * ENGINES
        self.idle = (1 << ENGINES) - 1
        self.bodies = deque()
        self.next_region = self.rng.randrange(1, 1 << 12)
        self.cover = dict(kills=0, errors=0, discarded=0, closing_lines=0, tickets=0, lines=0, headers=0,
                          straddles=0, engines_full=0, ticket_wait=0)
        self.header_offsets = set()

    # setup

    def add(self, job):
        # every stream gets its own region, half of them above 4 GiB
        regions = (len(job.stream) + 17 * PAGE_BYTES) // (1 << 20) + 1
        base = self.next_region << 20
        self.next_region += regions + self.rng.randrange(0, 8)
        if self.rng.random() < 0.5:
            base |= self.rng.randrange(1, 256) << 32
        start = self.rng.randrange(0, 16 * PAGE_BYTES // BEAT_BYTES) * BEAT_BYTES
        job.place(base + start + job.offset, self.rng)
        self.jobs.append(job)
        self.queue.append(job)
        for entry in job.entries:
            if entry.kind != EOJ:
                self.cover["headers"] += 1
                position = (job.address + entry.hdr_off) % BEAT_BYTES
                self.header_offsets.add(position)
                self.cover["straddles"] += position > BEAT_BYTES - 3
        return job

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("js_valid", "js_slot", "job_stream_addr", "job_stream_len", "job_zlib", "job_chunk_limit",
                     "job_kill", "rd_req_ready", "rd_data_valid", "rd_data", "rd_data_last", "oq_ready",
                     "bp_ready", "tk_ready"):
            getattr(dut, name).value = 0
        dut.inf_idle.value = (1 << ENGINES) - 1
        self.pins = Pins(dut)
        Clock(dut.clk, 10, unit="ns").start()
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    def set_field(self, name, slot, width, value):
        mask = ((1 << width) - 1) << (slot * width)
        self.pins[name] = (self.pins[name] & ~mask) | (value << (slot * width))

    # job table

    def offer_step(self):
        if self.offer is None:
            while self.queue and self.queue[0].abort_queued:
                job = self.queue.popleft()
                job.finished = True
            if self.queue:
                job = self.queue[0]
                if self.slot_job[job.slot] is None:
                    if self.gap_left is None:
                        self.gap_left = job.gap
                    if self.gap_left > 0:
                        self.gap_left -= 1
                    else:
                        self.queue.popleft()
                        self.gap_left = None
                        self.offer = job
                        self.slot_job[job.slot] = job
                        self.set_field("job_stream_addr", job.slot, ADDR_W, job.address)
                        self.set_field("job_stream_len", job.slot, 32, len(job.stream))
                        self.set_field("job_zlib", job.slot, 1, int(job.zlib))
                        self.set_field("job_chunk_limit", job.slot, 23, job.limit)
        self.pins["js_valid"] = int(self.offer is not None)
        if self.offer is not None:
            self.pins["js_slot"] = self.offer.slot

    def kill_step(self):
        for slot in range(SLOTS):
            if (self.release >> slot) & 1:
                job = self.slot_job[slot]
                job.released = True
                job.finished = True
                self.slot_job[slot] = None
                self.kill &= ~(1 << slot)
        self.release = 0
        for job in self.slot_job:
            if job is None or job.killed or job.started is None:
                continue
            if job.kill_after is not None and job.kill_at is None and not job.finished:
                job.kill_at = job.started + job.kill_after
            if job.kill_at is not None and self.cycle >= job.kill_at:
                job.killed = True
                self.kill |= 1 << job.slot
                self.cover["kills"] += 1
                for engine in range(ENGINES):
                    if self.engine_job[engine] is job:
                        self.engine_until[engine] = min(self.engine_until[engine], self.cycle + 3)
        self.pins["job_kill"] = self.kill

    # inflate engines

    def engine_step(self):
        for engine in range(ENGINES):
            if self.engine_job[engine] is not None and self.cycle >= self.engine_until[engine]:
                self.engine_job[engine] = None
                self.idle |= 1 << engine
        self.pins["inf_idle"] = self.idle
        if self.idle == 0:
            self.cover["engines_full"] += 1
        self.pins["tk_ready"] = self.tk_gate.step(force=bool(self.kill))

    def ticket_taken(self):
        dut = self.dut
        engine = int(dut.tk_engine.value)
        slot = int(dut.tk_slot.value)
        if not (self.idle >> engine) & 1:
            self.fail(f"ticket for engine {engine}, which is not idle")
        if not self.pins["tk_ready"]:
            self.cover["ticket_wait"] += 1
            return
        self.progress = self.cycle
        self.cover["tickets"] += 1
        job = self.slot_job[slot]
        where = f"ticket for engine {engine} slot {slot}"
        if job is None or job.started is None:
            self.fail(f"{where} with no job in the slot")
        if not job.tickets_due:
            self.fail(f"{where} of {job.name} with no accepted compressed entry ahead of it")
        ticket = (engine, int(dut.tk_addr.value), int(dut.tk_len.value), int(dut.tk_limit.value),
                  int(dut.tk_hdr_off.value))
        want_engine, entry = job.tickets_due.popleft()
        want = (want_engine, job.address + entry.hdr_off + chunks.HEADER_BYTES, entry.length, job.limit, entry.hdr_off)
        if ticket != want:
            self.fail(f"{where} of {job.name}: engine {ticket[0]} addr {ticket[1]:#012x} len {ticket[2]} "
                      f"limit {ticket[3]} hdr {ticket[4]}, expected engine {want[0]} addr {want[1]:#012x} "
                      f"len {want[2]} limit {want[3]} hdr {want[4]}")
        job.tickets += 1
        self.idle &= ~(1 << engine)
        self.engine_job[engine] = job
        low, high = (2, 4) if job.killed else self.engine_time
        self.engine_until[engine] = self.cycle + 1 + self.rng.randint(low, high)

    # staging

    def staging_step(self):
        self.pins["oq_ready"] = self.oq_gate.step()
        self.pins["bp_ready"] = self.bp_gate.step(force=bool(self.kill))

    def entry_taken(self):
        dut = self.dut
        slot = int(dut.oq_slot.value)
        producer = int(dut.oq_producer.value)
        eoj = int(dut.oq_eoj.value)
        hdr_off = int(dut.oq_hdr_off.value)
        killed = (self.kill >> slot) & 1
        if not killed and not self.pins["oq_ready"]:
            return
        self.progress = self.cycle
        job = self.slot_job[slot]
        where = f"order-queue entry slot {slot} producer {producer} eoj {eoj} hdr {hdr_off}"
        if job is None or job.started is None:
            self.fail(f"{where} with no job in the slot")
        index = job.accepted + job.discarded
        if index >= len(job.entries):
            self.fail(f"{where}: {job.name} expects {len(job.entries)} entries")
        entry = job.entries[index]
        kind = EOJ if eoj else (BYPASS if producer == 0 else ENGINE)
        if kind != entry.kind or hdr_off != entry.hdr_off or producer > ENGINES:
            self.fail(f"{where}: {job.name} entry {index} should be the {entry.describe()}")
        if killed:
            # staging discards an entry pushed while its slot is killed, and no line may follow it
            job.discarded += 1
            self.cover["discarded"] += 1
            return
        job.accepted += 1
        if kind == EOJ:
            job.eoj_seen = True
        elif kind == BYPASS:
            body = Body(job, entry)
            job.bodies.append(body)
            self.bodies.append(body)
        else:
            job.tickets_due.append((producer - 1, entry))

    def line_taken(self):
        dut = self.dut
        count = int(dut.bp_bytes.value)
        last = int(dut.bp_last.value)
        self.progress = self.cycle
        self.cover["lines"] += 1
        if not self.bodies:
            self.fail(f"bypass line of {count} bytes with no open bypass entry")
        body = self.bodies[0]
        job = body.job
        expected = body.entry.body
        where = f"bypass line {body.lines} of {job.name} chunk at {body.entry.hdr_off}"
        if count > LINE_BYTES or (count < LINE_BYTES and not last):
            self.fail(f"{where}: {count} bytes, last {last}")
        data = int(dut.bp_data.value).to_bytes(LINE_BYTES, "little")[:count]
        start = len(body.data)
        want = expected[start:start + count]
        if data != want:
            at = next((index for index in range(min(len(data), len(want))) if data[index] != want[index]),
                      min(len(data), len(want)))
            self.fail(f"{where}: {count} bytes at body byte {start} differ from the model at byte {start + at}")
        body.data += data
        body.lines += 1
        if not last:
            return
        body.closed = True
        self.bodies.popleft()
        if len(body.data) != len(expected):
            if not job.killed:
                self.fail(f"{where}: chunk closed after {len(body.data)} of {len(expected)} bytes")
            if count:
                self.fail(f"{where}: killed chunk closed by a line of {count} bytes")
            self.cover["closing_lines"] += 1

    # errors and the end of each job

    def error_taken(self):
        dut = self.dut
        slot = int(dut.chk_err_slot.value)
        code = int(dut.chk_err_code.value)
        offset = int(dut.chk_err_soff.value)
        where = f"chk_err slot {slot} code {code:#04x} soff {offset}"
        self.progress = self.cycle
        job = self.slot_job[slot]
        if job is None or job.started is None:
            self.fail(f"{where} with no job in the slot")
        if job.fault is None:
            self.fail(f"{where}: the model accepts every chunk of {job.name}")
        if (code, offset) != job.fault:
            self.fail(f"{where}: the model expects code {job.fault[0]:#04x} at {job.fault[1]} in {job.name}")
        if job.error is not None:
            self.fail(f"{where}: second report for {job.name}")
        job.error = (code, offset)
        self.cover["errors"] += 1
        if job.kill_at is None:
            job.kill_at = self.cycle + self.rng.randint(*self.kill_delay)

    def job_step(self, busy):
        for slot, job in enumerate(self.slot_job):
            if job is None or job.started is None or job.finished:
                continue
            held = (busy >> slot) & 1
            engines = any(owner is job for owner in self.engine_job)
            if job.killed:
                if not held and not engines and not self.streamer.busy(slot) and \
                        not any(not body.closed for body in job.bodies):
                    # an accepted compressed entry keeps its ticket through a kill
                    if job.tickets_due:
                        self.fail(f"chk_busy[{slot}] low while {job.name} owes a ticket")
                    self.release |= 1 << slot
                continue
            if self.cycle > job.started and job.owes() and not held:
                self.fail(f"chk_busy[{slot}] low while {job.name} has work in the walker or bypass")
            if job.owes() or held or engines or self.streamer.busy(slot):
                continue
            if job.accepted != len(job.entries):
                self.fail(f"{job.name}: {job.accepted} entries, the model expects {len(job.entries)}")
            job.finished = True
            self.slot_job[slot] = None

    def done(self):
        return all(job.finished for job in self.jobs)

    # main loop

    def inputs(self):
        self.kill_step()
        self.offer_step()
        self.engine_step()
        self.staging_step()
        self.streamer.drive(self.cycle, self.kill)

    def outputs(self):
        dut = self.dut
        if self.offer is not None and int(dut.js_ready.value):
            self.offer.started = self.cycle
            self.offer = None
            self.progress = self.cycle
        if int(dut.tk_valid.value):
            self.ticket_taken()
        if int(dut.oq_valid.value):
            self.entry_taken()
        if int(dut.bp_valid.value) and self.pins["bp_ready"]:
            self.line_taken()
        if int(dut.chk_err_valid.value):
            self.error_taken()
        self.streamer.sample(self.cycle, int(dut.rd_data_room.value), int(dut.rd_data_ready.value))
        self.job_step(int(dut.chk_busy.value))

    async def run(self, max_cycles=2_000_000):
        # inputs change on the falling edge, outputs and handshakes are read before the rising one
        end = self.cycle + max_cycles
        while not self.done():
            if self.cycle - self.progress > STALL_LIMIT or self.cycle >= end:
                self.stuck()
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.inputs()
            await ReadOnly()
            self.outputs()
        await FallingEdge(self.dut.clk)
        self.check()
        return self.cycle

    def check(self):
        for job in self.jobs:
            if job.abort_queued:
                if job.started is not None:
                    self.fail(f"{job.name} was aborted in the queue but started")
                continue
            if job.fault is not None and not job.killed:
                self.fail(f"{job.name}: no kill, the model expects error {job.fault[0]:#04x} at {job.fault[1]}")
            if job.fault is not None and job.error is None and job.kill_after is None:
                self.fail(f"{job.name}: no error, the model expects {job.fault[0]:#04x} at {job.fault[1]}")
            if job.killed:
                continue
            for body in job.bodies:
                if bytes(body.data) != body.entry.body:
                    self.fail(f"{job.name}: body of the chunk at {body.entry.hdr_off} differs")
            if job.tickets != sum(1 for entry in job.entries if entry.kind == ENGINE):
                self.fail(f"{job.name}: {job.tickets} tickets, the model expects one per compressed chunk")

    async def settle(self, cycles=40):
        dut = self.dut
        self.idle = (1 << ENGINES) - 1
        self.engine_job = [None] * ENGINES
        for name, value in (("js_valid", 0), ("rd_data_valid", 0), ("oq_ready", 1), ("bp_ready", 1),
                            ("tk_ready", 1), ("inf_idle", self.idle)):
            self.pins[name] = value
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            for name in ("rd_req_valid", "oq_valid", "bp_valid", "tk_valid", "chk_err_valid", "chk_busy"):
                if int(getattr(dut, name).value):
                    self.fail(f"{name} high after every job ended")
            if not int(dut.js_ready.value):
                self.fail("js_ready low after every job ended")
        await FallingEdge(dut.clk)

    def stuck(self):
        waiting = [f"{job.name} (slot {job.slot}, started {job.started}, killed {job.killed}, entries "
                   f"{job.accepted} + {job.discarded} of {len(job.entries)}, {job.tickets} tickets, error {job.error})"
                   for job in self.jobs if not job.finished]
        self.fail(f"no handshake since cycle {self.progress}, kill {self.kill:#x}, idle {self.idle:#04x}, "
                  f"{self.streamer.landing} bursts in landing; waiting: " + ", ".join(waiting[:4]))

    def log_cover(self, name):
        cover = dict(self.cover)
        cover["offsets"] = len(self.header_offsets)
        cover.update(self.streamer.cover)
        cover["oq_stall"] = self.oq_gate.longest
        cover["bp_stall"] = self.bp_gate.longest
        cover["tk_stall"] = self.tk_gate.longest
        text = " ".join(f"{key} {value}" for key, value in cover.items())
        self.dut._log.info(f"COVER {name}: {text}")

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from orcmodel import chunks

ENGINES = 8
SLOTS = 4
BEAT_BYTES = 64
LINE_BYTES = 128
PAGE_BYTES = 4096
MAX_BEATS = 16
HEADER_BYTES = 3
ADDR_W = 40
LIMIT_MAX = 0x7F_FFFF
LINE_MASK = (1 << (LINE_BYTES * 8)) - 1

# a closed chunk that zlib rejects must have its error reported within this many cycles
ERROR_GRACE = 256
STALL_LIMIT = 20000


def bits(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Memory:
    # bytes outside the placed streams read as a seeded pattern, so a stray byte is never zero by accident
    def __init__(self, seed):
        self.seed = seed
        self.pages = {}

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = bytearray(random.Random((self.seed << 40) ^ number).randbytes(PAGE_BYTES))
            self.pages[number] = page
        return page

    def write(self, address, data):
        position = 0
        while position < len(data):
            offset = address % PAGE_BYTES
            take = min(len(data) - position, PAGE_BYTES - offset)
            self._page(address // PAGE_BYTES)[offset:offset + take] = data[position:position + take]
            address += take
            position += take

    def beat(self, address):
        page = self._page(address // PAGE_BYTES)
        offset = address % PAGE_BYTES
        return int.from_bytes(page[offset:offset + BEAT_BYTES], "little")


class Chunk:
    def __init__(self, job, body, hdr_off, engine=None, exact=None):
        self.job = job
        self.body = bytes(body)
        self.hdr_off = hdr_off
        self.engine_wanted = engine
        result = chunks.inflate(self.body, job.limit)
        self.expected = result.data
        self.fault = result.fault
        if exact is not None and (self.fault is None or self.fault.offset != exact):
            raise AssertionError(f"stimulus: {self.name} is meant to fail on body byte {exact}, "
                                 f"zlib says {self.describe()}")
        self.address = None
        self.engine = None
        self.ticket_cycle = None
        self.close_cycle = None
        self.data = bytearray()
        self.lines = 0
        self.closed = False
        self.killed = False
        self.requested = set()

    @property
    def body_start(self):
        return self.hdr_off + HEADER_BYTES

    @property
    def name(self):
        return f"{self.job.name}@{self.hdr_off}"

    def beat_range(self):
        if not self.body:
            return range(0)
        return range(self.address // BEAT_BYTES, (self.address + len(self.body) - 1) // BEAT_BYTES + 1)

    @property
    def fault_offset(self):
        return self.body_start + self.fault.offset

    def describe(self):
        if self.fault is None:
            return f"accept, {len(self.expected)} bytes"
        codes = "/".join(f"{code:#04x}" for code in sorted(self.fault.codes))
        return (f"reject {codes} at stream byte {self.fault_offset} (body byte {self.fault.offset}), "
                f"{len(self.expected)} bytes before it, {self.fault.rule}")


class Job:
    def __init__(self, name, slot, limit=LIMIT_MAX, origin=0):
        assert 1 <= limit <= LIMIT_MAX
        self.name = name
        self.origin = origin
        self.slot = slot
        self.limit = limit
        self.stream = bytearray()
        self.chunks = []
        self.pending = deque()
        self.address = None
        self.abort_after_lines = None
        self.abort_after_cycles = None
        self.first_ticket = None
        self.error = None
        self.extra_errors = 0
        self.kill_at = None
        self.kill_raised = False
        self.released = False
        self.finished = False

    def compressed(self, body, engine=None, exact=None):
        # the chunk walker rejects a header above the limit, so the engines never see one
        assert len(body) <= self.limit, f"{self.name}: body of {len(body)} bytes above the limit {self.limit}"
        chunk = Chunk(self, body, self.origin + len(self.stream), engine, exact)
        self.stream += chunks.header(len(body), False) + bytes(body)
        self.chunks.append(chunk)
        self.pending.append(chunk)
        return chunk

    def stored(self, data):
        self.stream += chunks.header(len(data), True) + bytes(data)

    def ticketed(self):
        return [chunk for chunk in self.chunks if chunk.engine is not None]


class InfEnv:
    def __init__(self, dut, seed, latency=150, pl_ready_rate=1.0, single_line=False, req_ready_rate=1.0,
                 ticket_rate=1.0, landing=14, kill_delay=(1, 8), latency_jitter=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory(seed)
        self.latency = latency
        self.latency_jitter = latency_jitter
        self.pl_ready_rate = pl_ready_rate
        self.single_line = single_line
        self.req_ready_rate = req_ready_rate
        self.ticket_rate = ticket_rate
        self.landing = landing
        self.kill_delay = kill_delay
        self.cycle = 0
        self.jobs = []
        self.next_job = 0
        self.unfinished = 0
        self.slot_job = [None] * SLOTS
        self.kill = 0
        self.busy_low = 0
        self.engine_chunks = [deque() for _ in range(ENGINES)]
        self.engine_latest = [None] * ENGINES
        self.idle = 0
        self.ticket = None
        self.requests = [deque() for _ in range(ENGINES)]
        self.request_owner = [None] * ENGINES
        self.req_hold = 0
        self.reads_in_use = 0
        self.reads_by_slot = [0] * SLOTS
        self.read_offer = 0
        self.presented = None
        self.held_lines = [None] * ENGINES
        self.line_offer = 0
        self.next_region = self.rng.randrange(1, 1 << 10)
        self.written = {}
        self.progress = 0
        self.first_ticket = None
        self.last_close = None
        self.monitors = []
        self.cover = dict(engines_open=0, landing=0, line_stalls=0, data_stalls=0, req_stalls=0,
                          errors=0, repeat_errors=0, kills=0, killed_chunks=0, duplicate_beats=0)

    # setup

    def add(self, job):
        # every stream gets its own run of 1 MiB regions at a random byte offset, half of them above 4 GiB
        regions = (len(job.stream) + PAGE_BYTES) // (1 << 20) + 1
        base = self.next_region << 20
        self.next_region += regions + self.rng.randrange(0, 16)
        if self.rng.random() < 0.5:
            base |= self.rng.randrange(1, 256) << 32
        job.address = base + self.rng.randrange(0, PAGE_BYTES)
        self.memory.write(job.address, job.stream)
        # origin stands for stored chunks ahead of the stream that no engine reads
        for chunk in job.chunks:
            chunk.address = job.address + chunk.body_start - job.origin
        job.finished = not job.chunks
        self.unfinished += not job.finished
        self.jobs.append(job)
        return job

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("tk_valid", "tk_engine", "tk_slot", "tk_addr", "tk_len", "tk_limit", "tk_hdr_off", "job_kill",
                     "rd_req_ready", "rd_data_valid", "rd_data", "rd_data_last", "pl_ready"):
            getattr(dut, name).value = 0
        self.written = {}
        self.clock = Clock(dut.clk, 10, unit="ns")
        self.clock.start()
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in ("rd_req_valid", "pl_valid", "inf_err_valid"):
            if int(getattr(dut, name).value):
                self.fail(f"{name} high in reset")
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)

    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    # kill control, standing in for the job table

    def schedule_kill(self, job, delay):
        if job.kill_at is None and not job.kill_raised:
            job.kill_at = self.cycle + delay

    def kill_step(self):
        for job in self.slot_job:
            if job is None or job.kill_raised:
                continue
            if job.first_ticket is not None and job.abort_after_cycles is not None:
                if self.cycle - job.first_ticket >= job.abort_after_cycles:
                    self.schedule_kill(job, 0)
            if job.abort_after_lines is not None and any(c.lines >= job.abort_after_lines for c in job.chunks):
                self.schedule_kill(job, 0)
            if job.kill_at is not None and self.cycle >= job.kill_at:
                job.kill_raised = True
                self.kill |= 1 << job.slot
                self.busy_low &= ~(1 << job.slot)
                self.cover["kills"] += 1
                job.pending.clear()
                for chunk in job.ticketed():
                    if not chunk.closed:
                        chunk.killed = True
                        self.cover["killed_chunks"] += 1

        for slot in range(SLOTS):
            if not (self.kill >> slot) & 1:
                continue
            if (self.busy_low >> slot) & 1 and self.reads_by_slot[slot] == 0:
                job = self.slot_job[slot]
                for chunk in job.ticketed():
                    if not chunk.closed:
                        self.fail(f"inf_busy[{slot}] low while {chunk.name} on engine {chunk.engine} is open")
                self.kill &= ~(1 << slot)
                job.released = True
                self.progress = self.cycle

    # tickets, standing in for the chunk walker

    def issuing_job(self):
        # chunks are handed out in stream order, one job after the other
        while self.next_job < len(self.jobs) and not self.jobs[self.next_job].pending:
            self.next_job += 1
        if self.next_job == len(self.jobs):
            return None
        job = self.jobs[self.next_job]
        holder = self.slot_job[job.slot]
        if holder is not None and holder is not job:
            return None
        return job

    def ticket_step(self):
        if self.ticket is not None and (self.kill >> self.ticket[0].job.slot) & 1:
            self.ticket = None
        if self.ticket is None and self.rng.random() < self.ticket_rate:
            job = self.issuing_job()
            if job is not None and not (self.kill >> job.slot) & 1:
                chunk = job.pending[0]
                if chunk.engine_wanted is not None:
                    engines = [chunk.engine_wanted] if (self.idle >> chunk.engine_wanted) & 1 else []
                else:
                    engines = [e for e in range(ENGINES) if (self.idle >> e) & 1]
                if engines:
                    self.slot_job[job.slot] = job
                    self.ticket = (chunk, self.rng.choice(engines))
        if self.ticket is None:
            self.drive("tk_valid", 0)
            return
        chunk, engine = self.ticket
        self.drive("tk_valid", 1)
        self.drive("tk_engine", engine)
        self.drive("tk_slot", chunk.job.slot)
        self.drive("tk_addr", chunk.address)
        self.drive("tk_len", len(chunk.body))
        self.drive("tk_limit", chunk.job.limit)
        self.drive("tk_hdr_off", chunk.hdr_off)

    def ticket_taken(self):
        dut = self.dut
        if self.ticket is None:
            return
        chunk, engine = self.ticket
        if not (int(dut.inf_idle.value) >> engine) & 1:
            self.fail(f"engine {engine} left idle while its ticket for {chunk.name} was offered")
        if not int(dut.tk_ready.value):
            return
        self.ticket = None
        self.progress = self.cycle
        job = chunk.job
        job.pending.popleft()
        chunk.engine = engine
        chunk.ticket_cycle = self.cycle
        if job.first_ticket is None:
            job.first_ticket = self.cycle
        if self.first_ticket is None:
            self.first_ticket = self.cycle
        self.engine_chunks[engine].append(chunk)
        self.engine_latest[engine] = chunk

    # read client model, standing in for the read streamer

    def read_step(self):
        dut = self.dut
        valid = int(dut.rd_req_valid.value) & ~self.req_hold
        self.read_offer = 0
        if valid and self.reads_in_use < self.landing:
            if self.rng.random() < self.req_ready_rate:
                self.read_offer = 1 << self.rng.choice([e for e in range(ENGINES) if (valid >> e) & 1])
            else:
                self.cover["req_stalls"] += 1
        self.drive("rd_req_ready", self.read_offer)

        # beats of a killed slot are dropped when they land, as the streamer discards them
        if self.presented is not None and (self.kill >> self.presented[1]["slot"]) & 1:
            self.drop_beat(self.presented[0])
            self.presented = None
        if self.presented is None:
            best = None
            for engine in range(ENGINES):
                queue = self.requests[engine]
                while queue and queue[0]["due"] <= self.cycle and (self.kill >> queue[0]["slot"]) & 1:
                    self.drop_beat(engine)
                if queue and queue[0]["due"] <= self.cycle:
                    if best is None or queue[0]["due"] < self.requests[best][0]["due"]:
                        best = engine
            if best is not None:
                self.presented = (best, self.requests[best][0])
        if self.presented is None:
            self.drive("rd_data_valid", 0)
            return
        engine, beat = self.presented
        self.drive("rd_data_valid", 1 << engine)
        self.drive("rd_data", self.memory.beat(beat["address"]))
        self.drive("rd_data_last", int(beat["last"]))

    def drop_beat(self, engine):
        beat = self.requests[engine].popleft()
        if beat["last"]:
            self.reads_in_use -= 1
            self.reads_by_slot[beat["slot"]] -= 1

    def read_taken(self):
        dut = self.dut
        valid = int(dut.rd_req_valid.value)
        for engine in range(ENGINES):
            self.request_seen(engine, (valid >> engine) & 1)
        if valid & self.read_offer:
            self.request(self.read_offer.bit_length() - 1)
        if self.presented is not None:
            engine, beat = self.presented
            if (int(dut.rd_data_ready.value) >> engine) & 1:
                self.progress = self.cycle
                self.presented = None
                self.requests[engine].popleft()
                if beat["last"]:
                    self.reads_in_use -= 1
                    self.reads_by_slot[beat["slot"]] -= 1
            else:
                self.cover["data_stalls"] += 1

    def request_seen(self, engine, valid):
        # a request belongs to the chunk that was open when it was raised, because a kill
        # can close that chunk before the request is taken
        owner = self.request_owner[engine]
        if valid and owner is None:
            chunk = self.engine_latest[engine]
            if chunk is None or chunk.closed:
                self.fail(f"engine {engine} raised a read request with no open chunk")
            self.request_owner[engine] = chunk
        elif not valid and owner is not None:
            self.fail(f"engine {engine} withdrew its read request for {owner.name}")

    def request(self, engine):
        dut = self.dut
        self.progress = self.cycle
        address = bits(int(dut.rd_req_addr.value), engine, ADDR_W)
        beats = bits(int(dut.rd_req_beats.value), engine, 5)
        slot = bits(int(dut.rd_req_slot.value), engine, 2)
        where = f"engine {engine} read {address:#012x} x{beats} slot {slot}"

        chunk = self.request_owner[engine]
        self.request_owner[engine] = None
        if address % BEAT_BYTES:
            self.fail(f"{where}: address not 64-byte aligned")
        if not 1 <= beats <= MAX_BEATS:
            self.fail(f"{where}: burst of {beats} beats")
        if address % PAGE_BYTES + beats * BEAT_BYTES > PAGE_BYTES:
            self.fail(f"{where}: burst crosses a 4 KiB boundary")
        if slot != chunk.job.slot:
            self.fail(f"{where}: {chunk.name} belongs to slot {chunk.job.slot}")
        span = chunk.beat_range()
        first = address // BEAT_BYTES
        for number in range(first, first + beats):
            if number not in span:
                self.fail(f"{where}: beat {number * BEAT_BYTES:#012x} holds no byte of {chunk.name} "
                          f"(body {chunk.address:#012x} + {len(chunk.body)})")
            if number in chunk.requested:
                self.cover["duplicate_beats"] += 1
            chunk.requested.add(number)

        due = self.cycle + self.latency
        if self.latency_jitter:
            due += self.rng.randrange(0, self.latency_jitter + 1)
        if self.requests[engine]:
            due = max(due, self.requests[engine][-1]["due"])
        for index in range(beats):
            self.requests[engine].append(dict(address=address + index * BEAT_BYTES, last=index == beats - 1,
                                              slot=slot, due=due + index))
        self.reads_in_use += 1
        self.reads_by_slot[slot] += 1
        self.cover["landing"] = max(self.cover["landing"], self.reads_in_use)

    # line sinks, standing in for the staging producer ports

    def line_step(self):
        valid = int(self.dut.pl_valid.value)
        ready = 0
        if self.single_line:
            offered = [e for e in range(ENGINES) if (valid >> e) & 1]
            if offered and self.rng.random() < self.pl_ready_rate:
                ready = 1 << self.rng.choice(offered)
        elif self.pl_ready_rate >= 1.0:
            ready = (1 << ENGINES) - 1
        else:
            for engine in range(ENGINES):
                if self.rng.random() < self.pl_ready_rate:
                    ready |= 1 << engine
        self.line_offer = ready
        self.drive("pl_ready", ready)

    def line_taken(self):
        dut = self.dut
        valid = int(dut.pl_valid.value)
        if not valid and not any(self.held_lines):
            return
        counts = int(dut.pl_bytes.value)
        lasts = int(dut.pl_last.value)
        data = None
        for engine in range(ENGINES):
            held = self.held_lines[engine]
            on = (valid >> engine) & 1
            count = bits(counts, engine, 8)
            last = (lasts >> engine) & 1
            if held is not None:
                chunk = self.engine_chunks[engine][0] if self.engine_chunks[engine] else None
                withdrawn = chunk is not None and chunk.killed
                if not withdrawn and (not on or (count, last) != held):
                    self.fail(f"engine {engine}: line of {held[0]} bytes last {held[1]} changed before pl_ready")
                self.held_lines[engine] = None
            if not on:
                continue
            if not (self.line_offer >> engine) & 1:
                self.held_lines[engine] = (count, last)
                self.cover["line_stalls"] += 1
                continue
            if data is None:
                data = int(dut.pl_data.value)
            payload = ((data >> (engine * LINE_BYTES * 8)) & LINE_MASK).to_bytes(LINE_BYTES, "little")[:count]
            self.line(engine, count, last, payload)

    def line(self, engine, count, last, payload):
        self.progress = self.cycle
        where = f"engine {engine} line"
        if not self.engine_chunks[engine]:
            self.fail(f"{where} of {count} bytes with no open chunk")
        chunk = self.engine_chunks[engine][0]
        where = f"engine {engine} {chunk.name} line {chunk.lines}"
        if count > LINE_BYTES:
            self.fail(f"{where}: pl_bytes {count}")
        if count < LINE_BYTES and not last:
            self.fail(f"{where}: {count} bytes without pl_last")

        start = len(chunk.data)
        reference = chunk.expected
        # bytes past the point where zlib stopped on a rejected chunk are not compared
        for index in range(count):
            position = start + index
            if position >= len(reference):
                if chunk.fault is None:
                    self.fail(f"{where}: byte {position} beyond the {len(reference)} bytes zlib inflates")
                break
            if payload[index] != reference[position]:
                self.fail(f"{where}: byte {position} is {payload[index]:#04x}, zlib gives {reference[position]:#04x}")
        chunk.data += payload
        chunk.lines += 1
        if len(chunk.data) > chunk.job.limit:
            self.fail(f"{where}: {len(chunk.data)} bytes out, limit {chunk.job.limit}")
        if not last:
            return

        chunk.closed = True
        chunk.close_cycle = self.cycle
        self.last_close = self.cycle
        self.engine_chunks[engine].popleft()
        if chunk.killed and chunk.fault is None:
            if count and len(chunk.data) != len(chunk.expected):
                self.fail(f"{where}: killed chunk closed with a line of {count} bytes after {start} bytes")
        elif chunk.fault is None and len(chunk.data) != len(chunk.expected):
            self.fail(f"{where}: chunk ends after {len(chunk.data)} bytes, zlib gives {len(chunk.expected)}")

    # errors

    def error_taken(self):
        dut = self.dut
        if not int(dut.inf_err_valid.value):
            return
        slot = int(dut.inf_err_slot.value)
        code = int(dut.inf_err_code.value)
        offset = int(dut.inf_err_soff.value)
        where = f"inf_err slot {slot} code {code:#04x} soff {offset}"
        self.progress = self.cycle
        job = self.slot_job[slot]
        if job is None or job.released or job.finished:
            self.fail(f"{where} with no job in the slot")
        if job.error is not None or job.kill_raised:
            # the job table keeps the first report and drops errors of a killed job
            job.extra_errors += 1
            self.cover["repeat_errors"] += 1
            return
        # any engine of the job may report first, but only on the exact byte of its own chunk's fault
        faulty = [candidate for candidate in job.ticketed() if candidate.fault is not None]
        chunk = next((candidate for candidate in faulty if candidate.fault_offset == offset), None)
        if chunk is None:
            expected = "; ".join(f"{candidate.name} {candidate.describe()}" for candidate in faulty)
            self.fail(f"{where}: no fault of {job.name} at this byte ({expected or 'zlib accepts every chunk'})")
        if code not in chunk.fault.codes:
            self.fail(f"{where}: {chunk.name} expects {chunk.describe()}")
        job.error = (code, offset, chunk)
        self.cover["errors"] += 1
        self.schedule_kill(job, self.rng.randint(*self.kill_delay))

    # busy and bookkeeping

    def busy_check(self):
        busy = int(self.dut.inf_busy.value)
        for engine in range(ENGINES):
            for chunk in self.engine_chunks[engine]:
                if chunk.ticket_cycle < self.cycle and not (busy >> chunk.job.slot) & 1:
                    self.fail(f"inf_busy[{chunk.job.slot}] low while {chunk.name} is open on engine {engine}")
        self.busy_low = ~busy & self.kill
        open_engines = sum(1 for queue in self.engine_chunks if queue)
        self.cover["engines_open"] = max(self.cover["engines_open"], open_engines)

    def job_step(self):
        for job in self.slot_job:
            if job is None:
                continue
            if job.pending:
                continue
            ticketed = job.ticketed()
            if any(not chunk.closed for chunk in ticketed):
                continue
            if job.kill_raised:
                if not job.released:
                    continue
            elif job.kill_at is not None:
                continue
            else:
                for chunk in ticketed:
                    if chunk.fault is not None and self.cycle - chunk.close_cycle > ERROR_GRACE:
                        self.fail(f"{chunk.name} closed after {len(chunk.data)} bytes with no error, "
                                  f"zlib says {chunk.describe()}")
                if any(chunk.fault is not None for chunk in ticketed):
                    continue
            job.finished = True
            self.unfinished -= 1
            self.slot_job[job.slot] = None

    def done(self):
        return self.unfinished == 0

    # main loop

    async def run(self, max_cycles):
        dut = self.dut
        limit = self.cycle + max_cycles
        while not self.done():
            if self.cycle >= limit or self.cycle - self.progress > STALL_LIMIT:
                self.report()
                self.fail(f"watchdog: jobs unfinished, last handshake at cycle {self.progress}")
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.idle = int(dut.inf_idle.value)
            self.kill_step()
            self.drive("job_kill", self.kill)
            self.ticket_step()
            self.read_step()
            self.line_step()

            await ReadOnly()
            for monitor in self.monitors:
                monitor()
            self.busy_check()
            self.ticket_taken()
            self.read_taken()
            self.line_taken()
            self.error_taken()
            self.job_step()
        return self.cycle

    async def settle(self, cycles=64):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.drive("tk_valid", 0)
        self.drive("rd_data_valid", 0)
        self.drive("pl_ready", (1 << ENGINES) - 1)
        self.drive("job_kill", 0)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.inf_err_valid.value):
                self.fail("inf_err_valid while every chunk is closed")
            if int(dut.pl_valid.value):
                self.fail(f"pl_valid {int(dut.pl_valid.value):#04x} while every chunk is closed")
            if int(dut.rd_req_valid.value):
                self.fail(f"rd_req_valid {int(dut.rd_req_valid.value):#04x} while every chunk is closed")
        if int(dut.inf_busy.value):
            self.fail(f"inf_busy {int(dut.inf_busy.value):#x} after every chunk closed")
        if int(dut.inf_idle.value) != (1 << ENGINES) - 1:
            self.fail(f"inf_idle {int(dut.inf_idle.value):#04x} after every chunk closed")
        await FallingEdge(dut.clk)

    def report(self):
        log = self.dut._log
        log.warning(f"stuck at cycle {self.cycle}: kill {self.kill:#x} idle {self.idle:#04x} "
                    f"reads in use {self.reads_in_use}")
        for job in self.jobs:
            if job.finished:
                continue
            state = f"pending {len(job.pending)} kill_at {job.kill_at} raised {job.kill_raised} released {job.released}"
            log.warning(f"  {job.name} slot {job.slot}: {state} error {job.error and job.error[:2]}")
            for chunk in job.ticketed():
                if not chunk.closed:
                    log.warning(f"    {chunk.name} engine {chunk.engine}: {chunk.lines} lines, {len(chunk.data)} of "
                                f"{len(chunk.expected)} bytes, {chunk.describe()}")

    def log_cover(self, name):
        text = " ".join(f"{key} {value}" for key, value in self.cover.items())
        self.dut._log.info(f"COVER {name}: {text}")

import os
import random
import sys
import zlib
from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from orc_mem import BEAT_BYTES, CLOCK_PS, PAGE_BYTES, OrcMemory, cycle_now

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from orcmodel import desc as orcdesc
from orcmodel import model as orcmodel

# register map
ID = 0x000
VERSION = 0x004
CAP = 0x008
CTRL = 0x00C
STATUS = 0x010
RING_TAIL = 0x014
RING_HEAD = 0x018
RING_DONE = 0x01C
ABORT = 0x020
IRQ_STATUS = 0x024
IRQ_ENABLE = 0x028
GLOBAL_ERR = 0x02C
ECC_COUNT = 0x030
ABORT_INFO = 0x034
RING_BASE = 0x400

RING_SLOTS = 16
ABORT_ALL = 1 << 31

IRQ_RECORD = 1 << 0
IRQ_JOB_ERROR = 1 << 1
IRQ_ABORT_IGNORED = 1 << 2
IRQ_GLOBAL_ERR = 1 << 3
IRQ_IDLE = 1 << 4
IRQ_ECC = 1 << 5

STATUS_DONE = 0
STATUS_ERROR = 1
STATUS_ABORTED = 2
STATUS_NAMES = {STATUS_DONE: "done", STATUS_ERROR: "error", STATUS_ABORTED: "aborted"}

# write ids
WID_OUTPUT = 0
WID_BITMAP = 1
WID_RECORD = 2

# codecs and widths
CODEC_NONE = 0
CODEC_ZLIB = 1
WIDTH_CODE = {8: 0, 16: 1, 32: 2, 64: 3}

ERROR_NAMES = {
    0x01: "DESC_CODEC", 0x02: "DESC_CHUNK_LIMIT", 0x03: "DESC_MODE", 0x04: "DESC_OPERATOR",
    0x05: "DESC_WINDOW", 0x10: "CHUNK_OVER_LIMIT", 0x11: "CHUNK_PAST_END",
    0x12: "CHUNK_NO_INFLATE", 0x30: "STG_ECC", 0x40: "HDR_TRUNCATED", 0x41: "HDR_VARINT",
    0x42: "HDR_PB_WIDTH", 0x43: "HDR_PB_INDEX", 0x44: "HDR_PB_FILLER", 0x45: "HDR_PB_UNBUILT",
    0x50: "DEC_WIDTH", 0x51: "DEC_COUNT_OVER", 0x52: "DEC_COUNT_SHORT", 0x60: "OUT_OVERFLOW",
    0x61: "BUS_READ", 0x62: "BUS_WRITE",
}
ERROR_CODES = {name: code for code, name in ERROR_NAMES.items()}

RECORD_TIMEOUT = 200_000

# the filter datapath (under FLT_ENABLE) and the patched-base decoder are in the design
FILTER_BUILT = True
PB_BUILT = True
REGISTER_TIMEOUT = 2_000


def describe_record(words):
    status = (words[0] >> 8) & 3
    code = (words[0] >> 16) & 0xFF
    return (f"ring {words[0] & 15} {STATUS_NAMES.get(status, status)} "
            f"{ERROR_NAMES.get(code, hex(code)) if code else ''} soff {words[1]} "
            f"doff {words[2] | (words[3] & 0xFF) << 32} values {words[4]} rows {words[5]} "
            f"out {words[6]} bitmap {words[7]}").replace("  ", " ")


@dataclass
class Window:
    address: int
    length: int

    def holds(self, address):
        return self.address <= address < self.address + self.length

    def touches_beat(self, beat):
        return self.length > 0 and beat < self.address + self.length and self.address < beat + BEAT_BYTES


@dataclass(eq=False)
class Job:
    fields: dict
    label: str = ""
    stream: bytes = b""
    index: int = None
    descriptor: object = None
    expected: object = None
    kept: dict = field(default_factory=dict)
    outcomes: list = None
    also: list = field(default_factory=list)
    noise: int = 0
    filter_built: bool = FILTER_BUILT
    bmi_started: bool = False
    cancelled: bool = False
    record: list = None
    record_fault: bool = False
    windows: dict = field(default_factory=dict)
    unanswered: list = field(default_factory=list)
    done: Event = field(default_factory=Event)

    @property
    def record_addr(self):
        return self.fields["record_addr"]


class OrcEnv:
    def __init__(self, dut, name, seed=None):
        self.dut = dut
        self.name = name
        self.seed = seed if seed is not None else zlib.crc32(name.encode())
        self.rng = random.Random(self.seed)
        self.inf_enable = int(os.environ.get("ORC_INF_ENABLE", "0"))
        self.flt_enable = int(os.environ.get("ORC_FLT_ENABLE", "1"))
        self.mem = OrcMemory(dut, seed=self.seed)
        self.lite = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.mem.write_observers.append(self._on_write)
        self.mem.read_observers.append(self._on_read)
        self.mem.b_observers.append(self._on_b)
        self.next_free = 0x10_0000_0000 + self.rng.randrange(0, 1 << 20) * 4096
        self.created = 0
        self.tail = 0
        self.live = deque()
        self.submitted = []
        self.handed_over = 0
        self.records_answered = 0
        self.records = []
        self.write_beats = {WID_OUTPUT: 0, WID_BITMAP: 0, WID_RECORD: 0}

    # clock and reset
    async def start(self, reset_cycles=8):
        # clock and reset start from random values, so force a clean negative edge on rst_n
        # before the first clock edge to put every flop in its reset state
        self.dut.clk.value = Immediate(0)
        self.dut.rst_n.value = Immediate(1)
        await Timer(100, "ps")
        self.dut.rst_n.value = 0
        await Timer(100, "ps")
        Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
        await ClockCycles(self.dut.clk, reset_cycles)
        await self.release_reset()

    async def release_reset(self):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 3)

    async def reset(self, cycles=6, at_falling_edge=True):
        if at_falling_edge:
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for job in self.live:
            job.cancelled = True
            job.done.set()
            self.forget(job)
        self.live.clear()
        self.tail = 0
        self.handed_over = 0
        self.records_answered = 0
        await ClockCycles(self.dut.clk, cycles)
        await self.release_reset()

    # register bus
    async def write(self, address, value, strobe_bytes=4):
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")[:strobe_bytes]
        response = await self.watch(self.lite.write(address, data), REGISTER_TIMEOUT,
                                    f"AXI4-Lite write to {address:#05x}")
        return None if response is None else response.resp

    async def read_full(self, address):
        response = await self.watch(self.lite.read(address, 4), REGISTER_TIMEOUT,
                                    f"AXI4-Lite read of {address:#05x}")
        return int.from_bytes(response.data, "little"), response.resp

    async def read(self, address):
        value, response = await self.read_full(address)
        assert response == AxiResp.OKAY, f"read of {address:#05x} answered {response!r}"
        return value

    async def write_ok(self, address, value):
        response = await self.write(address, value)
        assert response == AxiResp.OKAY, f"write of {value:#x} to {address:#05x} answered {response!r}"

    async def enable(self, on=True):
        await self.write_ok(CTRL, 1 if on else 0)

    # watchdog
    async def watch(self, awaitable, cycles, what):
        try:
            return await with_timeout(awaitable, cycles * CLOCK_PS, "ps")
        except SimTimeoutError:
            raise AssertionError(
                f"watchdog: {what} did not happen within {cycles} cycles "
                f"(cycle {cycle_now()}, {self.state()})") from None

    def state(self):
        waiting = ", ".join(f"ring {job.index} '{job.label}'" for job in self.live) or "none"
        return (f"jobs waiting for a record: {waiting}; reads outstanding {self.mem.reads_outstanding}, "
                f"writes outstanding {self.mem.writes_outstanding}, beats {self.mem.stats}")

    # address space
    def allocate(self, length, align=64, offset=None, gap=True):
        if gap:
            self.next_free += self.rng.choice((0, 64, 4096, 3 * 4096 + 1024))
        address = -(-self.next_free // align) * align
        if offset is not None:
            address += offset
        self.next_free = address + max(length, 1) + 64
        return address

    def place(self, data, offset=None, address=None):
        if address is None:
            address = self.allocate(len(data), offset=self.rng.randrange(64) if offset is None else offset)
        self.mem.memory.write(address, data)
        return address

    # jobs
    def job(self, stream, count, width=64, signed=False, codec=CODEC_NONE, capacity=None,
            chunk_limit=None, label="", stream_addr=None, out_addr=None, record_addr=None,
            stream_len=None, filter_built=FILTER_BUILT, noise=0, bitmap_in=None, **extra):
        bytes_per_value = width // 8
        bitmap_len = (count + 7) // 8
        mode = extra.get("mode", 0)
        if mode in (2, 3) and "bmi_addr" not in extra:
            if bitmap_in is None:
                bitmap_in = self.rng.randbytes(bitmap_len)
            extra["bmi_addr"] = self.allocate(bitmap_len + 64, align=64)
        if bitmap_in is not None:
            self.mem.memory.write(extra["bmi_addr"], bitmap_in)
        if (mode == 3 or (mode == 1 and extra.get("bmo_enable"))) and "bmo_addr" not in extra:
            extra["bmo_addr"] = self.allocate(bitmap_len + 64, align=64)
        if capacity is None:
            capacity = count * bytes_per_value
        if stream_addr is None:
            stream_addr = self.place(stream)
        else:
            self.mem.memory.write(stream_addr, stream)
        if out_addr is None:
            out_addr = self.allocate(capacity + 64, align=64)
        if record_addr is None:
            record_addr = self.allocate(64, align=64)
        if chunk_limit is None:
            chunk_limit = 0x40000 if codec == CODEC_ZLIB else 0
        fields = dict(stream_addr=stream_addr, codec=codec, width=WIDTH_CODE[width], signed=int(signed),
                      stream_len=len(stream) if stream_len is None else stream_len,
                      chunk_limit=chunk_limit, count=count, out_cap=capacity, out_addr=out_addr,
                      record_addr=record_addr)
        fields.update(extra)
        self.created += 1
        job = Job(fields=fields, label=label or f"job {self.created}", stream=stream,
                  filter_built=filter_built, noise=noise)
        job.descriptor = make_descriptor(fields)
        return job

    def _future_read(self, address, length):
        # memory as the job will find it once every earlier job in flight has finished, so a
        # job may read the bitmap or output that the job before it writes
        data = bytearray(self.mem.memory.read(address, length))
        for earlier in self.live:
            if earlier.expected is None or earlier.expected.status != STATUS_DONE:
                continue
            for ident, result in ((WID_OUTPUT, earlier.expected.output), (WID_BITMAP, earlier.expected.bitmap)):
                window = earlier.windows.get(ident)
                if window is None or not result:
                    continue
                low = max(address, window.address)
                high = min(address + length, window.address + len(result))
                if low < high:
                    data[low - address:high - address] = result[low - window.address:high - window.address]
        return bytes(data)

    def _expect(self, job):
        job.expected = orcmodel.run_job(job.descriptor, self._future_read,
                                        inf_enable=bool(self.inf_enable),
                                        flt_enable=bool(self.flt_enable), filter_built=job.filter_built,
                                        pb_built=PB_BUILT)
        job.windows = writable_windows(job.expected)
        for ident in (WID_OUTPUT, WID_BITMAP):
            window = job.windows.get(ident)
            if window is not None:
                job.kept[ident] = self.mem.memory.watch(window.address, window.length)

    def forget(self, job):
        for kept in job.kept.values():
            self.mem.memory.unwatch(kept)

    async def write_slot(self, slot, words):
        events = [self.lite.init_write(RING_BASE + 64 * slot + 4 * index, word.to_bytes(4, "little"))
                  for index, word in enumerate(words)]
        for index, event in enumerate(events):
            await self.watch(event.wait(), REGISTER_TIMEOUT, f"ring slot {slot} word {index} write")
            response = event.data
            assert response is not None and response.resp == AxiResp.OKAY, \
                f"ring slot {slot} word {index} write answered {response!r}"

    async def ring_room(self):
        # a slot comes back on its record's B response, which the block sees a little later
        if self.handed_over - self.records_answered < RING_SLOTS - 2:
            return

        async def poll():
            while True:
                done = await self.read(RING_DONE)
                if (self.tail - done) % RING_SLOTS < RING_SLOTS - 1:
                    return
                await ClockCycles(self.dut.clk, 50)
        await self.watch(poll(), RECORD_TIMEOUT, "a free ring slot")

    async def submit(self, job, tail=True):
        await self.ring_room()
        self._expect(job)
        job.index = self.tail
        await self.write_slot(job.index, job.descriptor.words(job.noise))
        self.tail = (self.tail + 1) % RING_SLOTS
        self.live.append(job)
        self.submitted.append(job)
        self.handed_over += 1
        if tail:
            await self.hand_over()
        return job

    async def hand_over(self):
        response = await self.write(RING_TAIL, self.tail)
        if response != AxiResp.OKAY:
            seen = [await self.read(address) for address in (RING_TAIL, RING_HEAD, RING_DONE)]
            raise AssertionError(f"RING_TAIL write of {self.tail} answered {response!r} with RING_TAIL, "
                                 f"RING_HEAD and RING_DONE at {seen} ({self.state()})")

    async def submit_all(self, jobs):
        for job in jobs:
            await self.submit(job, tail=False)
        await self.hand_over()

    async def wait_job(self, job, cycles=RECORD_TIMEOUT):
        await self.watch(job.done.wait(), cycles, f"record of '{job.label}' (ring {job.index})")

    async def run(self, jobs, cycles=RECORD_TIMEOUT, check=True):
        if isinstance(jobs, Job):
            jobs = [jobs]
        for job in jobs:
            await self.submit(job)
        for job in jobs:
            await self.wait_job(job, cycles)
            if check:
                self.check(job)
        return jobs

    async def finish(self):
        await self.wait_idle()
        for address, name in ((RING_TAIL, "RING_TAIL"), (RING_HEAD, "RING_HEAD"), (RING_DONE, "RING_DONE")):
            seen = await self.read(address)
            assert seen == self.tail, f"{name} {seen} when idle, {self.tail} slots handed over"
        assert await self.read(STATUS) == 1, "STATUS not idle with no job slot in use"

    def aborted(self):
        return orcmodel.aborted()

    def bus_error(self, name):
        return orcmodel.bus_error(ERROR_CODES[name])


    async def wait_idle(self, cycles=RECORD_TIMEOUT):
        async def poll():
            while (await self.read(STATUS)) & 1 == 0:
                await ClockCycles(self.dut.clk, 20)
        await self.watch(poll(), cycles, "STATUS.IDLE")

    # monitors
    def _on_read(self, burst):
        first = burst.address // BEAT_BYTES * BEAT_BYTES
        kind = "stream" if burst.ident != 9 else "bitmap_in"
        if kind == "bitmap_in":
            self._bitmap_read_order(burst, first)
        for beat in range(burst.beats):
            address = first + beat * BEAT_BYTES
            if not any(job.windows.get(kind) is not None and job.windows[kind].touches_beat(address)
                       for job in self.live):
                raise AssertionError(
                    f"read of beat {address:#x} (ARID {burst.ident}, burst at {burst.address:#x} of "
                    f"{burst.beats} beats) outside the {kind} window of every job in flight; "
                    f"{self.owner(address, kind)} ({self.state()})")

    def _bitmap_read_order(self, burst, first):
        for position, job in enumerate(self.live):
            window = job.windows.get("bitmap_in")
            if window is None or not window.touches_beat(first):
                continue
            job.bmi_started = True
            for earlier in list(self.live)[:position]:
                if earlier.unanswered:
                    raise AssertionError(
                        f"bitmap-in read of '{job.label}' (ring {job.index}) at {burst.address:#x} before "
                        f"the B response of '{earlier.label}' (ring {earlier.index}) burst "
                        f"{earlier.unanswered[0].address:#x}")
            return

    def owner(self, address, kind):
        for job in reversed(self.submitted):
            window = job.windows.get(kind)
            if window is not None and (window.touches_beat(address)
                                       or window.address // BEAT_BYTES * BEAT_BYTES == address):
                state = "retired" if job.record is not None else "live"
                return (f"the beat belongs to {state} '{job.label}' (ring {job.index}) with {kind} "
                        f"{window.address:#x} + {window.length}")
        for job in reversed(self.submitted):
            window = job.windows.get(kind)
            if window is not None and window.address - 4096 <= address < window.address + window.length + 4096:
                state = "retired" if job.record is not None else "live"
                return (f"nearest is {state} '{job.label}' (ring {job.index}) with {kind} "
                        f"{window.address:#x} + {window.length}")
        return "no job is near"

    def _on_write(self, burst, beats):
        if burst.ident == WID_RECORD:
            self._on_record(burst, beats)
            return
        if burst.ident not in (WID_OUTPUT, WID_BITMAP):
            raise AssertionError(f"write with AWID {burst.ident} at {burst.address:#x}")
        self.write_beats[burst.ident] += len(beats)
        windows = [job.windows[burst.ident] for job in self.live if job.windows.get(burst.ident) is not None]
        kind = "output" if burst.ident == WID_OUTPUT else "bitmap-out"

        # every beat of the burst, strobes or not, lies in a window
        first = burst.address // BEAT_BYTES * BEAT_BYTES
        for beat in range(burst.beats):
            address = first + beat * BEAT_BYTES
            if not any(window.touches_beat(address) for window in windows):
                raise AssertionError(
                    f"write burst at {burst.address:#x} of {burst.beats} beats (AWID {burst.ident}) reaches "
                    f"beat {address:#x} outside the {kind} window of every job in flight ({self.state()})")

        for position, job in enumerate(self.live):
            window = job.windows.get(burst.ident)
            if window is not None and any(strobe and window.holds(address + (strobe & -strobe).bit_length() - 1)
                                          for address, _, strobe in beats):
                job.unanswered.append(burst)
                owners = [item for item in self.live if item.windows.get(burst.ident) is not None
                          and item.windows[burst.ident].holds(burst.address)]
                later = next((item for item in list(self.live)[position + 1:]
                              if item.bmi_started and item not in owners), None)
                if later is not None:
                    raise AssertionError(
                        f"write at {burst.address:#x} (AWID {burst.ident}) of '{job.label}' (ring {job.index}) "
                        f"after the bitmap-in reads of the later '{later.label}' (ring {later.index}) began")
        for address, _, strobe in beats:
            if not strobe:
                continue
            first = address + (strobe & -strobe).bit_length() - 1
            last = address + strobe.bit_length() - 1
            if any(window.holds(first) and window.holds(last) for window in windows):
                continue
            for lane in range(BEAT_BYTES):
                if (strobe >> lane) & 1:
                    byte = address + lane
                    if not any(job.windows.get(burst.ident) is not None
                               and job.windows[burst.ident].holds(byte) for job in self.live):
                        raise AssertionError(
                            f"write of byte {byte:#x} (AWID {burst.ident}) outside the {kind} "
                            f"window of every job in flight ({self.state()})")

    def _on_b(self, burst):
        if burst.ident == WID_RECORD:
            self.records_answered += 1
        for job in self.live:
            if burst in job.unanswered:
                job.unanswered.remove(burst)

    def _on_record(self, burst, beats):
        self.write_beats[WID_RECORD] += len(beats)
        address, data, strobe = beats[0]
        words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(16)]
        if len(beats) != 1 or strobe != (1 << 64) - 1:
            raise AssertionError(f"record write at {address:#x} of {len(beats)} beats, strobe {strobe:#x}")
        if not self.live:
            raise AssertionError(f"record write at {address:#x} with no job waiting: {describe_record(words)}")
        job = self.live[0]
        if address != job.record_addr & ~0x3F or (words[0] & 15) != job.index:
            raise AssertionError(
                f"record out of submission order: expected ring {job.index} at {job.record_addr:#x}, "
                f"seen {describe_record(words)} at {address:#x}")
        if job.unanswered:
            pending = ", ".join(f"{item.address:#x} (AWID {item.ident})" for item in job.unanswered)
            raise AssertionError(f"record of '{job.label}' (ring {job.index}) written before the B "
                                 f"response of its bursts at {pending}")
        self.live.popleft()
        job.record = words
        job.record_fault = burst.response != AxiResp.OKAY
        self.records.append(job)
        job.done.set()

    # scoreboard
    def check(self, job):
        assert job.record is not None, f"'{job.label}' (ring {job.index}) has no record"
        seen = orcdesc.Record.unpack(orcdesc.bytes_of(job.record))
        outcomes = job.outcomes if job.outcomes is not None else job.expected.outcomes + job.also
        match = next((outcome for outcome in outcomes if outcome.matches(seen)), None)
        if match is None or seen.ecc_fixed != 0:
            lines = [f"record of '{job.label}' (ring {job.index}) does not match the model",
                     f"  seen     {describe_record(job.record)} ecc {seen.ecc_fixed}"]
            lines += [f"  accepted {outcome}" for outcome in outcomes]
            raise AssertionError("\n".join(lines))
        self._check_windows(job, match.record.status == STATUS_DONE)
        self.forget(job)
        return match

    def old_bytes(self, job, ident, address, length):
        return self.mem.memory.read(address, length, job.kept.get(ident))

    def _check_windows(self, job, exact):
        # the result bytes are compared, and past them only the pages written since the hand-over,
        # because every other byte of the window still holds its old value
        for ident in (WID_OUTPUT, WID_BITMAP):
            window = job.windows.get(ident)
            if window is None:
                continue
            result = window_result(job.expected, ident)
            head = min(len(result), window.length)
            spans = [(0, head)]
            for number in sorted(job.kept.get(ident, ())):
                low = max(head, number * PAGE_BYTES - window.address)
                high = min(window.length, (number + 1) * PAGE_BYTES - window.address)
                if low < high:
                    spans.append((low, high))
            for low, high in spans:
                seen = self.mem.memory.read(window.address + low, high - low)
                old = self.old_bytes(job, ident, window.address + low, high - low)
                if seen == result[low:high] + old[max(head - low, 0):]:
                    continue
                for offset in range(low, high):
                    rule = WindowByte(job.expected, ident, offset, old[offset - low], exact)
                    if not rule.accepts(seen[offset - low]):
                        name = "output" if ident == WID_OUTPUT else "bitmap"
                        raise AssertionError(
                            f"'{job.label}' (ring {job.index}) {name} byte {offset} at "
                            f"{window.address + offset:#x}: expected {rule}, seen {seen[offset - low]:#04x} "
                            f"({len(result)} result bytes, {'done' if exact else 'ended early'})")


def window_result(expected, ident):
    return bytes(expected.output if ident == WID_OUTPUT else expected.bitmap or b"")


class WindowByte:
    # what one byte of a job's output or bitmap window may hold after its record; a job that ended
    # early leaves each output byte old or correct and each bitmap bit old or, for a row it
    # decided, its result
    def __init__(self, expected, ident, offset, old, exact):
        result = window_result(expected, ident)
        self.old = old
        self.exact = exact
        self.correct = result[offset] if offset < len(result) else old
        self.mask = 0xFF if offset < len(result) else 0
        if ident == WID_BITMAP and not exact:
            self.correct = expected.bitmap_byte(offset)
            self.mask = expected.bitmap_mask(offset)
        self.bitwise = ident == WID_BITMAP and not exact

    def accepts(self, value):
        if self.exact or not self.mask:
            return value == (self.correct if self.mask else self.old)
        if not self.bitwise:
            return value in (self.old, self.correct)
        changed = value ^ self.old
        return not changed & ~self.mask & 0xFF and not changed & (value ^ self.correct)

    def __str__(self):
        if self.exact or not self.mask:
            return f"{self.correct if self.mask else self.old:#04x}"
        if not self.bitwise or self.mask == 0xFF:
            return f"{self.old:#04x} or {self.correct:#04x}" + (" bit by bit" if self.bitwise else "")
        return (f"{self.old:#04x} with the bits {self.mask:#04x} either old or as in "
                f"{self.correct & self.mask:#04x}")


def make_descriptor(fields):
    return orcdesc.Descriptor(**fields)


def writable_windows(expected):
    windows = {ident: Window(address, length) for ident, address, length in expected.windows}
    for ident, address, length in expected.reads:
        windows["stream" if ident == orcdesc.ReadId.STREAM else "bitmap_in"] = Window(address, length)
    return windows


async def make_env(dut, name, enable=True, irq=0):
    env = OrcEnv(dut, name)
    await env.start()
    if irq:
        await env.write_ok(IRQ_ENABLE, irq)
    if enable:
        await env.enable()
    return env

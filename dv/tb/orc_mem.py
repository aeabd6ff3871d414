import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.reset import Reset

CLOCK_PS = 3000
BEAT_BYTES = 64
PAGE_BYTES = 4096
ADDR_SPACE = 1 << 40


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PS


class SparseMemory:
    def __init__(self, seed=0):
        self.seed = seed
        self.pages = {}
        self.watches = []

    # untouched pages read as a fixed pseudo-random pattern, so stray bytes past a
    # stream end or a window are never zero by accident
    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = bytearray(random.Random((self.seed << 32) ^ number).randbytes(PAGE_BYTES))
            self.pages[number] = page
        return page

    # a watch keeps the contents that each page of its range had before its first write, so a
    # window of any size can be compared with its old bytes where it was written
    def watch(self, address, length):
        kept = {}
        if length > 0:
            self.watches.append((address, address + length, kept))
        return kept

    def unwatch(self, kept):
        self.watches = [watch for watch in self.watches if watch[2] is not kept]

    def _keep(self, address, length):
        for low, high, kept in self.watches:
            first = max(low, address)
            last = min(high, address + length)
            if first >= last:
                continue
            for number in range(first // PAGE_BYTES, (last - 1) // PAGE_BYTES + 1):
                if number not in kept:
                    kept[number] = bytes(self._page(number))

    def read(self, address, length, kept=None):
        # with kept, the bytes as they were when that watch began
        out = bytearray()
        while length > 0:
            offset = address % PAGE_BYTES
            take = min(length, PAGE_BYTES - offset)
            number = address // PAGE_BYTES
            page = kept.get(number) if kept else None
            out += (page if page is not None else self._page(number))[offset:offset + take]
            address = (address + take) % ADDR_SPACE
            length -= take
        return bytes(out)

    def write(self, address, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            offset = address % PAGE_BYTES
            take = min(len(data) - position, PAGE_BYTES - offset)
            self._keep(address, take)
            self._page(address // PAGE_BYTES)[offset:offset + take] = data[position:position + take]
            address = (address + take) % ADDR_SPACE
            position += take

    def write_beat(self, address, data, strobe):
        if strobe:
            self._keep(address, BEAT_BYTES)
        page = self._page(address // PAGE_BYTES)
        offset = address % PAGE_BYTES
        for lane in range(BEAT_BYTES):
            if (strobe >> lane) & 1:
                page[offset + lane] = data[lane]


class Burst:
    def __init__(self, ident, address, beats, due, sequence):
        self.ident = ident
        self.address = address
        self.beats = beats
        self.due = due
        self.sequence = sequence
        self.sent = 0
        self.error_beat = None
        self.error_response = AxiResp.SLVERR
        self.response = AxiResp.OKAY


# AxiRam serves one burst at a time and has no latency setting, so this model drives
# the cocotbext-axi channel sinks and sources itself and gives every burst a due cycle
class OrcMemory(Reset):
    def __init__(self, dut, prefix="m_axi", seed=1):
        super().__init__()
        self.dut = dut
        self.clock = dut.clk
        self.rng = random.Random(seed)
        self.memory = SparseMemory(seed)
        bus = AxiBus.from_prefix(dut, prefix)
        reset = dut.rst_n
        self.ar_channel = AxiARSink(bus.read.ar, self.clock, reset, False)
        self.r_channel = AxiRSource(bus.read.r, self.clock, reset, False)
        self.aw_channel = AxiAWSink(bus.write.aw, self.clock, reset, False)
        self.w_channel = AxiWSink(bus.write.w, self.clock, reset, False)
        self.b_channel = AxiBSource(bus.write.b, self.clock, reset, False)
        self.ar_channel.queue_occupancy_limit = 2
        self.aw_channel.queue_occupancy_limit = 2
        self.r_channel.queue_occupancy_limit = 1
        self.b_channel.queue_occupancy_limit = 1

        # timing knobs
        self.read_latency = 20
        self.read_jitter = 0
        self.write_latency = 20
        self.write_jitter = 0
        self.read_interleave = False
        self.w_waits_for_aw = False
        self.stall = dict(ar=0.0, r=0.0, aw=0.0, w=0.0, b=0.0)

        # fault hooks: read_fault(burst) -> beat index or None, write_fault(burst) -> bool or the
        # AxiResp to answer with; a read hook may also set burst.error_response and burst.due
        self.read_fault = None
        self.write_fault = None

        # observers: on_read(burst), on_write(burst, beats) with beats as (address, data, strobe),
        # on_w_beat(burst, address, strobe) and on_b(burst) once its response is queued
        self.read_observers = []
        self.write_observers = []
        self.w_beat_observers = []
        self.b_observers = []

        self.stats = dict(ar=0, r=0, aw=0, w=0, b=0)
        self._tasks = []
        self._sequence = 0
        self._clear_state()
        self._init_reset(reset, False)

    # settings
    def set_latency(self, read=None, write=None, read_jitter=None, write_jitter=None):
        if read is not None:
            self.read_latency = read
        if write is not None:
            self.write_latency = write
        if read_jitter is not None:
            self.read_jitter = read_jitter
        if write_jitter is not None:
            self.write_jitter = write_jitter

    def set_stall(self, **chances):
        self.stall.update(chances)
        self._start_pauses()

    def set_w_waits_for_aw(self, value):
        self.w_waits_for_aw = value
        self._start_pauses()

    def _clear_state(self):
        self.read_queues = {}
        self.read_wake = Event()
        self.write_queues = {}
        self.write_wake = Event()
        self.aw_open = 0
        self.reads_outstanding = 0
        self.writes_outstanding = 0

    def _handle_reset(self, state):
        for task in self._tasks:
            task.cancel()
        self._tasks = []
        self._clear_state()

        # the channel classes keep their queues across reset, so stale beats are dropped here
        for channel in (self.ar_channel, self.r_channel, self.aw_channel, self.w_channel, self.b_channel):
            channel.clear()
        if not state:
            self._tasks = [
                cocotb.start_soon(self._ar_loop()),
                cocotb.start_soon(self._r_loop()),
                cocotb.start_soon(self._aw_loop()),
                cocotb.start_soon(self._b_loop()),
            ]
            self._start_pauses()

    def _start_pauses(self):
        channels = dict(ar=self.ar_channel, r=self.r_channel, aw=self.aw_channel,
                        w=self.w_channel, b=self.b_channel)
        for name, channel in channels.items():
            chance = self.stall[name]
            if name == "w" and self.w_waits_for_aw:
                channel.set_pause_generator(self._w_pause(chance))
            elif chance > 0:
                channel.set_pause_generator(self._pause(chance))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def _pause(self, chance):
        rng = random.Random(self.rng.random())
        while True:
            yield rng.random() < chance

    def _w_pause(self, chance):
        rng = random.Random(self.rng.random())
        while True:
            held = self.w_waits_for_aw and self.aw_open == 0
            yield held or (chance > 0 and rng.random() < chance)

    def _delay(self, base, jitter):
        return base + (self.rng.randint(0, jitter) if jitter else 0)

    def flag(self, message):
        raise AssertionError(f"memory port: {message}")

    # read side
    async def _ar_loop(self):
        while True:
            ar = await self.ar_channel.recv()
            now = cycle_now()
            burst = Burst(int(ar.arid), int(ar.araddr), int(ar.arlen) + 1,
                          now + self._delay(self.read_latency, self.read_jitter) - 2,
                          self._sequence)
            self._sequence += 1
            self.stats["ar"] += 1
            if int(ar.arsize) != 6 or int(ar.arburst) != 1:
                self.flag(f"read burst size {int(ar.arsize)} type {int(ar.arburst)} at {burst.address:#x}")
            if (burst.address % PAGE_BYTES) // BEAT_BYTES + burst.beats > PAGE_BYTES // BEAT_BYTES:
                self.flag(f"read burst at {burst.address:#x} of {burst.beats} beats crosses 4 KiB")
            for observer in self.read_observers:
                observer(burst)
            if self.read_fault is not None:
                burst.error_beat = self.read_fault(burst)
            self.read_queues.setdefault(burst.ident, deque()).append(burst)
            self.reads_outstanding += 1
            self.read_wake.set()

    async def _r_loop(self):
        while True:
            heads = [queue[0] for queue in self.read_queues.values() if queue]
            if not heads:
                self.read_wake.clear()
                await self.read_wake.wait()
                continue
            now = cycle_now()
            ready = [burst for burst in heads if burst.due <= now]
            if not ready:
                await ClockCycles(self.clock, min(burst.due for burst in heads) - now)
                continue
            if self.read_interleave:
                burst = self.rng.choice(ready)
                count = 1
            else:
                burst = min(ready, key=lambda item: item.sequence)
                count = burst.beats - burst.sent
            for _ in range(count):
                beat = burst.sent
                address = (burst.address // BEAT_BYTES + beat) * BEAT_BYTES
                r = self.r_channel._transaction_obj()
                r.rid = burst.ident
                r.rdata = int.from_bytes(self.memory.read(address, BEAT_BYTES), "little")
                r.rlast = int(beat == burst.beats - 1)
                r.rresp = burst.error_response if burst.error_beat == beat else AxiResp.OKAY
                burst.sent += 1
                await self.r_channel.send(r)
                self.stats["r"] += 1
            if burst.sent == burst.beats:
                self.read_queues[burst.ident].popleft()
                self.reads_outstanding -= 1

    # write side
    async def _aw_loop(self):
        while True:
            aw = await self.aw_channel.recv()
            self.aw_open += 1
            burst = Burst(int(aw.awid), int(aw.awaddr), int(aw.awlen) + 1, 0, self._sequence)
            self._sequence += 1
            self.stats["aw"] += 1
            if int(aw.awsize) != 6 or int(aw.awburst) != 1:
                self.flag(f"write burst size {int(aw.awsize)} type {int(aw.awburst)} at {burst.address:#x}")
            if burst.address % BEAT_BYTES:
                self.flag(f"write burst at unaligned address {burst.address:#x}")
            if (burst.address % PAGE_BYTES) + burst.beats * BEAT_BYTES > PAGE_BYTES:
                self.flag(f"write burst at {burst.address:#x} of {burst.beats} beats crosses 4 KiB")
            beats = []
            for index in range(burst.beats):
                w = await self.w_channel.recv()
                self.stats["w"] += 1
                address = (burst.address // BEAT_BYTES + index) * BEAT_BYTES
                data = int(w.wdata).to_bytes(BEAT_BYTES, "little")
                strobe = int(w.wstrb)
                last = int(w.wlast)
                if last != int(index == burst.beats - 1):
                    self.flag(f"WLAST {last} on beat {index} of {burst.beats} at {burst.address:#x}")
                beats.append((address, data, strobe))
                for observer in self.w_beat_observers:
                    observer(burst, address, strobe)
            self.aw_open -= 1
            fault = self.write_fault(burst) if self.write_fault is not None else False
            if fault:
                burst.response = fault if isinstance(fault, AxiResp) else AxiResp.SLVERR
            for observer in self.write_observers:
                observer(burst, beats)
            # a burst answered with an error leaves memory untouched
            if burst.response == AxiResp.OKAY:
                for address, data, strobe in beats:
                    self.memory.write_beat(address, data, strobe)
            burst.due = cycle_now() + self._delay(self.write_latency, self.write_jitter) - 2
            self.write_queues.setdefault(burst.ident, deque()).append(burst)
            self.writes_outstanding += 1
            self.write_wake.set()

    async def _b_loop(self):
        while True:
            heads = [queue[0] for queue in self.write_queues.values() if queue]
            if not heads:
                self.write_wake.clear()
                await self.write_wake.wait()
                continue
            now = cycle_now()
            ready = [burst for burst in heads if burst.due <= now]
            if not ready:
                await ClockCycles(self.clock, min(burst.due for burst in heads) - now)
                continue
            burst = min(ready, key=lambda item: item.sequence)
            b = self.b_channel._transaction_obj()
            b.bid = burst.ident
            b.bresp = burst.response
            await self.b_channel.send(b)
            self.stats["b"] += 1
            for observer in self.b_observers:
                observer(burst)
            self.write_queues[burst.ident].popleft()
            self.writes_outstanding -= 1

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

import orc_env as orc
from orc_env import WID_RECORD
from orc_mem import cycle_now
from orc_stim import direct_stream
from test_ecc import WORDS, EccEnv, Staging, held_job, release

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR

REGISTERS = (orc.ID, orc.VERSION, orc.CAP, orc.CTRL, orc.STATUS, orc.RING_TAIL, orc.RING_HEAD, orc.RING_DONE,
             orc.ABORT, orc.IRQ_STATUS, orc.IRQ_ENABLE, orc.GLOBAL_ERR, orc.ECC_COUNT, orc.ABORT_INFO)
RING_WORDS = tuple(orc.RING_BASE + 4 * word for word in range(orc.RING_SLOTS * 16))
RESERVED = tuple(range(0x038, 0x400, 4)) + tuple(range(0x800, 0x1000, 4))
REGISTER_NAMES = {orc.ID: "ID", orc.VERSION: "VERSION", orc.CAP: "CAP", orc.CTRL: "CTRL", orc.STATUS: "STATUS",
                  orc.RING_TAIL: "RING_TAIL", orc.RING_HEAD: "RING_HEAD", orc.RING_DONE: "RING_DONE",
                  orc.ABORT: "ABORT", orc.IRQ_STATUS: "IRQ_STATUS", orc.IRQ_ENABLE: "IRQ_ENABLE",
                  orc.GLOBAL_ERR: "GLOBAL_ERR", orc.ECC_COUNT: "ECC_COUNT", orc.ABORT_INFO: "ABORT_INFO"}


def name_of(address):
    if address in REGISTER_NAMES:
        return REGISTER_NAMES[address]
    if orc.RING_BASE <= address < 0x800:
        return f"ring slot {(address - orc.RING_BASE) // 64} word {address // 4 % 16}"
    return f"{address:#05x}"


def expected_cap(env):
    engines = 8 if env.inf_enable else 0
    return env.inf_enable | env.flt_enable << 1 | 4 << 8 | engines << 12 | 16 << 16


class LitePort:
    # drives the AXI4-Lite channels by hand, for skews between AW and W and for exact cycles;
    # the cocotbext manager must be idle meanwhile, and its sinks see the responses too
    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def hold_b(self, held):
        self.env.lite.write_if.b_channel.pause = held

    def hold_r(self, held):
        self.env.lite.read_if.r_channel.pause = held

    async def write(self, address, value, strobe=0xF, aw_delay=0, w_delay=0, b_hold=0):
        dut = self.dut
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = value & 0xFFFF_FFFF
        dut.s_axil_wstrb.value = strobe
        if b_hold:
            self.hold_b(True)
        start = cycle_now()
        aw_cycle = w_cycle = None
        b_waiting = 0
        for step in range(orc.REGISTER_TIMEOUT):
            if aw_cycle is None:
                dut.s_axil_awvalid.value = int(step >= aw_delay)
            if w_cycle is None:
                dut.s_axil_wvalid.value = int(step >= w_delay)
            await RisingEdge(dut.clk)
            now = cycle_now()
            if aw_cycle is None and dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                aw_cycle = now
                dut.s_axil_awvalid.value = 0
            if w_cycle is None and dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                w_cycle = now
                dut.s_axil_wvalid.value = 0
            if dut.s_axil_bvalid.value == 1:
                if dut.s_axil_bready.value == 1:
                    self.hold_b(False)
                    assert aw_cycle is not None and w_cycle is not None, \
                        f"B response to {name_of(address)} before AW and W were both accepted"
                    response = int(dut.s_axil_bresp.value)
                    await self.settle()
                    return Access(response, start, max(aw_cycle, w_cycle), now, aw_cycle, w_cycle)
                b_waiting += 1
                if b_waiting >= b_hold:
                    self.hold_b(False)
        raise AssertionError(f"watchdog: hand-driven write to {name_of(address)} got no response")

    async def read(self, address, r_hold=0):
        dut = self.dut
        dut.s_axil_araddr.value = address
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        if r_hold:
            self.hold_r(True)
        start = cycle_now()
        ar_cycle = None
        r_waiting = 0
        for _ in range(orc.REGISTER_TIMEOUT):
            await RisingEdge(dut.clk)
            now = cycle_now()
            if ar_cycle is None and dut.s_axil_arvalid.value == 1 and dut.s_axil_arready.value == 1:
                ar_cycle = now
                dut.s_axil_arvalid.value = 0
            if dut.s_axil_rvalid.value == 1:
                if dut.s_axil_rready.value == 1:
                    self.hold_r(False)
                    access = Access(int(dut.s_axil_rresp.value), start, ar_cycle, now)
                    access.data = int(dut.s_axil_rdata.value)
                    await self.settle()
                    return access
                r_waiting += 1
                if r_waiting >= r_hold:
                    self.hold_r(False)
        raise AssertionError(f"watchdog: hand-driven read of {name_of(address)} got no response")

    async def settle(self):
        # the manager's sinks caught the response as well, so empty them once it has landed
        await RisingEdge(self.dut.clk)
        self.env.lite.write_if.b_channel.clear()
        self.env.lite.read_if.r_channel.clear()


class Access:
    def __init__(self, response, start, accepted, answered, aw_cycle=None, w_cycle=None):
        self.response = response
        self.start = start
        self.accepted = accepted
        self.answered = answered
        self.aw_cycle = aw_cycle
        self.w_cycle = w_cycle
        self.data = None


class LiteLog:
    # handshake cycles of the register port in order, as responses come back in request order,
    # with the irq pin and the record B responses
    def __init__(self, dut):
        self.dut = dut
        self.ar = []
        self.r = []
        self.aw = []
        self.w = []
        self.b = []
        self.irq = {}
        self.record_b = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            now = cycle_now()
            for name, valid, ready in (("ar", dut.s_axil_arvalid, dut.s_axil_arready),
                                       ("r", dut.s_axil_rvalid, dut.s_axil_rready),
                                       ("aw", dut.s_axil_awvalid, dut.s_axil_awready),
                                       ("w", dut.s_axil_wvalid, dut.s_axil_wready),
                                       ("b", dut.s_axil_bvalid, dut.s_axil_bready)):
                if valid.value == 1 and ready.value == 1:
                    getattr(self, name).append(now)
            self.irq[now] = int(dut.irq.value)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1 and int(dut.m_axi_bid.value) == WID_RECORD:
                self.record_b.append(now)

    def write(self, number):
        return max(self.aw[number], self.w[number]), self.b[number]

    def read(self, number):
        return self.ar[number], self.r[number]

    def edge(self, start, level):
        return next((cycle for cycle in sorted(self.irq) if cycle > start and self.irq[cycle] == level), None)

    def stop(self):
        self.task.cancel()


async def read_many(env, addresses):
    events = [env.lite.init_read(address, 4) for address in addresses]
    values = {}
    for address, event in zip(addresses, events):
        await env.watch(event.wait(), orc.REGISTER_TIMEOUT, f"read of {name_of(address)}")
        assert event.data.resp == OKAY, f"read of {name_of(address)} answered {event.data.resp!r}"
        values[address] = int.from_bytes(event.data.data, "little")
    return values


async def snapshot(env, ring=True):
    return await read_many(env, REGISTERS + (RING_WORDS if ring else ()))


def compare(before, after, what):
    changed = [f"{name_of(address)} {before[address]:#x} -> {after[address]:#x}"
               for address in after if before[address] != after[address]]
    assert not changed, f"{what} changed: " + ", ".join(changed[:8])


async def fill_ring(env):
    pattern = {address: env.rng.getrandbits(32) | 1 << (address // 4 % 32) for address in RING_WORDS}
    events = [env.lite.init_write(address, value.to_bytes(4, "little")) for address, value in pattern.items()]
    for address, event in zip(pattern, events):
        await env.watch(event.wait(), orc.REGISTER_TIMEOUT, f"write of {name_of(address)}")
        assert event.data.resp == OKAY, f"write of {name_of(address)} answered {event.data.resp!r}"
    return pattern


def small_job(env, label, **fields):
    data, values = direct_stream(env.rng, 20, 16)
    return env.job(data, len(values), width=16, label=label, **fields)


async def loaded_registers(env):
    # every RW1C register holds a set bit, the ring pointers are off zero and the ring holds a pattern
    failing = small_job(env, "record answered with DECERR")
    env.mem.write_fault = lambda burst: DECERR if burst.ident == WID_RECORD and \
        burst.address == failing.record_addr & ~0x3F else False
    await env.enable()
    await env.run([failing, small_job(env, "done")])
    await env.wait_idle()
    env.mem.write_fault = None
    await env.enable(False)
    await env.write_ok(orc.ABORT, 6)
    await env.write_ok(orc.IRQ_ENABLE, 0x15)
    await ClockCycles(env.dut.clk, 8)
    status = await env.read(orc.IRQ_STATUS)
    wanted = orc.IRQ_RECORD | orc.IRQ_GLOBAL_ERR | orc.IRQ_ABORT_IGNORED
    assert status == wanted, f"IRQ_STATUS {status:#x} after the set-up, expected {wanted:#x}"
    assert await env.read(orc.GLOBAL_ERR) == 1 | failing.index << 4
    assert await env.read(orc.ABORT_INFO) == 0x61
    await fill_ring(env)
    return await snapshot(env)


# reserved offsets
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_regs_reserved_offsets(dut):
    env = await orc.make_env(dut, "test_regs_reserved_offsets", enable=False)
    before = await loaded_registers(env)

    # every reserved word reads zero, also above the ring window where a short decoder would alias
    for address in RESERVED:
        value, response = await env.read_full(address)
        assert (value, response) == (0, OKAY), f"read of reserved {address:#05x} gave {value:#x} {response!r}"

    # writes are ignored with OKAY and reach no register or ring word
    for value in (0xFFFF_FFFF, 0):
        for address in RESERVED:
            response = await env.write(address, value)
            assert response == OKAY, f"write of {value:#x} to reserved {address:#05x} answered {response!r}"
        await ClockCycles(dut.clk, 8)
        compare(before, await snapshot(env), f"after writing {value:#x} to every reserved offset, the state")

    # the low address bits select nothing, so an aligned register answers at all four byte addresses
    port = LitePort(env)
    for address in (orc.ID, orc.CAP, orc.IRQ_ENABLE, orc.ABORT_INFO, orc.RING_BASE + 64 * 9 + 4 * 7):
        for low in (1, 2, 3):
            access = await port.read(address | low)
            assert (access.response, access.data) == (0, before[address]), \
                f"read of {name_of(address)} at +{low} gave {access.data:#x} resp {access.response}"
    for low in (1, 2, 3):
        access = await port.write(orc.IRQ_ENABLE | low, 0x20 | low)
        assert access.response == 0, f"write of IRQ_ENABLE at +{low} answered {access.response}"
        assert await env.read(orc.IRQ_ENABLE) == 0x20 | low, f"write of IRQ_ENABLE at +{low} was lost"
        access = await port.read(0x038 | low)
        assert (access.response, access.data) == (0, 0), f"reserved 0x038 at +{low} read {access.data:#x}"


# byte strobes other than 4'hF
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_regs_partial_strobes(dut):
    env = await orc.make_env(dut, "test_regs_partial_strobes", enable=False)
    before = await loaded_registers(env)
    port = LitePort(env)
    slot_word = orc.RING_BASE + 64 * 3 + 4 * 5
    targets = [(orc.CTRL, 1), (orc.RING_TAIL, 0x0505_0505), (orc.ABORT, 0x8000_0909),
               (orc.IRQ_STATUS, 0xFFFF_FFFF), (orc.IRQ_ENABLE, 0x2A2A_2A2A), (orc.GLOBAL_ERR, 0xFFFF_FFFF),
               (orc.ECC_COUNT, 0xFFFF_FFFF), (orc.ABORT_INFO, 0xFFFF_FFFF), (slot_word, ~before[slot_word]),
               (orc.ID, 0), (orc.STATUS, 0xFFFF_FFFF), (orc.RING_HEAD, 0x0707_0707), (0x038, 0xFFFF_FFFF),
               (0x800, 0xFFFF_FFFF), (0x814, 0x0505_0505)]

    # each of the 15 other strobes is dropped with SLVERR, whatever the register
    for address, value in targets:
        for strobe in range(15):
            access = await port.write(address, value, strobe=strobe)
            assert access.response == SLVERR, \
                f"write of {value & 0xFFFF_FFFF:#x} to {name_of(address)} with WSTRB {strobe:#x} answered " \
                f"{access.response}"
        await ClockCycles(dut.clk, 6)
        compare(before, await snapshot(env, ring=False), f"after partial writes to {name_of(address)}, a register")
    compare(before, await snapshot(env), "after every partial write, the state")

    # the manager's own narrow writes are refused the same way
    for offset, length in ((0, 1), (1, 2), (2, 2), (0, 3), (3, 1)):
        data = bytes([0x3F] * length)
        await env.write_ok(orc.IRQ_ENABLE, 0x15)
        response = await env.lite.write(orc.IRQ_ENABLE + offset, data)
        assert response.resp == SLVERR, f"{length}-byte write at IRQ_ENABLE+{offset} answered {response.resp!r}"
        assert await env.read(orc.IRQ_ENABLE) == 0x15

    # full writes still work after the refused ones
    await env.write_ok(orc.IRQ_ENABLE, 0x2A)
    assert await env.read(orc.IRQ_ENABLE) == 0x2A
    await env.write_ok(slot_word, 0x1234_5678)
    assert await env.read(slot_word) == 0x1234_5678


# ECC_COUNT holds a count only after a corrected staging word, which the ECC tests know how to plant
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_ecc_count_strobes(dut):
    env = EccEnv(dut, "test_regs_ecc_count_strobes")
    await env.start()
    await env.enable()
    port = LitePort(env)
    staging = Staging(dut)
    job, lines = await held_job(env, staging, "one corrected word")
    staging.flip(env.rng.choice(lines), env.rng.randrange(WORDS), data_positions=[env.rng.randrange(64)])
    job.ecc_fixed = 1
    await release(env)
    await env.wait_job(job)
    env.check(job)
    await env.wait_idle()
    assert await env.read(orc.ECC_COUNT) == 1, "ECC_COUNT after one corrected word"
    for strobe in range(15):
        access = await port.write(orc.ECC_COUNT, 0, strobe=strobe)
        assert access.response == SLVERR, f"write to ECC_COUNT with WSTRB {strobe:#x} answered {access.response}"
        assert await env.read(orc.ECC_COUNT) == 1, f"write to ECC_COUNT with WSTRB {strobe:#x} cleared it"
    await env.write_ok(orc.ECC_COUNT, 0x8000_0000)
    assert await env.read(orc.ECC_COUNT) == 0, "ECC_COUNT kept its count after a full write"


# write-one-to-clear, read-only and reset
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_regs_clear_and_reset(dut):
    env = await orc.make_env(dut, "test_regs_clear_and_reset", enable=False)
    before = await loaded_registers(env)

    # bit 0 decides the two info registers, the other bits are ignored
    for address in (orc.GLOBAL_ERR, orc.ABORT_INFO):
        await env.write_ok(address, 0xFFFF_FFFE)
        assert await env.read(address) == before[address], f"{name_of(address)} changed by a write without bit 0"

    # one status bit at a time
    status = before[orc.IRQ_STATUS]
    for bit in range(6):
        await env.write_ok(orc.IRQ_STATUS, 1 << bit)
        status &= ~(1 << bit)
        seen = await env.read(orc.IRQ_STATUS)
        assert seen == status, f"IRQ_STATUS {seen:#x} after clearing bit {bit}, expected {status:#x}"

    # read-only pointers away from zero, and ABORT reads zero after nonzero writes
    assert before[orc.RING_HEAD] == before[orc.RING_DONE] == 2
    for address in (orc.RING_HEAD, orc.RING_DONE, orc.STATUS, orc.CAP):
        for value in (0, 0xF, 0xFFFF_FFFF):
            await env.write_ok(address, value)
            assert await env.read(address) == before[address], f"{name_of(address)} took a write of {value:#x}"
    await env.write_ok(orc.ABORT, 11)
    assert await env.read(orc.ABORT) == 0, "ABORT reads back the last index"
    assert await env.read(orc.ABORT_INFO) == 0xB1

    # reset clears every register and keeps the ring contents
    await env.write_ok(orc.IRQ_ENABLE, 0x3F)
    await env.write_ok(orc.CTRL, 1)
    await env.reset()
    after = await snapshot(env)
    reset_values = {orc.ID: 0x4857_4F52, orc.VERSION: 0x0001_0000, orc.CAP: expected_cap(env), orc.STATUS: 1}
    for address in REGISTERS:
        wanted = reset_values.get(address, 0)
        assert after[address] == wanted, f"{name_of(address)} {after[address]:#x} after reset, expected {wanted:#x}"
    compare({address: before[address] for address in RING_WORDS},
            {address: after[address] for address in RING_WORDS}, "reset cleared the ring, a word")
    assert dut.irq.value == 0


# AW and W in either order, with gaps and held responses
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_regs_channel_skew(dut):
    env = await orc.make_env(dut, "test_regs_channel_skew", enable=False)
    rng = env.rng
    port = LitePort(env)
    targets = [orc.IRQ_ENABLE] + [orc.RING_BASE + 4 * rng.randrange(256) for _ in range(5)]
    values = {}
    for address in targets:
        values[address] = rng.getrandbits(32) if address != orc.IRQ_ENABLE else 0
        await env.write_ok(address, values[address])
    order = {"aw first": 0, "w first": 0, "together": 0}

    for round_number in range(60):
        address = targets[round_number % len(targets)]
        value = rng.getrandbits(32) if address != orc.IRQ_ENABLE else rng.randrange(64)
        aw_delay = rng.choice((0, 0, 1, 2, 3, 5, 9))
        w_delay = rng.choice((0, 0, 1, 2, 3, 5, 9))
        b_hold = rng.choice((0, 0, 1, 3, 7))
        other = targets[rng.randrange(len(targets))]
        read_at = rng.randrange(-1, 8)
        write = cocotb.start_soon(port.write(address, value, aw_delay=aw_delay, w_delay=w_delay, b_hold=b_hold))

        # a read of another or the same word is presented while the write's channels are still open
        read = None
        if read_at >= 0:
            if read_at:
                await ClockCycles(dut.clk, read_at)
            read = await port.read(other, r_hold=rng.choice((0, 0, 2, 5)))
        access = await write
        case = f"write of {value:#x} to {name_of(address)} with AW after {aw_delay}, W after {w_delay}, " \
               f"B held {b_hold}"
        assert access.response == 0, f"{case} answered {access.response}"
        key = "aw first" if access.aw_cycle < access.w_cycle else \
            "w first" if access.w_cycle < access.aw_cycle else "together"
        order[key] += 1
        if read is not None:
            assert read.response == 0, f"read of {name_of(other)} during the {case} answered {read.response}"
            allowed = {values[other]} | ({value} if other == address else set())
            assert read.data in allowed, \
                f"read of {name_of(other)} during the {case} gave {read.data:#x}, expected one of " \
                f"{sorted(hex(item) for item in allowed)}"
        values[address] = value
        seen = await env.read(address)
        assert seen == value, f"{case}: reads back {seen:#x}"

    # W ahead of AW and AW ahead of W across two back-to-back writes
    for first_delays, second_delays in (((0, 6), (0, 0)), ((6, 0), (0, 0)), ((0, 4), (4, 0)), ((4, 0), (0, 4))):
        words = [orc.RING_BASE + 4 * slot for slot in rng.sample(range(256), 2)]
        data = [rng.getrandbits(32) for _ in range(2)]
        results = [await port.write(words[0], data[0], aw_delay=first_delays[0], w_delay=first_delays[1]),
                   await port.write(words[1], data[1], aw_delay=second_delays[0], w_delay=second_delays[1])]
        assert [result.response for result in results] == [0, 0], f"back-to-back skewed writes answered {results}"
        for word, value in zip(words, data):
            assert await env.read(word) == value, f"back-to-back skewed write to {name_of(word)} was lost"
    dut._log.info("handshake order: %s", order)
    assert all(order.values()), f"a handshake order was never reached: {order}"


# many accesses in flight from the manager, with random pauses on all five channels
def pauses(rng, chance, longest):
    while True:
        if rng.random() < chance:
            for _ in range(rng.randint(1, longest)):
                yield True
        yield False


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_traffic(dut):
    env = await orc.make_env(dut, "test_regs_traffic", enable=False)
    rng = env.rng
    lite = env.lite
    words = [orc.RING_BASE + 4 * rng.randrange(256) for _ in range(12)] + [orc.IRQ_ENABLE]
    history = {address: [] for address in words}
    for address in words:
        await env.write_ok(address, 0)
    constants = {orc.ID: 0x4857_4F52, orc.VERSION: 0x0001_0000, orc.CAP: expected_cap(env), 0x038: 0, 0x3FC: 0,
                 0x800: 0, 0xA28: 0, 0xFFC: 0}
    log = LiteLog(dut)
    first_write, first_read = len(log.aw), len(log.ar)
    for channel, chance, longest in ((lite.write_if.aw_channel, 0.3, 6), (lite.write_if.w_channel, 0.3, 6),
                                     (lite.write_if.b_channel, 0.2, 4), (lite.read_if.ar_channel, 0.3, 5),
                                     (lite.read_if.r_channel, 0.2, 4)):
        channel.set_pause_generator(pauses(rng, chance, longest))

    pending = []
    writes = reads = 0
    counts = dict(write=0, narrow=0, read=0, constant=0)
    for _ in range(500):
        kind = rng.choices(("write", "narrow", "read", "constant", "wait"), (30, 8, 40, 10, 12))[0]
        if kind == "wait":
            await ClockCycles(dut.clk, rng.randrange(1, 12))
            continue
        counts[kind] += 1
        if kind == "constant":
            address = rng.choice(list(constants))
            if rng.random() < 0.5:
                pending.append(("read constant", address, reads, lite.init_read(address, 4), constants[address]))
                reads += 1
            else:
                pending.append(("write constant", address, writes, lite.init_write(address, rng.randbytes(4)), None))
                writes += 1
            continue
        address = rng.choice(words)
        if kind == "read":
            pending.append(("read", address, reads, lite.init_read(address, 4), None))
            reads += 1
        elif kind == "write":
            value = rng.getrandbits(32) if address != orc.IRQ_ENABLE else rng.randrange(64)
            history[address].append((writes, value))
            pending.append(("write", address, writes, lite.init_write(address, value.to_bytes(4, "little")), None))
            writes += 1
        else:
            offset = rng.randrange(4)
            length = rng.randint(1, 4 - offset - (offset == 0))
            pending.append(("narrow", address, writes, lite.init_write(address + offset, rng.randbytes(length)),
                            None))
            writes += 1
        if rng.random() < 0.3:
            await RisingEdge(dut.clk)

    for kind, address, _, event, _ in pending:
        await env.watch(event.wait(), 20_000, f"{kind} of {name_of(address)}")
    await ClockCycles(dut.clk, 2)
    log.stop()
    for channel in (lite.write_if.aw_channel, lite.write_if.w_channel, lite.write_if.b_channel,
                    lite.read_if.ar_channel, lite.read_if.r_channel):
        channel.clear_pause_generator()
        channel.pause = False
    assert (len(log.b) - first_write, len(log.r) - first_read) == (writes, reads), "handshakes and accesses differ"

    # a read sees the last write answered before its AR handshake or a write that overlaps it
    order = dict(aw_first=0, w_first=0, together=0)
    for number in range(writes):
        aw, w = log.aw[first_write + number], log.w[first_write + number]
        order["aw_first" if aw < w else "w_first" if w < aw else "together"] += 1
    for kind, address, number, event, wanted in pending:
        response = event.data.resp
        if kind in ("write", "write constant"):
            assert response == OKAY, f"{kind} to {name_of(address)} answered {response!r}"
        elif kind == "narrow":
            assert response == SLVERR, f"narrow write to {name_of(address)} answered {response!r}"
        else:
            value = int.from_bytes(event.data.data, "little")
            assert response == OKAY, f"{kind} of {name_of(address)} answered {response!r}"
            if kind == "read constant":
                assert value == wanted, f"read of {name_of(address)} gave {value:#x} under traffic"
                continue
            issued, answered = log.read(first_read + number)
            allowed = {0}
            overlapping = set()
            for write_number, written in history[address]:
                accepted, responded = log.write(first_write + write_number)
                if responded < issued:
                    allowed = {written}
                elif accepted <= answered:
                    overlapping.add(written)
            allowed |= overlapping
            assert value in allowed, \
                f"read of {name_of(address)} with AR at cycle {issued} and R at {answered} gave {value:#x}, " \
                f"expected one of {sorted(hex(item) for item in allowed)}"
    for address in words:
        last = history[address][-1][1] if history[address] else 0
        assert await env.read(address) == last, f"{name_of(address)} did not keep its last write"
    dut._log.info("accesses %s, write handshakes %s", counts, order)
    assert all(order.values()), f"a handshake order of AW and W was never reached: {order}"


# RING_TAIL against RING_DONE at every distance
async def stage(env, job):
    env._expect(job)
    job.index = env.tail
    await env.write_slot(job.index, job.descriptor.words(job.noise))
    env.tail = (env.tail + 1) % orc.RING_SLOTS
    env.live.append(job)
    env.submitted.append(job)
    env.handed_over += 1


async def tail_sweep(env, done, levels, high_bits, where):
    tail = await env.read(orc.RING_TAIL)
    for level in levels:
        handed = (tail - done) % 16
        for new in range(16):
            distance = (new - done) % 16
            accepted = distance >= handed
            if accepted and distance != handed:
                continue
            response = await env.write(orc.RING_TAIL, new | env.rng.choice(high_bits))
            wanted = OKAY if accepted else SLVERR
            assert response == wanted, \
                f"RING_TAIL write of {new} with RING_DONE {done} and RING_TAIL {tail} {where} answered " \
                f"{response!r}, expected {wanted!r}"
            seen = await env.read(orc.RING_TAIL)
            assert seen == tail, f"RING_TAIL {seen} after a write of {new} {where}, expected {tail}"
        if level is not None:
            tail = (done + level) % 16
            value = tail | env.rng.choice(high_bits)
            response = await env.write(orc.RING_TAIL, value)
            assert response == OKAY, f"RING_TAIL write of {value:#x} handing over {level} slots {where} " \
                                     f"answered {response!r}"
            assert await env.read(orc.RING_TAIL) == tail


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_tail_rule(dut):
    env = await orc.make_env(dut, "test_regs_tail_rule", enable=False)

    # only bits [3:0] name the slot, so bits above it are written as noise
    high_bits = (0, 0x10, 0x30, 0xFFFF_FFF0)
    for round_number, lead in enumerate((0, 9, 13)):
        if lead:
            await env.enable()
            await env.run([small_job(env, f"lead {round_number} {number}") for number in range(lead)])
            await env.wait_idle()
            await env.enable(False)
        done = await env.read(orc.RING_DONE)
        assert done == env.tail, f"RING_DONE {done} with {env.tail} slots handed over"
        jobs = [small_job(env, f"round {round_number} slot {number}") for number in range(15)]
        for job in jobs:
            await stage(env, job)
        await tail_sweep(env, done, (1, 2, 7, 14, 15, None), high_bits, "while idle")

        # jobs in flight with their records held, so RING_HEAD runs ahead of RING_DONE
        env.mem.set_latency(write=1500)
        await env.enable()

        async def fetched():
            while (await env.read(orc.RING_HEAD) - done) % 16 < 4:
                await ClockCycles(dut.clk, 4)
        await env.watch(fetched(), 4000, "four slots fetched")
        head = await env.read(orc.RING_HEAD)
        await tail_sweep(env, done, (None,), high_bits, f"with RING_HEAD at {head}")
        for address in (orc.RING_HEAD, orc.RING_DONE):
            before = await env.read(address)
            await env.write_ok(address, done)
            after = await env.read(address)
            assert after == before, f"{name_of(address)} {before} became {after} after a write of {done}"
        env.mem.set_latency(write=20)
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        await env.finish()
        await env.enable(False)


# an interrupt status clear meeting the event that sets the bit
def rejected_job(env, label):
    data, values = direct_stream(env.rng, 8, 32)
    return env.job(data, len(values), width=32, codec=3, label=label)


async def wait_for(env, condition, cycles, what):
    async def poll():
        while not condition():
            await RisingEdge(env.dut.clk)
    await env.watch(poll(), cycles, what)


async def clear_latency(env, port, log, bits):
    # cycles from the accepted IRQ_STATUS write to the fall of irq
    assert env.dut.irq.value == 1, "irq low before the clear that times it"
    await RisingEdge(env.dut.clk)
    access = await port.write(orc.IRQ_STATUS, bits)
    await ClockCycles(env.dut.clk, 10)
    fall = log.edge(access.accepted - 1, 0)
    assert fall is not None, "irq stayed high after IRQ_STATUS was cleared"
    return fall - access.accepted, access.accepted - access.start


async def record_race(env, port, log, kind, targets):
    dut = env.dut
    bits = orc.IRQ_GLOBAL_ERR if kind == "failed record" else orc.IRQ_RECORD | orc.IRQ_JOB_ERROR
    failing = set()
    env.mem.write_fault = lambda burst: DECERR if burst.ident == WID_RECORD and burst.address in failing else False
    bursts = []

    def on_write(burst, beats):
        if burst.ident == WID_RECORD:
            bursts.append(burst)
    env.mem.write_observers.append(on_write)
    env.mem.set_latency(write=300)
    await env.write_ok(orc.IRQ_ENABLE, bits)
    await env.write_ok(orc.IRQ_STATUS, 0x3F)
    await env.enable()

    def rejected(label):
        job = rejected_job(env, label)
        if kind == "failed record":
            failing.add(job.record_addr & ~0x3F)
        return job

    # set latency from the record B response, and where the B response falls after its burst
    job = rejected(f"{kind} timing")
    answered = len(log.record_b)
    await env.submit(job)
    await wait_for(env, lambda: len(log.record_b) > answered, 2000, "record B response")
    b_cycle = log.record_b[-1]
    await ClockCycles(dut.clk, 10)
    env.check(job)
    rise = log.edge(b_cycle - 1, 1)
    assert rise is not None, f"irq never rose after the {kind} with IRQ_ENABLE {bits:#x}"
    set_latency = rise - b_cycle
    b_after_due = b_cycle - bursts[-1].due
    clear, start_to_accept = await clear_latency(env, port, log, bits)
    dut._log.info("%s: irq %d cycles after the B response, %d after the clear", kind, set_latency, clear)

    # d is the cycle at which the set reaches the register less the cycle at which the clear does
    reached = []
    for target in targets:
        await env.write_ok(orc.IRQ_STATUS, 0x3F)
        job = rejected(f"{kind} race {target}")
        seen_bursts = len(bursts)
        answered = len(log.record_b)
        await env.submit(job)
        await wait_for(env, lambda: len(bursts) > seen_bursts, 2000, "record write")
        predicted = bursts[-1].due + b_after_due
        start = predicted + set_latency - clear - target - start_to_accept
        assert start > cycle_now() + 2, f"record B response due too early for target {target}"
        await ClockCycles(dut.clk, start - cycle_now())
        access = await port.write(orc.IRQ_STATUS, bits)
        await wait_for(env, lambda: len(log.record_b) > answered, 2000, "record B response")
        await ClockCycles(dut.clk, 10)
        delta = log.record_b[-1] + set_latency - access.accepted - clear
        status = await env.read(orc.IRQ_STATUS) & bits
        wanted = bits if delta >= 0 else 0
        reached.append((delta, status))
        assert status == wanted, \
            f"{kind}: IRQ_STATUS clear accepted at cycle {access.accepted}, record B response at " \
            f"{log.record_b[-1]}, set {delta} cycles after the clear at the register: IRQ_STATUS bits " \
            f"{status:#x}, expected {wanted:#x}"
        assert dut.irq.value == int(bool(wanted)), f"{kind}: irq {dut.irq.value} with IRQ_STATUS {status:#x}"
        env.check(job)
    env.mem.write_fault = None
    env.mem.write_observers.remove(on_write)
    env.mem.set_latency(write=20)
    await env.wait_idle()
    dut._log.info("%s race: (set minus clear, bits) %s", kind, reached)
    offsets = {delta for delta, _ in reached}
    assert {-1, 0, 1} <= offsets, f"{kind}: the sweep reached only {sorted(offsets)} cycles between set and clear"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_irq_clear_race(dut):
    env = await orc.make_env(dut, "test_regs_irq_clear_race", enable=False)
    port = LitePort(env)
    log = LiteLog(dut)
    await record_race(env, port, log, "error record", range(-4, 5))
    await record_race(env, port, log, "failed record", range(-4, 5))

    # an ignored abort and the clear queued together in the manager, so their writes follow closely
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_ABORT_IGNORED)
    await env.write_ok(orc.IRQ_STATUS, 0x3F)
    await RisingEdge(dut.clk)
    access = await port.write(orc.ABORT, 5)
    await ClockCycles(dut.clk, 10)
    rise = log.edge(access.accepted - 1, 1)
    assert rise is not None, "irq never rose after an ignored abort"
    set_latency = rise - access.accepted
    clear, _ = await clear_latency(env, port, log, orc.IRQ_ABORT_IGNORED)
    reached = []
    for gap in range(6):
        await env.write_ok(orc.IRQ_STATUS, 0x3F)
        first = len(log.b)
        events = [env.lite.init_write(orc.ABORT, ((gap + 7) % 16).to_bytes(4, "little"))]
        if gap:
            await ClockCycles(dut.clk, gap)
        events.append(env.lite.init_write(orc.IRQ_STATUS, orc.IRQ_ABORT_IGNORED.to_bytes(4, "little")))
        for event in events:
            await env.watch(event.wait(), orc.REGISTER_TIMEOUT, "abort and clear writes")
        await ClockCycles(dut.clk, 10)
        abort, cleared = log.write(first)[0], log.write(first + 1)[0]
        delta = abort + set_latency - cleared - clear
        status = await env.read(orc.IRQ_STATUS)
        wanted = orc.IRQ_ABORT_IGNORED if delta >= 0 else 0
        reached.append((delta, status))
        assert status == wanted, f"ignored abort accepted at {abort}, clear at {cleared}, set {delta} cycles " \
                                 f"after the clear: IRQ_STATUS {status:#x}, expected {wanted:#x}"
    dut._log.info("ignored abort race: (set minus clear, bits) %s", reached)
    log.stop()


# a ring word write meeting the record B response that hands its slot back
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_ring_handback(dut):
    env = await orc.make_env(dut, "test_regs_ring_handback")
    port = LitePort(env)
    log = LiteLog(dut)
    bursts = []
    env.mem.write_observers.append(lambda burst, beats: bursts.append(burst) if burst.ident == WID_RECORD else None)
    env.mem.set_latency(write=300)

    # where the record B response falls after its burst, and how long the port takes a write
    job = rejected_job(env, "handback timing")
    await env.submit(job)
    await wait_for(env, lambda: log.record_b, 2000, "record B response")
    b_after_due = log.record_b[-1] - bursts[-1].due
    await env.wait_idle()
    env.check(job)
    await RisingEdge(dut.clk)
    access = await port.write(orc.RING_BASE + 4 * 11, 0)
    start_to_accept = access.accepted - access.start

    results = []
    for offset in range(-4, 8):
        job = rejected_job(env, f"handback {offset}")
        seen_bursts = len(bursts)
        answered = len(log.record_b)
        await env.submit(job)
        word = orc.RING_BASE + 64 * job.index + 4 * 11
        old = await env.read(word)
        await wait_for(env, lambda: len(bursts) > seen_bursts, 2000, "record write")
        start = bursts[-1].due + b_after_due + offset - start_to_accept
        assert start > cycle_now() + 2, f"record B response due too early for offset {offset}"
        await ClockCycles(dut.clk, start - cycle_now())
        value = env.rng.getrandbits(32)
        access = await port.write(word, value)
        await wait_for(env, lambda: len(log.record_b) > answered, 2000, "record B response")
        await env.wait_idle()
        env.check(job)
        position = access.accepted - log.record_b[-1]
        seen = await env.read(word)
        case = f"write to ring slot {job.index} word 11 accepted {position} cycles after its record B response"
        results.append((position, access.response))
        if access.response == 0:
            assert seen == value, f"{case} answered OKAY, word {seen:#x}, written {value:#x}"
            assert position >= 0, f"{case} answered OKAY while the slot still belonged to the block"
        else:
            assert access.response == 2, f"{case} answered {access.response}"
            assert seen == old, f"{case} answered SLVERR and changed the word from {old:#x} to {seen:#x}"
    dut._log.info("handback: (write minus record B response, response) %s", sorted(results))
    responses = [response for _, response in sorted(results)]
    assert responses == sorted(responses, reverse=True), f"refused and taken writes interleave: {sorted(results)}"
    assert {0, 2} <= set(responses), f"the sweep reached one response only: {sorted(results)}"
    log.stop()


# with the ring full, a RING_TAIL write handing over the sixteenth slot meets the handback of the first
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_tail_at_handback(dut):
    env = await orc.make_env(dut, "test_regs_tail_at_handback", enable=False)
    port = LitePort(env)
    log = LiteLog(dut)
    bursts = []
    env.mem.write_observers.append(lambda burst, beats: bursts.append(burst) if burst.ident == WID_RECORD else None)
    env.mem.set_latency(write=300)
    b_after_due = start_to_accept = None

    results = []
    for offset in [None] + list(range(-4, 6)):
        done = await env.read(orc.RING_DONE)
        jobs = [rejected_job(env, f"handback {offset} slot {number}") for number in range(16)]
        for job in jobs[:15]:
            await stage(env, job)
        await env.hand_over()
        await stage(env, jobs[15])
        seen_bursts = len(bursts)
        answered = len(log.record_b)
        await env.enable()
        await wait_for(env, lambda: len(bursts) > seen_bursts, 2000, "first record write")
        if offset is None:
            # timing round: the B response after its burst, and the port's time to take a write
            await wait_for(env, lambda: len(log.record_b) > answered, 2000, "first record B response")
            b_after_due = log.record_b[answered] - bursts[seen_bursts].due
            await RisingEdge(dut.clk)
            access = await port.write(orc.IRQ_ENABLE, 0)
            start_to_accept = access.accepted - access.start
            access = await port.write(orc.RING_TAIL, env.tail)
        else:
            start = bursts[seen_bursts].due + b_after_due + offset - start_to_accept
            assert start > cycle_now() + 2, f"record B response due too early for offset {offset}"
            await ClockCycles(dut.clk, start - cycle_now())
            access = await port.write(orc.RING_TAIL | env.rng.choice((0, 0x10)), env.tail)
            await wait_for(env, lambda: len(log.record_b) > answered, 2000, "first record B response")
            position = access.accepted - log.record_b[answered]
            results.append((position, access.response))
            case = f"RING_TAIL write of {env.tail} with RING_DONE {done} accepted {position} cycles after the " \
                   f"record B response of ring {done}"
            assert access.response in (0, 2), f"{case} answered {access.response}"
            assert access.response == 2 or position >= 0, f"{case} answered OKAY with the ring full"
        if access.response != 0:
            await ClockCycles(dut.clk, 4)
            await env.hand_over()
        for job in jobs:
            await env.wait_job(job)
            env.check(job)
        await env.finish()
        await env.enable(False)
    dut._log.info("tail at handback: (write minus record B response, response) %s", sorted(results))
    responses = [response for _, response in sorted(results)]
    assert responses == sorted(responses, reverse=True), f"refused and taken writes interleave: {sorted(results)}"
    assert {0, 2} <= set(responses), f"the sweep reached one response only: {sorted(results)}"
    log.stop()

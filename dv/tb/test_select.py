import os
import random
import zlib

import cocotb
from orcmodel import Err, Mode, Op, rlev2

import orc_env as orc
from orc_env import WID_BITMAP, WID_OUTPUT
from orc_mem import BEAT_BYTES, PAGE_BYTES
from orc_stim import bounds, mixed_stream

WIDTHS = (8, 16, 32, 64)
LANES = 16
LANE_MASK = (1 << LANES) - 1
BURST_BYTES = 32 * BEAT_BYTES
# descriptor words whose low six bits the block ignores
ADDRESS_WORDS = (6, 7, 8, 9)


def require_filter(env):
    assert env.flt_enable and orc.FILTER_BUILT, "the selection tests need a build with the filter"


# SELECT_SEED gives other cases and memory timings for extra runs
async def select_env(dut, name, enable=True, latency=None, stall=None):
    extra = os.environ.get("SELECT_SEED")
    seed = None if extra is None else int(extra) ^ zlib.crc32(name.encode())
    env = orc.OrcEnv(dut, name, seed=seed)
    await env.start()
    require_filter(env)
    latency = latency or {}
    stall = stall or {}
    if extra is not None:
        timing = random.Random(seed)
        latency = dict(read=timing.choice((4, 40, 150)), read_jitter=timing.choice((0, 60, 300)),
                       write=timing.choice((4, 30, 300)), write_jitter=timing.choice((0, 50, 300)))
        chance = timing.choice((0.0, 0.1, 0.3))
        stall = dict(ar=chance, r=chance, aw=chance, w=chance, b=chance)
        env.mem.read_interleave = timing.random() < 0.5
    env.mem.set_latency(**latency)
    if stall:
        env.mem.set_stall(**stall)
    dut._log.info("seed %d, read latency %d + %d, write latency %d + %d, stalls %s", env.seed, env.mem.read_latency,
                  env.mem.read_jitter, env.mem.write_latency, env.mem.write_jitter, stall)
    if enable:
        await env.enable()
    return env


def expect(job, code=Err.NONE):
    codes = set().union(*(outcome.codes for outcome in job.expected.outcomes))
    assert code in codes, f"model gives {job.expected.outcomes} for '{job.label}', the test meant {Err(code).name}"


def bitmap_of(flags, padding=0):
    out = bytearray((len(flags) + 7) // 8)
    for row, flag in enumerate(flags):
        if flag:
            out[row >> 3] |= 1 << (row & 7)
    if len(flags) % 8:
        out[-1] |= padding & (0xFF << len(flags) % 8) & 0xFF
    return bytes(out)


def flags_of(masks):
    return [bool(mask >> lane & 1) for mask in masks for lane in range(LANES)]


def direct_runs(values, signed):
    encoder = rlev2.Encoder(signed)
    for start in range(0, len(values), rlev2.RUN_MAX):
        encoder.direct(values[start:start + rlev2.RUN_MAX])
    return bytes(encoder.data)


def address_noise(rng):
    # random low bits in the four address words
    noise = 0
    for word in ADDRESS_WORDS:
        noise |= rng.getrandbits(6) << 32 * word
    return noise


class Bands:
    # a width's range cut into a middle band that the predicate keeps and the two sides it drops
    def __init__(self, width, signed):
        self.low, self.high = bounds(width, signed)
        quarter = (self.high - self.low) // 4
        self.inner_low = self.low + quarter
        self.inner_high = self.high - quarter

    def value(self, rng, inside):
        if inside:
            return rng.choice((self.inner_low, self.inner_high, rng.randint(self.inner_low, self.inner_high)))
        below = rng.choice((self.low, self.inner_low - 1, rng.randint(self.low, self.inner_low - 1)))
        above = rng.choice((self.high, self.inner_high + 1, rng.randint(self.inner_high + 1, self.high)))
        return rng.choice((below, above))

    def predicate(self, form):
        if form == 0:
            return dict(op_a=Op.GE, bound_a=self.inner_low, op_b=Op.LE, bound_b=self.inner_high)
        return dict(op_a=Op.LT, bound_a=self.inner_high + 1, op_b=Op.GT, bound_b=self.inner_low - 1)


class StrobeLog:
    # every strobe of the output and bitmap-out writes, ORed per beat, so that the bytes a done job
    # wrote can be compared with exactly the bytes of its result
    def __init__(self, env):
        self.beats = {WID_OUTPUT: {}, WID_BITMAP: {}}
        env.mem.write_observers.append(self.on_write)

    def on_write(self, burst, beats):
        seen = self.beats.get(burst.ident)
        if seen is None:
            return
        for address, _, strobe in beats:
            seen[address] = seen.get(address, 0) | strobe

    def check(self, job):
        assert job.expected.status == orc.STATUS_DONE, f"'{job.label}' is not a done job"
        results = ((WID_OUTPUT, job.expected.out_bytes), (WID_BITMAP, job.expected.bmo_bytes))
        for ident, length in results:
            window = job.windows.get(ident)
            if window is None:
                continue
            name = "output" if ident == WID_OUTPUT else "bitmap-out"
            first = window.address // BEAT_BYTES * BEAT_BYTES - BEAT_BYTES
            last = -(-(window.address + window.length) // BEAT_BYTES) * BEAT_BYTES + BEAT_BYTES
            for beat in range(first, last, BEAT_BYTES):
                low = max(0, window.address - beat)
                high = min(BEAT_BYTES, window.address + length - beat)
                want = ((1 << high) - (1 << low)) if low < high else 0
                seen = self.beats[ident].get(beat, 0)
                assert seen == want, (
                    f"'{job.label}' (ring {job.index}) {name} beat {beat:#x}: strobes {seen:#018x}, "
                    f"the {length} result bytes from {window.address:#x} give {want:#018x}")


async def run_checked(env, checks):
    # checks pairs each job with the rows the test means it to select, or None
    log = StrobeLog(env)
    await env.run([job for job, _ in checks])
    for job, rows in checks:
        expect(job)
        log.check(job)
        if rows is not None:
            assert job.expected.rows == rows, \
                f"'{job.label}' selects {job.expected.rows} rows, the test meant {rows}"
    await env.finish()


def lane_pairs(rng):
    # predicate and bitmap masks of one 16-lane group: every mask against its inverse and itself,
    # and every pair of the regular masks
    regular = [0x0000, LANE_MASK, 0x5555, 0xAAAA, 0x00FF, 0xFF00, 0x0F0F, 0xF0F0, 0x8001, 0x7FFE]
    masks = regular + [1 << lane for lane in range(LANES)] + [LANE_MASK ^ 1 << lane for lane in range(LANES)]
    masks += [rng.getrandbits(LANES) for _ in range(6)]
    pairs = []
    for position, mask in enumerate(masks):
        pairs += [(mask, LANE_MASK ^ mask), (mask, mask), (mask, masks[(position + 7) % len(masks)])]
    pairs += [(mask, other) for mask in regular for other in regular]
    rng.shuffle(pairs)
    return pairs


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_lane_patterns(dut):
    env = await select_env(dut, "test_select_lane_patterns", latency=dict(write=30, write_jitter=60),
                           stall=dict(r=0.1, w=0.2, b=0.1))
    rng = env.rng
    checks = []
    for width in WIDTHS:
        for signed in (False, True):
            bands = Bands(width, signed)
            pairs = lane_pairs(rng)
            kept = flags_of(mask for mask, _ in pairs)
            marked = flags_of(mask for _, mask in pairs)

            # a short repeat of kept and marked rows ahead of the groups moves them off the lanes
            lead = 7 if signed else 0
            values = [bands.inner_low] * lead + [bands.value(rng, keep) for keep in kept]
            kept = [True] * lead + kept
            marked = [True] * lead + marked
            encoder = rlev2.Encoder(signed)
            if lead:
                encoder.short_repeat(bands.inner_low, lead)
            for start in range(lead, len(values), rlev2.RUN_MAX):
                encoder.direct(values[start:start + rlev2.RUN_MAX])
            stream = bytes(encoder.data)
            count = len(values)
            both = [keep and mark for keep, mark in zip(kept, marked)]
            kind = f"w{width} {'signed' if signed else 'unsigned'}"
            bitmap_in = bitmap_of(marked, padding=0xFF)
            predicate = bands.predicate(int(signed))
            cases = [(Mode.PRED_BITMAP, both, "predicate and bitmap")]
            if width in (8, 64):
                cases += [(Mode.PRED, kept, "predicate"), (Mode.BITMAP, marked, "bitmap")]
            for mode, chosen, name in cases:
                bitmap = dict(bitmap_in=bitmap_in) if mode != Mode.PRED else {}
                job = env.job(stream, count, width=width, signed=signed, mode=mode, bmo_enable=True, **bitmap,
                              **predicate, label=f"{kind} {name}, {len(pairs)} lane groups")
                checks.append((job, sum(chosen)))
    await run_checked(env, checks)


def fill_patterns(count):
    return {
        "all ones": [True] * count,
        "all zeros": [False] * count,
        "0x55": [row % 2 == 0 for row in range(count)],
        "0xaa": [row % 2 == 1 for row in range(count)],
        "first row": [row == 0 for row in range(count)],
        "last row": [row == count - 1 for row in range(count)],
    }


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_bitmap_fills(dut):
    env = await select_env(dut, "test_select_bitmap_fills", latency=dict(read=20, read_jitter=80),
                           stall=dict(ar=0.1, r=0.2))
    rng = env.rng
    checks = []
    for width in WIDTHS:
        for count_number, count in enumerate((1, 9, 513, 4096 + 7)):
            signed = (count_number + width // 8) % 2 == 1
            data, values = mixed_stream(rng, count, width, signed)
            middle = sorted(values)[count // 2]
            for number, (name, flags) in enumerate(fill_patterns(count).items()):
                # the padding of the last byte and the bytes past the window are set, the old
                # bitmap-out bytes as well
                bitmap_in = bitmap_of(flags, padding=0xFF) + bytes([0xFF]) * BEAT_BYTES
                length = (count + 7) // 8
                bitmap_out = env.allocate(length + 2 * BEAT_BYTES)
                env.mem.memory.write(bitmap_out, bytes([0xFF]) * (length + 2 * BEAT_BYTES))
                mode = Mode.BITMAP if (number + count_number) % 2 else Mode.PRED_BITMAP
                predicate = dict(op_a=Op.LE, bound_a=middle, op_b=Op.GE, bound_b=bounds(width, signed)[0])
                chosen = [flag and (mode == Mode.BITMAP or value <= middle) for flag, value in zip(flags, values)]
                job = env.job(data, count, width=width, signed=signed, mode=mode, bitmap_in=bitmap_in,
                              bmo_addr=bitmap_out, **predicate, label=f"w{width} x{count} {mode.name} {name}")
                checks.append((job, sum(chosen)))
    await run_checked(env, checks)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_sparse(dut):
    env = await select_env(dut, "test_select_sparse",
                           latency=dict(read=20, read_jitter=20, write=20, write_jitter=60))
    rng = env.rng
    checks = []
    for width in WIDTHS:
        per_beat = BEAT_BYTES * 8 // width
        count = 6 * per_beat + 5
        signed = width in (16, 64)
        data, values = mixed_stream(rng, count, width, signed)

        # one row of every beat's worth of values, and of every lane group, at its first and last place
        for period in (per_beat, LANES):
            for place in (0, period - 1):
                flags = [row % period == place for row in range(count)]
                job = env.job(data, count, width=width, signed=signed, mode=Mode.BITMAP,
                              bitmap_in=bitmap_of(flags, padding=0xFF),
                              label=f"w{width} row {place} of every {period}")
                checks.append((job, sum(flags)))

        # the predicate keeps only the first or only the last row, with the bitmap written
        low, high = bounds(width, signed)
        for place in (0, count - 1):
            picked = [low + 1 + (value - low) % (high - low - 1) for value in values]
            picked[place] = high if place else low
            stream = direct_runs(picked, signed)
            op = Op.GE if place else Op.LE
            bound = high if place else low
            job = env.job(stream, count, width=width, signed=signed, mode=Mode.PRED, op_a=op, bound_a=bound,
                          op_b=Op.EQ, bound_b=bound, bmo_enable=True,
                          label=f"w{width} predicate keeps row {place} only")
            checks.append((job, 1))
    await run_checked(env, checks)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_address_low_bits(dut):
    env = await select_env(dut, "test_select_address_low_bits")
    rng = env.rng
    checks = []
    for width in WIDTHS:
        per_beat = BEAT_BYTES * 8 // width
        for offset in range(BEAT_BYTES):
            # the output address word carries each low-bit value, and the block writes from the beat start
            count = 2 * per_beat + (7 * offset) % per_beat + 1
            signed = offset % 3 == 0
            data, values = mixed_stream(rng, count, width, signed)
            mode = Mode(offset % 4)
            noise = address_noise(rng) & ~(0x3F << 32 * 6) | offset << 32 * 6
            fields = dict(op_a=Op.NE, bound_a=values[offset % count], op_b=Op.GE, bound_b=bounds(width, signed)[0])
            job = env.job(data, count, width=width, signed=signed, mode=mode, bmo_enable=offset % 8 < 4,
                          capacity=count * width // 8 + offset, noise=noise, **fields,
                          label=f"w{width} output address low bits {offset} {mode.name}")
            checks.append((job, None))
    await run_checked(env, checks)


def end_counts(edge, value_bytes):
    # selected counts whose output ends one value short of an edge, on it and one value past
    on = edge // value_bytes
    return ((on - 1, "one value short of"), (on, "on"), (on + 1, "one value past"))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_output_ends(dut):
    env = await select_env(dut, "test_select_output_ends", latency=dict(write=40, write_jitter=80),
                           stall=dict(aw=0.2, w=0.2))
    rng = env.rng
    checks = []
    for width in WIDTHS:
        value_bytes = width // 8
        signed = width in (8, 32)
        low, high = bounds(width, signed)
        # a beat, a burst and a page, the burst placed so that it ends on a page
        for edge, start in ((BEAT_BYTES, 0), (BURST_BYTES, PAGE_BYTES - BURST_BYTES), (PAGE_BYTES, 0)):
            for rows, where in end_counts(edge, value_bytes):
                for mode in (Mode.NONE, Mode.PRED, Mode.BITMAP):
                    # the filter modes drop a quarter of their rows, the predicate by value
                    count = rows if mode == Mode.NONE else rows + rows // 3
                    dropped = set(rng.sample(range(count), count - rows))
                    flags = [row not in dropped for row in range(count)]
                    values = [rng.randint(low, high - 1) if flag else high for flag in flags]
                    stream = direct_runs(values, signed)
                    bitmap = dict(bitmap_in=bitmap_of(flags)) if mode == Mode.BITMAP else {}
                    spare = rng.choice((0, 1, value_bytes, BEAT_BYTES - 1))
                    page = env.allocate(edge + 2 * PAGE_BYTES, align=PAGE_BYTES)
                    job = env.job(stream, count, width=width, signed=signed, mode=mode, op_a=Op.LT, bound_a=high,
                                  op_b=Op.GE, bound_b=low, out_addr=page + start, **bitmap,
                                  capacity=rows * value_bytes + spare,
                                  label=f"w{width} {mode.name} {rows} rows end {where} {edge} bytes, "
                                        f"{spare} spare")
                    checks.append((job, rows))
    await run_checked(env, checks)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_slot_reuse(dut):
    env = await select_env(dut, "test_select_slot_reuse", enable=False,
                           latency=dict(read=20, read_jitter=40, write=20, write_jitter=200))
    log = StrobeLog(env)
    rng = env.rng

    # seven settings in turn over four job slots, so each slot takes a new width and mode every time
    settings = [(8, False, Mode.PRED_BITMAP, False), (64, True, Mode.NONE, False), (16, True, Mode.BITMAP, True),
                (32, False, Mode.PRED, True), (64, False, Mode.PRED_BITMAP, True), (8, True, Mode.PRED, False),
                (16, False, Mode.NONE, True)]
    jobs = []
    for number in range(28):
        width, signed, mode, enable = settings[number % len(settings)]
        count = rng.choice((1, 17, 100, 513, 1500))
        data, values = mixed_stream(rng, count, width, signed)
        ordered = sorted(values)
        op_a, op_b = rng.sample(list(Op), 2)
        jobs.append(env.job(data, count, width=width, signed=signed, mode=mode, bmo_enable=enable,
                            op_a=op_a, bound_a=ordered[len(values) // 3], op_b=op_b, bound_b=ordered[-1],
                            noise=address_noise(rng),
                            label=f"job {number} w{width} {'signed' if signed else 'unsigned'} {mode.name} "
                                  f"{op_a.name} {op_b.name}"))

    # the first fourteen wait in the ring and start back to back, the rest follow as records come
    await env.submit_all(jobs[:14])
    await env.enable()
    for job in jobs[14:]:
        await env.submit(job)
    for job in jobs:
        await env.wait_job(job)
        env.check(job)
        expect(job)
        log.check(job)
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_select_unselected_too_wide(dut):
    env = await select_env(dut, "test_select_unselected_too_wide")
    rng = env.rng
    jobs = []
    for width in (8, 16, 32):
        for signed in (False, True):
            low, high = bounds(width, signed)
            wide = high + 1 if rng.random() < 0.5 or not signed else low - 1
            values = [rng.randint(low, high) for _ in range(100)]
            place = rng.randrange(20, 80)
            values[place] = wide
            stream = direct_runs(values[:place - 3], signed) + direct_runs(values[place - 3:], signed)
            flags = [row != place for row in range(100)]
            for mode in (Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP):
                # the predicate drops the wide value, and so does the bitmap
                op = Op.LE if wide > high else Op.GE
                bound = high if wide > high else low
                bitmap = dict(bitmap_in=bitmap_of(flags)) if mode != Mode.PRED else {}
                jobs.append(env.job(stream, 100, width=width, signed=signed, mode=mode, op_a=op, bound_a=bound,
                                    op_b=Op.NE, bound_b=wide, bmo_enable=True, **bitmap,
                                    label=f"w{width} {'signed' if signed else 'unsigned'} {mode.name} "
                                          f"unselected {wide} at row {place}"))
    await env.run(jobs)
    for job in jobs:
        expect(job, Err.DEC_WIDTH)
    await env.finish()

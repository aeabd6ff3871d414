import os
import random

import cocotb

from flt_env import BEAT, LANES, PAGE, ROWS_PER_BEAT, Harness, make_job, random_values, value_range
from orcmodel import Mode, Op
from orcmodel.rlev2 import MASK64

SEED = int(os.environ.get("FLT_SEED", "1"))
WIDTHS = range(4)
SPLITS = ("random", "full", "runs", "ones")


def pass_all(signed):
    # an operator and bound that every value meets
    return Op.GE, -(1 << 63) if signed else 0


def random_predicate(rng, values, width, signed):
    low, high = value_range(width, signed)
    picks = values + [low, high]
    return dict(op_a=rng.choice(list(Op)), bound_a=rng.choice(picks), op_b=rng.choice(list(Op)),
                bound_b=rng.choice(picks))


def rows_to_bitmap(rows):
    # row r is bit r mod 8 of byte r / 8
    bitmap = bytearray((len(rows) + 7) // 8)
    for row, marked in enumerate(rows):
        bitmap[row >> 3] |= int(marked) << (row & 7)
    return bytes(bitmap)


def random_bitmap(rng, count, density=None):
    density = rng.choice((0.05, 0.5, 0.95)) if density is None else density
    return rows_to_bitmap([rng.random() < density for _ in range(count)])


def random_job(rng, name, count=None, width=None, signed=None, mode=None, split=None, **extra):
    width = rng.choice(WIDTHS) if width is None else width
    signed = rng.random() < 0.5 if signed is None else signed
    mode = rng.choice(list(Mode)) if mode is None else mode
    count = rng.choice((rng.randint(0, 40), rng.randint(1, 700), rng.randint(500, 2000))) if count is None else count
    values = random_values(rng, count, width, signed)
    settings = dict(width=width, signed=signed, mode=mode, split=split or rng.choice(SPLITS[:3]))
    if mode in (Mode.PRED, Mode.PRED_BITMAP):
        settings.update(random_predicate(rng, values, width, signed))
        settings["bmo"] = rng.random() < 0.5
    if mode in (Mode.BITMAP, Mode.PRED_BITMAP):
        settings["bitmap"] = random_bitmap(rng, count)
        settings["bmi_addr"] = rng.choice((0x1234_0000, 0x5_6789_0000 + PAGE - BEAT * rng.randint(1, 20)))
    settings.update(extra)
    return make_job(rng, values, name=name, **settings)


async def run_jobs(dut, rng, jobs, label, **timing):
    harness = Harness(dut, rng, **timing)
    await harness.reset()
    for job in jobs:
        harness.add(job)
    cycles = await harness.run()
    killed = sum(job.killed for job in jobs)
    dut._log.info("%s: %d jobs (%d killed), %d output and %d bitmap beats, %d dropped, in %d cycles", label,
                  len(jobs), killed, harness.ob_taken, harness.bb_taken, harness.dropped, cycles)
    return harness


@cocotb.test()
async def test_filter_modes(dut):
    """Each filter mode at every width, signed and unsigned, with and without bitmap-out."""
    rng = random.Random(SEED)
    jobs = []
    for width in WIDTHS:
        for signed in (False, True):
            for mode in Mode:
                for bmo in ((False, True) if mode == Mode.PRED else (mode == Mode.PRED_BITMAP,)):
                    jobs.append(random_job(rng, f"modes {len(jobs)}", width=width, signed=signed, mode=mode,
                                           bmo=bmo, count=rng.randint(1, 600)))
    await run_jobs(dut, rng, jobs, "filter modes")


def bound_edges(width, signed, rng):
    # the range of the width, a step past it, the 64-bit extremes and bounds that alias a value
    low, high = value_range(width, signed)
    bits = 8 << width
    edges = [low, low + 1, (low + high) // 2, high - 1, high]
    domain = (-(1 << 63), (1 << 63) - 1) if signed else (0, MASK64)
    edges += [edge for edge in (low - 1, high + 1) if domain[0] <= edge <= domain[1]]
    edges += list(domain) + ([-1, 0] if signed else [1 << 63, (1 << 63) - 1])
    if bits < 64:
        edges.append(rng.randint(low, high) ^ (1 << rng.randint(bits, 62)))
    return sorted(set(edges))


def edge_values(rng, width, signed):
    low, high = value_range(width, signed)
    values = [low, low + 1, low + 2, high - 2, high - 1, high, (low + high) // 2, (low + high) // 2 + 1]
    if signed:
        values += [-1, 0, 1]
    values += random_values(rng, 12, width, signed)
    rng.shuffle(values)
    return values


@cocotb.test()
async def test_predicate_bounds(dut):
    """Every operator at the edges of each width, equal bounds and crossed bounds."""
    rng = random.Random(SEED + 1)
    jobs = []

    def add(values, width, signed, op_a, bound_a, op_b, bound_b, bmo=None):
        jobs.append(make_job(rng, values, width=width, signed=signed, mode=Mode.PRED, op_a=op_a,
                             bound_a=bound_a, op_b=op_b, bound_b=bound_b,
                             bmo=rng.random() < 0.5 if bmo is None else bmo, split="random",
                             name=f"bounds {len(jobs)}"))

    for width in WIDTHS:
        for signed in (False, True):
            low, high = value_range(width, signed)
            edges = bound_edges(width, signed, rng)
            values = edge_values(rng, width, signed)
            op_pass, bound_pass = pass_all(signed)

            # one operator at a time against every edge, as A and as B
            for op in Op:
                for edge in edges:
                    if rng.random() < 0.5:
                        add(values, width, signed, op, edge, op_pass, bound_pass)
                    else:
                        add(values, width, signed, op_pass, bound_pass, op, edge)

            # equal bounds, every operator pair
            for op_a in Op:
                for op_b in Op:
                    bound = rng.choice(edges)
                    add(values, width, signed, op_a, bound, op_b, bound)

            # crossed bounds select nothing, the same bounds in order select the rows between
            inner = (low + 1, high - 1)
            for op_a, op_b in ((Op.GE, Op.LE), (Op.GT, Op.LT), (Op.GE, Op.LT), (Op.GT, Op.LE)):
                add(values, width, signed, op_a, inner[1], op_b, inner[0], bmo=True)
                add(values, width, signed, op_a, inner[0], op_b, inner[1], bmo=True)
    await run_jobs(dut, rng, jobs, "predicate bounds", valid=0.95, ob_ready=0.95, bb_ready=0.95)


def pattern_bitmap(pattern, count, rng):
    size = (count + 7) // 8
    if pattern == "ones":
        return bytes([0xFF] * size)
    if pattern == "none":
        return bytes(size)
    if pattern == "even":
        return bytes([0x55] * size)
    if pattern == "odd":
        return bytes([0xAA] * size)
    rows = [False] * count
    if pattern == "first":
        rows[0] = True
    elif pattern == "last":
        rows[-1] = True
    elif pattern == "edges":
        # the first and last row of every 64-row word and 512-row beat
        for row in range(count):
            rows[row] = row % 64 in (0, 63) or row % 512 in (0, 511)
    elif pattern == "sparse":
        rows = [rng.random() < 0.02 for _ in range(count)]
    else:
        rows = [rng.random() < 0.6 for _ in range(count)]
    return rows_to_bitmap(rows)


@cocotb.test()
async def test_bitmap_patterns(dut):
    """Bitmap-in patterns over counts around words, beats and pages, windows across a 4 KiB page."""
    rng = random.Random(SEED + 2)
    jobs = []
    counts = (1, 7, 8, 9, 16, 17, 63, 64, 65, 511, 512, 513, 1000, 1025, 4103)
    patterns = ("ones", "none", "even", "odd", "first", "last", "edges", "sparse", "dense")
    for pattern in patterns:
        for count in counts:
            width = rng.choice(WIDTHS)
            signed = rng.random() < 0.5
            values = random_values(rng, count, width, signed)
            mode = rng.choice((Mode.BITMAP, Mode.PRED_BITMAP))
            op_pass, bound_pass = pass_all(signed)
            settings = dict(op_a=op_pass, bound_a=bound_pass, op_b=op_pass, bound_b=bound_pass)
            if rng.random() < 0.5:
                settings.update(op_a=Op.NE, bound_a=rng.choice(values))
            # the window starts a few beats short of a page end, or on a page
            bmi_addr = 0x7_0000_0000 + PAGE * rng.randint(1, 50) - BEAT * rng.choice((0, 1, 3, 15, 17))
            jobs.append(make_job(rng, values, width=width, signed=signed, mode=mode,
                                 bitmap=pattern_bitmap(pattern, count, rng), bmi_addr=bmi_addr,
                                 split=rng.choice(SPLITS), name=f"bitmap {pattern} {count}", **settings))
    await run_jobs(dut, rng, jobs, "bitmap patterns", latency=(3, 60))


@cocotb.test()
async def test_bitmap_slow_reads(dut):
    """Bitmap-in beats that trickle in, so tokens wait on the beat ahead and meet its arrival."""
    rng = random.Random(SEED + 9)
    jobs = []
    for n in range(12):
        count = rng.randint(1500, 5000)
        width = rng.choice(WIDTHS)
        signed = rng.random() < 0.5
        values = random_values(rng, count, width, signed)
        mode = rng.choice((Mode.BITMAP, Mode.PRED_BITMAP))
        op_pass, bound_pass = pass_all(signed)
        jobs.append(make_job(rng, values, width=width, signed=signed, mode=mode, op_a=op_pass, bound_a=bound_pass,
                             op_b=Op.NE, bound_b=rng.choice(values), bitmap=random_bitmap(rng, count),
                             split=rng.choice(("full", "full", "random")), name=f"slow reads {n}"))
    await run_jobs(dut, rng, jobs, "slow bitmap reads", valid=0.7, latency=(1, 30), beat_gap=0.975, req_ready=0.5)


@cocotb.test()
async def test_bitmap_read_timing(dut):
    """Each bitmap-in beat held back until a set number of rows before its own, so that it lands
    in the cycles around the one that finishes the beat before it."""
    rng = random.Random(SEED + 11)
    jobs = []
    beats = 12
    for n in range(6):
        count = ROWS_PER_BEAT * beats - rng.randint(0, 40)
        values = random_values(rng, count, 0, False)
        gate = {beat: ROWS_PER_BEAT * beat - LANES * ((beat + n) % 8) for beat in range(1, beats)}
        jobs.append(make_job(rng, values, width=0, mode=Mode.BITMAP, bitmap=random_bitmap(rng, count, 0.5),
                             split="full", name=f"read timing {n}", read_gate=gate))
    await run_jobs(dut, rng, jobs, "bitmap read timing", valid=1.0, ob_ready=1.0, req_ready=1.0, latency=(1, 2),
                   beat_gap=0.0)


@cocotb.test()
async def test_lane_masks(dut):
    """Every 16-lane selection mask once, by predicate or by bitmap, one width a quarter."""
    rng = random.Random(SEED + 3)
    masks = list(range(1 << LANES))
    rng.shuffle(masks)
    quarter = len(masks) // 4
    jobs = []
    for width in WIDTHS:
        part = masks[width * quarter:(width + 1) * quarter]
        bits = 8 << width
        half = 1 << (bits - 1)
        values = []
        if width % 2 == 0:
            # a selected lane holds a value in the upper half of the range
            for mask in part:
                for lane in range(LANES):
                    values.append((half if mask >> lane & 1 else 0) + rng.getrandbits(bits - 1))
            settings = dict(mode=Mode.PRED, op_a=Op.GE, bound_a=half, op_b=Op.LE, bound_b=(1 << bits) - 1)
        else:
            values = [rng.getrandbits(bits) for _ in range(LANES * len(part))]
            bitmap = b"".join(mask.to_bytes(2, "little") for mask in part)
            settings = dict(mode=Mode.BITMAP, bitmap=bitmap)
        jobs.append(make_job(rng, values, width=width, split="full", name=f"lane masks {bits}", **settings))
    await run_jobs(dut, rng, jobs, "lane masks", valid=0.97, ob_ready=0.97, latency=(3, 20), beat_gap=0.05)


@cocotb.test()
async def test_beat_ends(dut):
    """Jobs ending at every value position of the last output beat, at every width."""
    rng = random.Random(SEED + 4)
    jobs = []
    for width in WIDTHS:
        per_beat = BEAT >> width
        for position in range(per_beat):
            selected = per_beat * rng.randint(0, 3) + position
            signed = rng.random() < 0.5
            values = random_values(rng, selected, width, signed)
            jobs.append(make_job(rng, values, width=width, signed=signed, split=rng.choice(SPLITS),
                                 name=f"ends {8 << width} {selected}"))

            # the same count selected by a predicate from a longer job
            low, high = value_range(width, signed)
            middle = (low + high) // 2
            kept = random_values(rng, selected, width, signed, spread=(middle, high))
            dropped = random_values(rng, rng.randint(0, 40), width, signed, spread=(low, middle - 1))
            mixed = kept + dropped
            rng.shuffle(mixed)
            op_b, bound_b = pass_all(signed)
            jobs.append(make_job(rng, mixed, width=width, signed=signed, mode=Mode.PRED, op_a=Op.GE,
                                 bound_a=middle, op_b=op_b, bound_b=bound_b, bmo=rng.random() < 0.5,
                                 split=rng.choice(SPLITS), name=f"ends pred {8 << width} {selected}"))
    await run_jobs(dut, rng, jobs, "beat ends")


@cocotb.test()
async def test_backpressure(dut):
    """Random jobs under heavy output back-pressure, input gaps, slow bitmap reads and long stalls."""
    rng = random.Random(SEED + 5)
    jobs = [random_job(rng, f"pressure {n}") for n in range(28)]
    await run_jobs(dut, rng, jobs, "back-pressure", valid=0.4, ob_ready=0.3, bb_ready=0.3, req_ready=0.3,
                   latency=(20, 200), beat_gap=0.5, stall=(0.005, 300))


@cocotb.test()
async def test_kills(dut):
    """Jobs killed on input, output and read events, between clean jobs in the other slots."""
    rng = random.Random(SEED + 6)
    jobs = []
    for n in range(120):
        job = random_job(rng, f"kill {n}", count=rng.choice((rng.randint(0, 100), rng.randint(0, 1500))))
        if n % 2:
            tokens = len(job.sizes)
            kind = rng.choice(("tokens", "tokens", "beats", "bitmap", "reads", "cycles"))
            if kind == "tokens":
                job.kill_tokens = rng.choice((0, 1, tokens // 2, tokens, tokens + 1))
            elif kind == "beats":
                job.kill_beats = rng.choice((1, 2, max(1, len(job.expected.output) // BEAT // 2)))
            elif kind == "bitmap" and job.bmo:
                job.kill_bitmap_beats = 1
            elif kind == "reads" and job.window_beats:
                job.kill_reads = rng.randint(1, (job.window_beats + 15) // 16)
            else:
                job.kill_cycles = rng.randint(1, 60)
        jobs.append(job)
    await run_jobs(dut, rng, jobs, "kills", ob_ready=0.5, bb_ready=0.5, latency=(3, 80), stall=(0.01, 40))


@cocotb.test()
async def test_input_kills(dut):
    """Jobs killed before their end-of-job token reaches the unit, under output stalls."""
    rng = random.Random(SEED + 10)
    jobs = []
    for n in range(80):
        job = random_job(rng, f"input kill {n}", count=rng.choice((rng.randint(1, 100), rng.randint(1, 1500))))
        if n % 2:
            job.kill_tokens = rng.randint(0, len(job.sizes))
        jobs.append(job)
    await run_jobs(dut, rng, jobs, "input kills", ob_ready=0.4, bb_ready=0.4, latency=(3, 80), stall=(0.01, 40))


@cocotb.test()
async def test_kill_slot_reuse(dut):
    """Kills in one slot reused at once by jobs of other settings."""
    rng = random.Random(SEED + 7)
    jobs = []
    for n in range(24):
        job = random_job(rng, f"reuse {n}", count=rng.randint(1, 800))
        if n % 3 != 2:
            job.kill_tokens = rng.randint(0, len(job.sizes) + 1)
        jobs.append(job)
    await run_jobs(dut, rng, jobs, "kill slot reuse", slots=[2], kill_hold=0, ob_ready=0.7)


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs of changing settings back to back at full rate, every slot in turn."""
    rng = random.Random(SEED + 8)
    jobs = [random_job(rng, f"back to back {n}", count=rng.randint(0, 300), split="full") for n in range(64)]

    # bitmap jobs in a row, each waiting for the reader to finish the one before
    for n in range(16):
        mode = rng.choice((Mode.BITMAP, Mode.PRED_BITMAP))
        jobs.append(random_job(rng, f"back to back bitmap {n}", count=rng.randint(1, 600), mode=mode,
                               split=rng.choice(("full", "random"))))
    await run_jobs(dut, rng, jobs, "back to back", valid=1.0, ob_ready=1.0, bb_ready=1.0, req_ready=1.0,
                   latency=(2, 4), beat_gap=0.0)

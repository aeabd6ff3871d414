import os
import random

import cocotb
from cocotb.triggers import ClockCycles

import dec_stim as st
from dec_env import Bench, ready_bursts, ready_random
from orcmodel.rlev2 import MASK64, Encoder

SEED = int(os.environ.get("DEC_SEED", "1"))
SETTINGS = [(bits, signed) for bits in st.WIDTH_BITS for signed in (False, True)]


async def new_bench(dut, offset, **options):
    rng = random.Random(SEED + offset)
    bench = Bench(dut, rng, **options)
    await bench.reset()
    return rng, bench


def finish(dut, bench, name):
    dut._log.info("PASS %s: %d jobs, %d commands, %d values, %d list steps in %d cycles, %d stalled",
                  name, len(bench.jobs), bench.accepted, bench.values, bench.steps, bench.cycle,
                  bench.stall_cycles)


def add_job(rng, bench, slot, bits, signed, runs, label, style="zlib"):
    job = st.make_job(rng, slot, bits, signed, b"".join(runs), style=style, label=label)
    bench.add(job)
    return job


@cocotb.test()
async def test_run_kinds(dut):
    """Every run kind at every packed width, both signednesses and every output width."""
    rng, bench = await new_bench(dut, 0)
    slot = 0
    for bits, signed in SETTINGS:
        runs = []
        for code in range(32):
            runs.append(st.direct_run(rng, bits, signed, code, rng.choice([1, 15, 16, 17, 33, 512])))
            runs.append(st.patched_run(rng, bits, signed, code, rng.choice([4, 16, 17, 100, 512])))
            runs.append(st.delta_run(rng, bits, signed, code, rng.choice([3, 16, 17, 33, 512])))
        for size in range(1, 9):
            for count in (3, 10):
                runs.append(st.short_repeat_run(rng, bits, signed, size, count))
        rng.shuffle(runs)
        half = len(runs) // 2
        for part in (runs[:half], runs[half:]):
            add_job(rng, bench, slot % 4, bits, signed, part, f"{bits}-bit {'signed' if signed else 'unsigned'}")
            slot += 1
    await bench.run()
    finish(dut, bench, "run kinds")


def delta_values(signed, bits):
    """Hand-picked delta runs: zero, falling, wrapping and 64-bit extreme deltas."""
    low, high = st.value_range(bits, signed)
    top = 1 << 63
    cases = []
    for count in (1, 2, 3, 11, 16, 17, 33, 512):
        cases += [([value] * count, None) for value in (low, high, 0)]
    room = high - low
    cases += [
        ([5] * 40, 8),
        ([high - 3 * index for index in range(min(300, room // 3 + 1))], None),
        ([high - index * index for index in range(12)], None),
        ([low + index for index in range(min(200, room + 1))], 2),
        ([high - (index % 3 != 0) - 2 * index for index in range(min(100, room // 3))], 4),
    ]
    if bits == 64 and not signed:
        cases += [
            ([(MASK64 - 10 + 3 * index) & MASK64 for index in range(20)], None),
            ([(MASK64 - 5 + index * index) & MASK64 for index in range(40)], 64),
            ([(5 - 3 * index) & MASK64 for index in range(40)], None),
            ([(7 - index * index) & MASK64 for index in range(33)], 64),
            ([0, MASK64], None),
            ([MASK64, 0, 1], None),
            ([(index & 1) * top for index in range(64)], None),
            ([0, top + 5, 5, top + 9, 17, 2], 64),
            ([MASK64 - index for index in range(17)], 2),
            ([top - 1, top, top + 1, MASK64, 0], 64),
        ]
    if bits == 64 and signed:
        cases += [
            ([top - 3 + index if top - 3 + index < top else index - 3 for index in range(10)], None),
            ([-top + 2 - index if index < 3 else top - index + 2 for index in range(10)], None),
            ([-top, top - 1], None),
            ([top - 1, -top, top - 1, -top], 64),
            ([-top + 7 * index for index in range(33)], None),
            ([top - 1 - (1 << 40) * index for index in range(50)], None),
            ([0, -1, top - 1, -top, 5], 64),
        ]
    return cases


@cocotb.test()
async def test_delta_edges(dut):
    """Delta runs with zero, falling and wrapping deltas, 64-bit extremes and group edges."""
    rng, bench = await new_bench(dut, 1, ready=ready_random(0.7))
    slot = 0
    for bits, signed in [(64, False), (64, True), (8, True), (16, False), (32, True), (8, False)]:
        runs = []
        for values, width in delta_values(signed, bits):
            runs.append(Encoder(signed).delta(values, width))
        for count in (15, 16, 17, 31, 32, 33, 48, 49, 512):
            for code in (0, 1, rng.randint(2, 31), 31):
                runs.append(st.delta_run(rng, bits, signed, code, count))
        # a delta run after each other kind, so the running sum must start again
        for _ in range(6):
            runs.append(st.patched_run(rng, bits, signed, rng.randrange(20), rng.randint(4, 40)))
            runs.append(st.delta_run(rng, bits, signed, rng.randint(1, 31), rng.randint(3, 40)))
            runs.append(st.short_repeat_run(rng, bits, signed, 8, 10))
            runs.append(st.delta_run(rng, bits, signed, 0, rng.randint(3, 40)))
        rng.shuffle(runs)
        for part in (runs[:len(runs) // 2], runs[len(runs) // 2:]):
            add_job(rng, bench, slot % 4, bits, signed, part, f"delta {bits}-bit {'signed' if signed else 'unsigned'}")
            slot += 1
    await bench.run()
    finish(dut, bench, "delta edges")


def patched_edges(rng, bits, signed):
    top = 1 << 63
    base = -(1 << 40) if signed else 1 << 20
    runs = []
    place = st.placed_patched_run

    # patches on the first and last lane of groups, and on the first and last value
    runs.append(place(rng, 6, base, 512, 12, 8, [0, 15, 16, 31, 32, 47, 48, 255, 256, 511]))
    runs.append(place(rng, 3, base, 17, 9, 4, [15, 16]))
    runs.append(place(rng, 5, base, 1, 7, 1, [0]))
    runs.append(place(rng, 5, base, 16, 7, 4, [15]))

    # every value of a group patched, with neighbours on both sides
    runs.append(place(rng, 7, base, 64, 9, 5, [15] + list(range(16, 32)) + [32]))
    runs.append(place(rng, 4, base, 48, 16, 6, list(range(32, 48))))

    # 31 entries, so that the patches of one group straddle two list steps
    indices = [2 * group * 16 + lane for group in range(7) for lane in (1, 9)]
    indices += [14 * 16 + lane for lane in (0, 5, 10, 15)]
    indices += [15 * 16 + 4 + 16 * step for step in range(13)]
    runs.append(place(rng, 4, base, 512, 20, 8, indices))
    indices = list(range(0, 31))
    runs.append(place(rng, 2, base, 31, 24, 2, indices))
    indices = list(range(9, 40))
    runs.append(place(rng, 2, base, 40, 24, 5, indices))

    # entries above 40 bits, written eight a step
    runs.append(place(rng, 8, base, 512, 56, 8, sorted(rng.sample(range(512), 31))))
    runs.append(place(rng, 8, base, 40, 40, 6, list(range(3, 34))))
    runs.append(place(rng, 2, base, 64, 48, 5, [6, 7, 8, 9, 15, 16, 17, 31, 32, 63]))

    # fillers leave holes in the steps, a patch of zero still takes its lane
    runs.append(place(rng, 4, base, 512, 10, 8, [0, 300, 301, 511]))
    runs.append(place(rng, 4, base, 512, 10, 8, [256, 257, 511], patch=0))
    runs.append(place(rng, 4, base, 512, 10, 8, [510, 511]))

    # empty lists, each on a half that held a long list
    for _ in range(3):
        runs.append(place(rng, 5, base, 200, 12, 8, sorted(rng.sample(range(200), 31))))
        runs.append(st.direct_run(rng, bits, signed, 10, 40))
        runs.append(place(rng, 5, base, 200, 12, 8, []))

    # data at 64 bits shifts every patch out
    runs.append(place(rng, 64, base, 40, 8, 8, [1, 2, 39]))
    runs.append(place(rng, 56, base, 40, 8, 8, [0, 17, 33]))

    # base sizes and signs, and the widest bases
    for size in range(1, 9):
        magnitude = rng.getrandbits(8 * size - 1)
        runs.append(place(rng, 3, magnitude, 20, 2, 2, [1, 4], base_bytes=size))
        if signed:
            runs.append(place(rng, 3, -magnitude, 20, 2, 2, [1, 4], base_bytes=size))
    if signed:
        runs.append(place(rng, 4, -(top - 1), 40, 48, 8, [0, 39], base_bytes=8))
        runs.append(place(rng, 1, top - 2, 40, 1, 1, [], base_bytes=8))
    else:
        runs.append(place(rng, 8, top - 1, 40, 48, 8, [3, 20], base_bytes=8))
    return runs


@cocotb.test()
async def test_patched_edges(dut):
    """Patched-base runs with patches on lane, group and list-step edges."""
    rng, bench = await new_bench(dut, 2, ready=ready_random(0.8), offer_delay=(0, 2), step_skip=0.2)
    slot = 0
    for signed in (False, True):
        runs = patched_edges(rng, 64, signed)
        for style in ("single", "zlib", "tiny"):
            add_job(rng, bench, slot % 4, 64, signed, runs, f"patched edges {style}", style=style)
            slot += 1
        mixed = runs + [st.delta_run(rng, 64, signed, rng.randrange(32), rng.randint(3, 100))
                        for _ in range(10)]
        rng.shuffle(mixed)
        add_job(rng, bench, slot % 4, 64, signed, mixed, "patched edges mixed")
        slot += 1
    for bits, signed in SETTINGS:
        runs = [st.patched_run(rng, bits, signed, rng.randrange(28), rng.choice([4, 17, 512]))
                for _ in range(12)]
        add_job(rng, bench, slot % 4, bits, signed, runs, f"patched {bits}-bit")
        slot += 1
    await bench.run()
    finish(dut, bench, "patched edges")


def random_runs(rng, bits, signed, number):
    return [st.random_run(rng, bits, signed) for _ in range(number)]


def clean_job(rng, bench, slot, label):
    bits, signed = rng.choice(SETTINGS)
    runs = random_runs(rng, bits, signed, rng.randint(1, 6))
    return add_job(rng, bench, slot, bits, signed, runs, label, style=rng.choice(["single", "zlib", "tiny"]))


def outside(rng, bits, signed):
    """Values just outside the output width and at the 64-bit ends."""
    top = 1 << 63
    if signed:
        return [1 << (bits - 1), -(1 << (bits - 1)) - 1, top - 1, -top, rng.randint(1 << (bits - 1), top - 1)]
    return [1 << bits, (1 << bits) + 1, MASK64, rng.randint(1 << bits, MASK64)]


def width_fault_run(rng, bits, signed, kind, position, count):
    low, high = st.value_range(bits, signed)
    bad = rng.choice(outside(rng, bits, signed))
    encoder = Encoder(signed)
    if kind == "direct":
        values = st.pick_values(rng, low, high, count)
        values[position] = bad
        return encoder.direct(values)
    if kind == "short repeat":
        return encoder.short_repeat(bad, rng.randint(3, 10))
    if kind == "patched":
        # a base of -2^63 has no sign-magnitude form
        bad = max(bad, -(1 << 63) + 1)
        values = [low + rng.getrandbits(3) for _ in range(count)]
        values[position] = bad if bad > high else high
        values[(position + 1) % count] = low
        if bad < low:
            # a value below the output range becomes the base, and every other value a patch
            values = [bad] + [low + rng.getrandbits(3) for _ in range(count - 1)]
        return encoder.patched_base(values)
    # a delta run that leaves the range at position
    if rng.random() < 0.5:
        values = [high + 1 - position + index for index in range(count)]
    else:
        values = [low - 1 + position - index for index in range(count)]
    if not signed:
        values = [value & MASK64 for value in values]
    elif bits == 64:
        values = [value - (1 << 64) if value >= 1 << 63 else value for value in values]
    return encoder.delta(values, None if kind == "fixed delta" else 4)


@cocotb.test()
async def test_width_errors(dut):
    """DEC_WIDTH on every run kind, output width and sign, then clean jobs in the same slots."""
    rng, bench = await new_bench(dut, 3, ready=ready_random(0.8))
    slot = 0
    for bits in (8, 16, 32):
        for signed in (False, True):
            for kind in ("direct", "short repeat", "patched", "delta", "fixed delta"):
                for position, count in ((0, 20), (15, 40), (16, 17), (17, 33), (511, 512), (rng.randrange(100), 100)):
                    lead = random_runs(rng, bits, signed, rng.randint(0, 3))
                    run = width_fault_run(rng, bits, signed, kind, position, count)
                    tail = random_runs(rng, bits, signed, rng.randint(0, 2))
                    data = b"".join(lead + [run] + tail)
                    job = st.make_job(rng, slot % 4, bits, signed, data, label=f"{kind} {bits}-bit width fault")
                    if rng.random() < 0.4 and job.error is not None:
                        # at the count the count check wins, one past it the width check
                        count = job.fault_row + rng.choice([0, 1])
                        job = st.make_job(rng, slot % 4, bits, signed, data, count=count,
                                          label=f"{kind} {bits}-bit width fault, count {count}")
                    assert job.error is not None, f"{job.label}: no fault in the stimulus"
                    bench.add(job)
                    slot += 1
                    if rng.random() < 0.5:
                        clean_job(rng, bench, slot % 4, "after a width fault")
                        slot += 1
    await bench.run()
    codes = {job.error[0] for job in bench.jobs if job.error is not None}
    assert codes == {0x50, 0x51}, f"codes raised: {sorted(codes)}"
    finish(dut, bench, "width errors")


@cocotb.test()
async def test_count_errors(dut):
    """Counts on lane, group and run edges, above and below the values, and empty streams."""
    rng, bench = await new_bench(dut, 4, ready=ready_random(0.8))
    slot = 0

    def add(bits, signed, runs, count, label):
        nonlocal slot
        job = st.make_job(rng, slot % 4, bits, signed, b"".join(runs), count=count,
                          style=rng.choice(["single", "zlib", "tiny"]), label=label)
        bench.add(job)
        slot += 1
        return job

    kinds = {
        "short repeat": lambda bits, signed: st.short_repeat_run(rng, bits, signed, rng.randint(1, 8), 10),
        "fixed delta": lambda bits, signed: st.delta_run(rng, bits, signed, 0, rng.randint(3, 40)),
        "delta": lambda bits, signed: st.delta_run(rng, bits, signed, rng.randint(1, 31), rng.randint(3, 80)),
        "direct": lambda bits, signed: st.direct_run(rng, bits, signed, rng.randrange(32), rng.randint(1, 80)),
        "patched": lambda bits, signed: st.patched_run(rng, bits, signed, rng.randrange(20), rng.randint(4, 80)),
    }
    for bits, signed in SETTINGS:
        runs = random_runs(rng, bits, signed, 3)
        total = len(st.make_job(rng, 0, bits, signed, b"".join(runs)).words)
        for count in sorted({0, 1, 15, 16, 17, 31, 32, 33, total - 1, total, total + 1, total + 16,
                             rng.randrange(total), (1 << 32) - 1}):
            add(bits, signed, runs, count, f"count {count} of {total}")

        # the count reached exactly at the end of a run, then each kind of run
        for kind, make in kinds.items():
            lead = random_runs(rng, bits, signed, rng.randint(1, 2))
            reached = len(st.make_job(rng, 0, bits, signed, b"".join(lead)).words)
            add(bits, signed, lead + [make(bits, signed)], reached, f"count reached before a {kind} run")
            add(bits, signed, [make(bits, signed)] + lead, None, f"{kind} run first")
            add(bits, signed, lead + [make(bits, signed)], reached + 1 + 1000, f"short after a {kind} run")
        clean_job(rng, bench, slot % 4, "after count faults")
        slot += 1

    # empty streams
    for count in (0, 1, 16, (1 << 32) - 1):
        add(64, False, [], count, f"empty stream, count {count}")
    add(8, True, [], 0, "empty stream, count 0")
    await bench.run()
    codes = {job.error[0] for job in bench.jobs if job.error is not None}
    assert codes == {0x51, 0x52}, f"codes raised: {sorted(codes)}"
    finish(dut, bench, "count errors")


def long_runs(rng, bits, signed, number):
    runs = []
    for _ in range(number):
        pick = rng.random()
        if pick < 0.3:
            runs.append(st.direct_run(rng, bits, signed, rng.randrange(32), 512))
        elif pick < 0.55:
            runs.append(st.delta_run(rng, bits, signed, rng.choice([0, rng.randint(1, 31)]), 512))
        elif pick < 0.85:
            runs.append(st.patched_run(rng, bits, signed, rng.randrange(24), 512))
        else:
            runs.append(st.short_repeat_run(rng, bits, signed, rng.randint(1, 8), 10))
    return runs


@cocotb.test()
async def test_kill_mid_run(dut):
    """Kills while a job's runs are issued, beside live jobs, and the jobs that reuse the slots."""
    rng, bench = await new_bench(dut, 5, ready=ready_random(0.6), offer_delay=(0, 3))
    for number in range(28):
        bits, signed = rng.choice(SETTINGS)
        job = add_job(rng, bench, number % 4, bits, signed, long_runs(rng, bits, signed, rng.randint(1, 4)),
                        f"long runs {number}")
        if number % 2 == 0:
            job.kill_after = rng.choice([("tokens", rng.randint(0, 40)), ("cycles", rng.randint(0, 120))])
    await bench.run()
    killed = sum(job.state == "killed" for job in bench.jobs)
    dut._log.info("kills: %s", bench.kill_places)
    assert killed >= 10 and bench.kill_places["mid-run"] >= 3, f"{killed} jobs killed, {bench.kill_places}"
    finish(dut, bench, f"kill mid-run ({killed} killed)")


@cocotb.test()
async def test_kill_queue(dut):
    """Kills of jobs with commands queued in hw_dec, behind live ones and during patch lists."""
    rng, bench = await new_bench(dut, 6, ready=ready_bursts(3, 60), step_skip=0.5)
    for number in range(60):
        bits, signed = rng.choice(SETTINGS)
        pick = number % 4
        if pick == 0:
            # short repeats and fixed deltas, which use no half
            runs = [st.short_repeat_run(rng, bits, signed, rng.randint(1, 8), rng.randint(3, 10))
                    if rng.random() < 0.5 else st.delta_run(rng, bits, signed, 0, rng.randint(3, 64))
                    for _ in range(rng.randint(4, 12))]
        elif pick == 1:
            runs = [st.patched_run(rng, bits, signed, rng.randrange(24), rng.randint(4, 512))
                    for _ in range(rng.randint(2, 5))]
        else:
            runs = random_runs(rng, bits, signed, rng.randint(2, 10))
        job = add_job(rng, bench, number % 4, bits, signed, runs, f"queued {number}")
        if rng.random() < 0.6:
            job.kill_after = rng.choice([("commands", 1), ("commands", rng.randint(0, 4)), ("cycles", rng.randint(0, 30))])
    await bench.run(max_cycles=300000)
    killed = sum(job.state == "killed" for job in bench.jobs)
    dut._log.info("kills: %s", bench.kill_places)
    assert killed >= 15 and bench.kill_places["queued"] >= 3 and bench.kill_places["behind a live one"] >= 2, (
        f"{killed} jobs killed, {bench.kill_places}")
    finish(dut, bench, f"kill queue ({killed} killed)")


@cocotb.test()
async def test_backpressure(dut):
    """Random and long stalls on dv, with the queue credits used up."""
    rng = random.Random(SEED + 7)
    figures = []
    for number, ready in enumerate((ready_random(0.15), ready_bursts(4, 80), ready_random(0.5))):
        bench = Bench(dut, rng, ready=ready, offer_delay=(0, 1))
        await bench.reset(start_clock=number == 0)
        for number in range(10):
            bits, signed = rng.choice(SETTINGS)
            add_job(rng, bench, number % 4, bits, signed, random_runs(rng, bits, signed, rng.randint(2, 12)),
                      f"stalled {number}")
        await bench.run(max_cycles=300000)
        assert bench.most_queued == 16, f"at most {bench.most_queued} groups queued"
        figures.append(f"{bench.cycle} cycles, {bench.stall_cycles} stalled")
        finish(dut, bench, "backpressure")
    dut._log.info("backpressure runs: %s", "; ".join(figures))


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs with different widths, signs and counts, started back to back on all four slots."""
    rng, bench = await new_bench(dut, 8, ready=lambda bench: True)
    for number in range(48):
        bits, signed = SETTINGS[number % len(SETTINGS)] if number < 16 else rng.choice(SETTINGS)
        runs = random_runs(rng, bits, signed, rng.randint(0, 8))
        data = b"".join(runs)
        total = len(st.make_job(rng, 0, bits, signed, data).words)
        count = rng.choice([total] * 6 + [max(total - 1, 0), total + 1])
        slot = number % 4 if number < 24 else rng.randrange(4)
        bench.add(st.make_job(rng, slot, bits, signed, data, count=count, style=rng.choice(["single", "zlib"]),
                              label=f"job {number}"))
    await bench.run()
    finish(dut, bench, "back to back")


@cocotb.test()
async def test_random_mix(dut):
    """Random runs, settings, counts, faults, kills and stalls together."""
    rng, bench = await new_bench(dut, 9, ready=ready_bursts(12, 6), offer_delay=(0, 4), step_skip=0.2)
    for number in range(160):
        bits, signed = rng.choice(SETTINGS)
        runs = random_runs(rng, bits, signed, rng.randint(0, 10))
        if rng.random() < 0.15:
            position = rng.randrange(40)
            runs.insert(rng.randint(0, len(runs)),
                        width_fault_run(rng, max(8, bits // 2), signed, "direct", position, 40))
        data = b"".join(runs)
        total = len(st.make_job(rng, 0, bits, signed, data).words)
        count = rng.choice([total] * 8 + [rng.randint(0, total), total + rng.randint(1, 20)])
        job = st.make_job(rng, rng.randrange(4), bits, signed, data, count=count,
                          style=rng.choice(["single", "zlib", "tiny"]), label=f"mixed {number}")
        if rng.random() < 0.2:
            job.kill_after = rng.choice([("tokens", rng.randint(0, 30)), ("cycles", rng.randint(0, 200)),
                                         ("commands", rng.randint(0, 6))])
        bench.add(job)
    await bench.run(max_cycles=400000)
    outcomes = {state: sum(job.state == state for job in bench.jobs) for state in ("done", "killed")}
    faults = sum(job.error is not None for job in bench.jobs)
    dut._log.info("random mix: %s, %d with a fault, kills %s", outcomes, faults, bench.kill_places)
    finish(dut, bench, "random mix")


@cocotb.test()
async def test_throughput(dut):
    """One group a cycle for 512-value runs of each buffered kind, one short repeat a cycle."""
    rng, bench = await new_bench(dut, 10, ready=lambda bench: True)
    runs = 24
    streams = {
        "direct": [st.direct_run(rng, 32, False, 27, 512) for _ in range(runs)],
        "delta": [st.delta_run(rng, 64, True, 27, 512) for _ in range(runs)],
        "patched": [st.placed_patched_run(rng, 4, 1 << 20, 512, 28, 8, rng.sample(range(512), 26))
                    for _ in range(runs)],
        "short repeat": [st.short_repeat_run(rng, 16, True, 2, 10) for _ in range(400)],
    }
    jobs = {}
    for slot, (name, stream) in enumerate(streams.items()):
        bits, signed = {"direct": (32, False), "delta": (64, True), "patched": (64, False)}.get(name, (16, True))
        jobs[name] = add_job(rng, bench, slot, bits, signed, stream, name, style="single")
    await bench.run()
    for name, job in jobs.items():
        # the first two commands fill the run slice at once, so the steady state starts at the third
        accepts = job.accepts[2:-1]
        per_run = (accepts[-1] - accepts[0]) / (len(accepts) - 1)
        dut._log.info("RATE %s: %.3f cycles per run", name, per_run)
        limit = 1.0 if name == "short repeat" else 32.0
        assert per_run <= limit, f"{name}: {per_run:.3f} cycles per run, want at most {limit}"
    finish(dut, bench, "throughput")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while jobs run, with commands, reads and tokens in flight, then clean jobs."""
    rng = random.Random(SEED + 12)
    first = Bench(dut, rng, ready=ready_random(0.5))
    await first.reset()
    for number in range(8):
        bits, signed = rng.choice(SETTINGS)
        add_job(rng, first, number % 4, bits, signed, long_runs(rng, bits, signed, 3), f"reset {number}")
    running = cocotb.start_soon(first.run())
    await ClockCycles(dut.clk, rng.randint(60, 160))
    assert not running.done(), "the jobs ended before the reset"
    running.cancel()

    bench = Bench(dut, rng, ready=ready_random(0.8))
    await bench.reset(start_clock=False)
    for number, (bits, signed) in enumerate(SETTINGS * 2):
        add_job(rng, bench, number % 4, bits, signed, random_runs(rng, bits, signed, rng.randint(1, 8)),
                f"after reset {number}")
    await bench.run()
    finish(dut, bench, "reset mid-traffic")

@cocotb.test()
async def test_kill_behind_live(dut):
    """A killed command held behind a live end of job while the next job writes a list to its half."""
    rng = random.Random(SEED + 11)
    lists = []
    delays = {}

    # the output stalls until the next job's list starts, so that credits hold the live end of job
    def ready(bench):
        job = next((job for job in lists if job.state != "done"), None)
        if job is None:
            return True
        return job.list_cycle is not None and bench.cycle >= job.list_cycle + delays[job.label]

    bench = Bench(dut, rng, ready=ready, step_skip=0.3)
    await bench.reset()
    for number in range(40):
        # 18 groups fill the queue and the output slice, so the end of job waits for a credit
        add_job(rng, bench, 0, 64, False, [st.direct_run(rng, 64, False, 20, 288)], f"live {number}")
        killed = add_job(rng, bench, 1, 64, False, [st.direct_run(rng, 64, False, 20, 40)], f"killed {number}")
        killed.kill_after = ("commands", 1)
        runs = [st.direct_run(rng, 64, False, 20, 20),
                st.placed_patched_run(rng, 8, 1 << 20, 512, 56, 8, sorted(rng.sample(range(512), 31)))]
        listed = add_job(rng, bench, 2, 64, False, runs, f"list {number}")
        lists.append(listed)
        delays[listed.label] = number % 8
    await bench.run()
    dut._log.info("kills: %s", bench.kill_places)
    assert bench.kill_places["behind a live one"] >= 20, f"kills: {bench.kill_places}"
    finish(dut, bench, "kill behind a live command")

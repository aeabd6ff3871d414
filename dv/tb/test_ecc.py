import os
import re

import cocotb
from cocotb.triggers import ClockCycles
from orcmodel import Err, Outcome, Record, Status, rlev2

import orc_env as orc
from orc_mem import cycle_now
from orc_stim import mixed_stream

WORDS = 16
WORD_MASK = (1 << 64) - 1
LINE_BITS = 1152
ECC_HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "hw_ecc.vh")


def check_rows():
    text = open(ECC_HEADER).read()
    rows = [int(value, 16) for value in re.findall(r"64'h([0-9a-fA-F_]+)", text.replace("_", ""))]
    assert len(rows) == 8, f"expected eight rows in {ECC_HEADER}, found {len(rows)}"
    return rows[::-1]


ROWS = check_rows()


def check_bits(word):
    return sum((bin(word & row).count("1") & 1) << bit for bit, row in enumerate(ROWS))


class EccEnv(orc.OrcEnv):
    # the base scoreboard wants a zero correction count in every record
    def check(self, job):
        wanted = getattr(job, "ecc_fixed", 0)
        seen = job.record[8]
        assert seen == wanted, f"record of '{job.label}' counts {seen} corrected words, {wanted} were flipped"
        words = list(job.record)
        words[8] = 0
        job.record, kept = words, job.record
        try:
            return super().check(job)
        finally:
            job.record = kept


async def make_ecc_env(dut, name):
    env = EccEnv(dut, name)
    await env.start()
    await env.write_ok(orc.IRQ_ENABLE, orc.IRQ_ECC)
    await env.enable()
    return env


def find_arrays(handle, path, found, depth=0):
    for child in handle:
        name = child._name
        if name == "ram_mem":
            found.append((f"{path}.{name}", child))
        elif depth < 10 and type(child).__name__ in ("HierarchyObject", "HierarchyArrayObject"):
            find_arrays(child, f"{path}.{name}", found, depth + 1)
    return found


class Staging:
    # a line is 16 words of 64 data bits each with eight check bits, in one of two packings
    LAYOUTS = {
        "data then check": (lambda word: 64 * word, lambda word: 1024 + 8 * word),
        "interleaved": (lambda word: 72 * word, lambda word: 72 * word + 64),
    }

    def __init__(self, dut):
        self.dut = dut
        arrays = find_arrays(dut.u_stg, "u_stg", [])
        self.banks = [(path, array) for path, array in arrays if len(array[0]) == LINE_BITS]
        assert self.banks, f"no {LINE_BITS}-bit ram_mem array under u_stg (found {[path for path, _ in arrays]})"
        self.layout = None

    def entries(self):
        for path, array in self.banks:
            low, high = sorted((array.range.left, array.range.right)) if hasattr(array, "range") \
                else (0, len(array) - 1)
            for index in range(low, high + 1):
                yield path, array, index, int(array[index].value)

    def scan(self, stream, first_offset):
        where = {}
        for offset in range(0, len(stream) - 7, 8):
            where.setdefault(stream[offset:offset + 8], []).append(offset)
        lines = []
        for path, array, index, value in self.entries():
            for name, (data_at, check_at) in self.LAYOUTS.items():
                if self.layout not in (None, name):
                    continue
                words = [(value >> data_at(word)) & WORD_MASK for word in range(WORDS)]
                starts = where.get(words[0].to_bytes(8, "little"), [])
                for start in starts:
                    if start < first_offset or start + 8 * WORDS > len(stream):
                        continue
                    if all(stream[start + 8 * word:start + 8 * word + 8] == words[word].to_bytes(8, "little")
                           for word in range(WORDS)):
                        checks = [(value >> check_at(word)) & 0xFF for word in range(WORDS)]
                        if checks == [check_bits(word) for word in words]:
                            self.layout = name
                            lines.append((path, array, index, start))
        return lines

    def flip(self, line, word, data_positions=(), check_positions=()):
        path, array, index, _ = line
        data_at, check_at = self.LAYOUTS[self.layout]
        value = int(array[index].value)
        for bit in data_positions:
            value ^= 1 << (data_at(word) + bit)
        for bit in check_positions:
            value ^= 1 << (check_at(word) + bit)
        array[index].value = value
        self.dut._log.info("flipped data bits %s and check bits %s of word %d in %s[%d]", list(data_positions),
                           list(check_positions), word, path, index)


def wide_stream(rng, count):
    # distinct 64-bit values, so every word of a line appears once in the stream
    encoder = rlev2.Encoder(False)
    for start in range(0, count, 512):
        encoder.direct([rng.getrandbits(63) | 1 << 62 for _ in range(min(512, count - start))])
    return bytes(encoder.data), list(encoder.values)


async def held_job(env, staging, label, count=9000):
    # writes are held, so the stream backs up into staging and its later lines stay unread
    data, values = wide_stream(env.rng, count)
    job = env.job(data, len(values), label=label)
    env.mem.set_stall(aw=1.0)
    reads = []
    observer = lambda burst: reads.append(cycle_now())
    env.mem.read_observers.append(observer)
    await env.submit(job)

    async def stalled():
        while not reads or cycle_now() - reads[-1] < 1500:
            await ClockCycles(env.dut.clk, 100)
    await env.watch(stalled(), 60000, f"stream reads of '{label}' settling")
    env.mem.read_observers.remove(observer)
    lines = staging.scan(data, len(data) // 2)
    assert lines, f"no full line of '{label}' past decoded offset {len(data) // 2} found in staging " \
                  f"(layout {staging.layout})"
    return job, lines


async def release(env):
    env.mem.set_stall(aw=0.0)


async def ecc_count(env):
    return await env.read(orc.ECC_COUNT)


async def follow_up(env, label):
    data, values = mixed_stream(env.rng, 2000, 32, True)
    job = env.job(data, len(values), width=32, signed=True, label=label)
    await env.run([job])
    assert job.expected.status == orc.STATUS_DONE


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_ecc_single_flips(dut):
    env = await make_ecc_env(dut, "test_ecc_single_flips")
    staging = Staging(dut)
    dut._log.info("staging arrays: %s", [path for path, _ in staging.banks])
    rng = env.rng
    total = 0
    cases = (("one data bit", 1, 0), ("one check bit", 0, 1), ("data bits in three words", 3, 0),
             ("data and check bits in separate words", 2, 2))
    for label, data_flips, check_flips in cases:
        await env.write_ok(orc.ECC_COUNT, 0)
        await env.write_ok(orc.IRQ_STATUS, orc.IRQ_ECC)
        job, lines = await held_job(env, staging, label)
        flips = data_flips + check_flips
        assert len(lines) >= flips
        chosen = rng.sample(lines, flips)
        for number, line in enumerate(chosen):
            word = rng.randrange(WORDS)
            if number < data_flips:
                staging.flip(line, word, data_positions=[rng.randrange(64)])
            else:
                staging.flip(line, word, check_positions=[rng.randrange(8)])
        job.ecc_fixed = flips
        await release(env)
        await env.wait_job(job)
        env.check(job)
        seen = await ecc_count(env)
        assert seen == flips, f"ECC_COUNT {seen} after '{label}', {flips} words were corrected"
        status = await env.read(orc.IRQ_STATUS)
        assert status & orc.IRQ_ECC, f"IRQ_STATUS {status:#x} lacks ECC after '{label}'"
        assert dut.irq.value == 1, "irq low with ECC pending and enabled"
        total += flips
        await follow_up(env, f"after {label}")
    await env.finish()
    dut._log.info("%d single flips corrected, layout %s", total, staging.layout)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_ecc_double_flips(dut):
    env = await make_ecc_env(dut, "test_ecc_double_flips")
    staging = Staging(dut)
    rng = env.rng
    cases = (("two data bits", 2, 0, range(8)), ("two check bits", 0, 2, range(8)),
             ("a data and a check bit", 1, 1, range(8)), ("two data bits in the upper half", 2, 0, range(8, 16)))
    for label, data_flips, check_flips, words in cases:
        await env.write_ok(orc.ECC_COUNT, 0)
        job, lines = await held_job(env, staging, label)
        line = min(lines, key=lambda item: item[3])
        word = rng.choice(list(words))
        staging.flip(line, word, data_positions=rng.sample(range(64), data_flips),
                     check_positions=rng.sample(range(8), check_flips))
        offset = line[3] + (64 if word >= 8 else 0)
        job.outcomes = [Outcome(Record(Status.ERROR, Err.STG_ECC, offset, offset), unit="hw_stg")]
        behind = []
        for index in range(2):
            data, values = mixed_stream(rng, 1500, 64)
            behind.append(env.job(data, len(values), label=f"behind {label} {index}"))
        for item in behind:
            await env.submit(item)
        await release(env)
        for item in [job] + behind:
            await env.wait_job(item)
            env.check(item)
        assert await ecc_count(env) == 0, f"ECC_COUNT counts the uncorrectable word of '{label}'"
        await follow_up(env, f"after {label}")
    await env.finish()

import random
from fractions import Fraction

import cocotb
from orcmodel import rlev2

from orc_mem import BEAT_BYTES
from test_rate import measure

COUNT = 72_000
WIDTH_BYTES = 8


def repeat_stream(length):
    # value sizes of one to eight bytes, header 0x3D for eight values of eight bytes
    rng = random.Random(f"write rate {length}")
    encoder = rlev2.Encoder(False)
    for _ in range(COUNT // length):
        size = rng.randint(1, WIDTH_BYTES)
        value = rng.getrandbits(8 * size - 1) | 1 << (8 * size - 1)
        run = encoder.short_repeat(value, length)
        assert run[0] == (size - 1) << 3 | (length - rlev2.SHORT_REPEAT_MIN)
    assert len(encoder.values) == COUNT
    assert all(run.kind == rlev2.RunType.SHORT_REPEAT for run in encoder.runs)
    return bytes(encoder.data), encoder.values


async def write_rate_case(dut, length):
    stream, values = repeat_stream(length)
    measured = await measure(dut, f"write_rate_c{length}", stream, COUNT, 8 * WIDTH_BYTES, page_aligned=True)
    originals = b"".join(value.to_bytes(WIDTH_BYTES, "little") for value in values)
    assert bytes(measured.job.expected.output) == originals, "model output differs from the encoder's values"

    # the output starts on a page, so every burst but the last has 32 beats; the window runs from
    # the first beat of the second burst to the first beat of the last
    start = measured.bursts[1][0]
    end = measured.bursts[-1][0]
    beats = sum(1 for cycle, _ in measured.output if start <= cycle < end)
    cycles = end - start
    rate = Fraction(beats * BEAT_BYTES, length * WIDTH_BYTES * cycles)
    bound = min(Fraction(1), Fraction(BEAT_BYTES, length * WIDTH_BYTES))
    print(f"RATE write c{length} {float(rate):.4f} runs/cycle (port bound {float(bound):.4f}), "
          f"{beats} beats in {cycles} cycles", flush=True)
    assert rate >= bound, (f"runs of {length} values at {float(rate):.4f} runs/cycle, below the port bound "
                           f"{float(bound):.4f} ({beats} beats in {cycles} cycles)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_write_rate_eight(dut):
    await write_rate_case(dut, 8)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_write_rate_ten(dut):
    await write_rate_case(dut, 10)

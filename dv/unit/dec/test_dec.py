import os
import random

import cocotb

import dec_stim as st
from dec_env import Bench, ready_bursts, ready_random
from orcmodel.rlev2 import MASK64, WIDTHS, Encoder, patched_base_run

SEED = int(os.environ.get("DEC_SEED", "1"))
SETTINGS = [(bits, signed) for bits in st.WIDTH_BITS for signed in (False, True)]


def finish(dut, bench, name):
    dut._log.info("PASS %s: %d jobs, %d commands, %d values, %d list steps in %d cycles, %d stalled",
                  name, len(bench.jobs), bench.accepted, bench.values, bench.steps, bench.cycle,
                  bench.stall_cycles)


def split_job(rng, bench, slot, bits, signed, runs, label, style="zlib"):
    job = st.make_job(rng, slot, bits, signed, b"".join(runs), style=style, label=label)
    bench.add(job)
    return job


@cocotb.test()
async def test_run_kinds(dut):
    """Every run kind at every packed width, both signednesses and every output width."""
    rng = random.Random(SEED)
    bench = Bench(dut, rng)
    await bench.reset()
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
            split_job(rng, bench, slot % 4, bits, signed, part, f"{bits}-bit {'signed' if signed else 'unsigned'}")
            slot += 1
    await bench.run()
    finish(dut, bench, "run kinds")

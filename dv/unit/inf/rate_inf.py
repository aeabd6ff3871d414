import os
import random

import cocotb

import inf_stim as stim
from inf_env import SLOTS, InfEnv, Job

SEED = int(os.environ.get("INF_SEED", "1"))
CHUNKS = 48
CHUNK_BYTES = 16 * 1024
TARGET = 6.0


@cocotb.test()
async def test_rate(dut):
    rng = random.Random(f"{SEED}:rate")
    env = InfEnv(dut, rng.randrange(1 << 30), latency=150, pl_ready_rate=1.0)
    await env.reset()

    data = stim.rle_stream(rng, CHUNKS * CHUNK_BYTES)
    compressed = 0
    per_job = CHUNKS // SLOTS
    for index in range(SLOTS):
        job = Job(f"rate{index}", index)
        for number in range(per_job):
            start = (index * per_job + number) * CHUNK_BYTES
            body = stim.compress(data[start:start + CHUNK_BYTES], 6)
            compressed += len(body)
            job.compressed(body)
        env.add(job)

    await env.run(2_000_000)
    await env.settle()
    env.log_cover("rate")

    span = env.last_close - env.first_ticket + 1
    rate = len(data) / span
    verdict = "met" if rate >= TARGET else "MISSED"
    dut._log.info(f"RATE inflate {rate:.2f} bytes/cycle (target {TARGET:.2f}), ratio {len(data) / compressed:.1f}, "
                  f"{CHUNKS} chunks in {span} cycles, {verdict}")

import cocotb
from orcmodel import Err

import orc_env as orc
from orc_stim import direct_stream


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_cap_value(dut):
    env = orc.OrcEnv(dut, "test_cap_value")
    await env.start()
    engines = 8 if env.inf_enable else 0
    expected = env.inf_enable | env.flt_enable << 1 | 4 << 8 | engines << 12 | 16 << 16
    seen = await env.read(orc.CAP)
    assert seen == expected, f"CAP {seen:#010x}, the build gives {expected:#010x}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_desc_mode_by_build(dut):
    env = await orc.make_env(dut, "test_desc_mode_by_build")
    stream, values = direct_stream(env.rng, 10, 16)
    modes = (1, 2, 3, 4, 6) if not (env.flt_enable and orc.FILTER_BUILT) else (4, 5, 6, 7)
    jobs = [env.job(stream, len(values), width=16, mode=mode, label=f"mode {mode}") for mode in modes]
    jobs.append(env.job(stream, len(values), width=16, label="mode none"))
    await env.run(jobs)
    for job in jobs[:-1]:
        assert job.expected.record.code == Err.DESC_MODE, f"model gives {job.expected.outcomes} for '{job.label}'"
    assert jobs[-1].expected.record.status == orc.STATUS_DONE
    await env.finish()

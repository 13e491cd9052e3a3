# =============================================================================
# top_faults.py : checks added for planted faults that survived
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from mesh_env import MeshEnv, TestFailure
from top_ni import REG_CTRL_STATUS, REG_SAMPLE_PERIOD, REG_THRESH

ROOT = 0
RESET_PERIOD = 1024
PERIOD = 64


# -----------------------------------------------------------------------------
# Last sampled maximum
# -----------------------------------------------------------------------------
@cocotb.test()
async def last_max(dut):
    """CTRL_STATUS 25:16 follows the maximum code of each sample, with the
    reset thresholds, so no sample changes the routing state."""
    env = MeshEnv(dut)
    if not env.cfg.thermal_en:
        raise TestFailure("this test needs the THERMAL_EN = 1 build")
    await env.start()
    rng = random.Random(env.cfg.seed)
    thresh = await env.apb_read(ROOT, REG_THRESH)
    if thresh != 0x3FF:
        raise TestFailure("THRESH after reset 0x%08x, expected 0x000003ff" % thresh)

    # The new period starts at the next sample, which may be a reset period away
    await env.apb_write(ROOT, REG_SAMPLE_PERIOD, PERIOD)
    settle = 2 * PERIOD + 4 * sum(env.mesh) + 16
    idle_status = env.mesh[2] << 1 | 1 << 5
    failures = []
    previous = None
    for step in range(8):
        top = rng.randrange(1, 0x3FF)
        while top == previous:
            top = rng.randrange(1, 0x3FF)
        previous = top
        codes = [rng.randrange(0, top) for _ in range(env.num_nodes)]
        codes[rng.randrange(env.num_nodes)] = top
        env.set_temperatures(codes)
        await ClockCycles(dut.clk_i, settle + (RESET_PERIOD if step == 0 else 0))

        status = await env.apb_read(ROOT, REG_CTRL_STATUS)
        seen = status >> 16 & 0x3FF
        env.log.info("step %d: maximum 0x%03x, CTRL_STATUS 0x%08x", step, top, status)
        if seen != top:
            failures.append("step %d: last sampled maximum 0x%03x, driven maximum 0x%03x"
                            % (step, seen, top))
        if status & 0x1FF != idle_status:
            failures.append("step %d: CTRL_STATUS 8:0 0x%03x, expected 0x%03x"
                            % (step, status & 0x1FF, idle_status))
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))

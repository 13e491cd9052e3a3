# =============================================================================
# top_cover.py : cases that the coverage measurement found unreached
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from mesh_env import MeshEnv, TestFailure
from sw_model.packets import KIND_RUNT
from top_ni import IRQ_RUNT, REG_ERR_RUNT, REG_IRQ_STATUS

STREAM_NODE = 1
STREAM_RUNTS = 200


# -----------------------------------------------------------------------------
# Clear of an interrupt bit in the cycle of its event
# -----------------------------------------------------------------------------
@cocotb.test()
async def w1c_runt_stream(dut):
    """A node flags a runt in every cycle while RUNT is cleared; the set must
    win, and the bit clears once the runts stop."""
    env = MeshEnv(dut)
    await env.start()
    failures = []

    for _ in range(STREAM_RUNTS):
        dst = env.rng.randrange(env.num_nodes)
        packet = env.factory.make(env.coord(STREAM_NODE), env.coord(dst), 0, 1, KIND_RUNT)
        env.send(packet)

    # Clears while the stream runs
    await ClockCycles(dut.clk_i, 8)
    for attempt in range(4):
        await env.apb_write(STREAM_NODE, REG_IRQ_STATUS, IRQ_RUNT)
        status = await env.apb_read(STREAM_NODE, REG_IRQ_STATUS)
        if not status & IRQ_RUNT:
            failures.append("RUNT clear %d during the runt stream left the bit clear" % attempt)

    await env.wait_delivered(4000, "runt stream")
    env.check()

    # Clear after the stream
    await env.apb_write(STREAM_NODE, REG_IRQ_STATUS, IRQ_RUNT)
    status = await env.apb_read(STREAM_NODE, REG_IRQ_STATUS)
    if status & IRQ_RUNT:
        failures.append("RUNT still set after a clear with no runt in flight")
    count = await env.apb_read(STREAM_NODE, REG_ERR_RUNT)
    if count != STREAM_RUNTS:
        failures.append("ERR_RUNT %d after %d runts" % (count, STREAM_RUNTS))

    if failures:
        raise TestFailure("; ".join(failures))

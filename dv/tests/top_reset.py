# =============================================================================
# top_reset.py : reset under traffic, first cycle and random start state
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from mesh_env import CLOCK_NS, MeshEnv, TestFailure
from top_ni import ID_VALUE, REG_ID, REG_IRQ_ENABLE
from top_traffic import feed, uniform_dst


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def quiet_during_reset(env: MeshEnv) -> list:
    """Ports that must be idle while the mesh is in reset."""
    dut = env.dut
    problems = []
    checks = {
        "TREADY": dut.mesh_s_axis_tready,
        "TVALID": dut.mesh_m_axis_tvalid,
        "PREADY": dut.mesh_pready,
        "link valid": dut.mon_link_valid,
        "credit valid": dut.mon_credit_valid,
    }
    for name, handle in checks.items():
        value = handle.value
        if not value.is_resolvable or int(value) != 0:
            problems.append("%s is %s during reset" % (name, value))
    return problems


async def traffic_burst(env: MeshEnv, per_node: int, max_gap: int) -> list:
    return [cocotb.start_soon(feed(env, k, per_node, uniform_dst(env), max_gap))
            for k in range(env.num_nodes)]


# -----------------------------------------------------------------------------
# Reset in mid-traffic, then traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_traffic(dut):
    env = MeshEnv(dut)
    await env.start()
    env.set_sink_backpressure(0.2)
    feeders = await traffic_burst(env, 30, 3)
    await ClockCycles(dut.clk_i, env.rng.randint(60, 120))
    for task in feeders:
        task.cancel()
    await env.assert_reset(4)
    problems = quiet_during_reset(env)
    lost = env.forget_traffic()
    env.log.info("reset dropped %d packets in flight", lost)
    if lost == 0:
        problems.append("no packet was in flight at the reset")
    await env.release_reset()

    feeders = await traffic_burst(env, 20, 4)
    for task in feeders:
        await task
    await env.wait_delivered(20000)
    env.check()
    if problems:
        raise TestFailure("; ".join(problems))


# -----------------------------------------------------------------------------
# AXI and APB transfers in the first cycle out of reset
# -----------------------------------------------------------------------------
async def edge_of_first(dut, condition, limit: int):
    """Index of the first edge after now at which condition() holds."""
    edge = RisingEdge(dut.clk_i)
    for index in range(1, limit + 1):
        await edge
        if condition():
            return index
    return None


@cocotb.test()
async def reset_first_cycle(dut):
    env = MeshEnv(dut)
    await env.start()
    problems = []
    src, dst = 0, env.num_nodes - 1

    # Rounds 0 and 1 read ID, round 2 writes IRQ_ENABLE
    for round_ in range(3):
        write = round_ == 2
        await env.assert_reset(4)
        problems += quiet_during_reset(env)
        env.forget_traffic()

        # The beat is offered from the first edge after rst_ni rises
        packet = env.random_packet(src, dst, length=3)
        env.send(packet)
        node = dut.g_tb[src]
        apb = dut.g_tb[dst if round_ == 1 else src]
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_ni.value = 1
        accepted = cocotb.start_soon(edge_of_first(
            dut, lambda: node.s_axis_tvalid.value == 1 and node.s_axis_tready.value == 1, 20))

        # APB setup phase in the first cycle out of reset, access in the next
        edge = RisingEdge(dut.clk_i)
        await edge
        ready_in_reset = [int(apb.pready.value)]
        await edge
        ready_in_reset.append(int(apb.pready.value))
        env.in_reset = False
        apb.psel.value = 1
        apb.penable.value = 0
        apb.pwrite.value = int(write)
        apb.paddr.value = REG_IRQ_ENABLE if write else REG_ID
        apb.pwdata.value = 0x1F
        apb.pstrb.value = 0xF if write else 0
        await FallingEdge(dut.clk_i)
        ready_first = int(apb.pready.value)
        await edge
        apb.penable.value = 1
        await edge
        ready = int(apb.pready.value)
        data = int(apb.prdata.value) if apb.prdata.value.is_resolvable else None
        error = int(apb.pslverr.value)
        apb.psel.value = 0
        apb.penable.value = 0

        # Nodes leave reset at edge 2, so the beat offered in the first cycle
        # out of reset is taken at edge 4, in the second
        edge_index = await accepted
        if edge_index != 4:
            problems.append("round %d: first beat accepted at edge %s after rst_ni rose, "
                            "expected edge 4" % (round_, edge_index))
        if ready_first:
            problems.append("round %d: PREADY high in the first cycle out of reset" % round_)
        if any(ready_in_reset):
            problems.append("round %d: PREADY high in reset at edges 1-2: %s"
                            % (round_, ready_in_reset))
        if not ready or error or (data != ID_VALUE and not write):
            problems.append("round %d: APB access in the first cycles after reset: "
                            "PREADY %d PSLVERR %d data %s" % (round_, ready, error, data))
        await env.wait_delivered(2000)
        if write:
            enable = await env.apb_read(src, REG_IRQ_ENABLE)
            if enable != 0x1F:
                problems.append("IRQ_ENABLE written in the first cycle reads 0x%x" % enable)
            await env.apb_write(src, REG_IRQ_ENABLE, 0)
    env.check()
    if problems:
        raise TestFailure("; ".join(problems))


# -----------------------------------------------------------------------------
# Random start state, then reset and traffic
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_init(dut):
    env = MeshEnv(dut)
    if not env.cfg.random_init:
        raise TestFailure("random_init needs a build with a random start state (RANDOM_INIT=1)")
    await env.start(reset_cycles=3)
    problems = []
    await env.assert_reset(3)
    problems += quiet_during_reset(env)
    await env.release_reset()
    env.set_sink_backpressure(0.2)
    feeders = await traffic_burst(env, 20, 4)
    for task in feeders:
        await task
    await env.wait_delivered(20000)
    env.check()
    if problems:
        raise TestFailure("; ".join(problems))

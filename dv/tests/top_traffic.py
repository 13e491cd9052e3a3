# =============================================================================
# top_traffic.py : traffic, latency and throughput tests of the mesh
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from mesh_env import MeshEnv, TestFailure, bool_pattern

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def feed(env: MeshEnv, node: int, count: int, pick_dst, max_gap: int = 6,
               length=None) -> None:
    for _ in range(count):
        gap = env.rng.randint(0, max_gap)
        if gap:
            await ClockCycles(env.dut.clk_i, gap)
        packet = env.random_packet(node, pick_dst(node), length=length)
        await env.send_wait(packet)


def uniform_dst(env: MeshEnv):
    return lambda node: env.rng.randrange(env.num_nodes)


async def run_pattern(env: MeshEnv, per_node: int, pick_dst, max_gap: int,
                      backpressure: float, watchdog: int) -> None:
    env.set_sink_backpressure(backpressure)
    feeders = [cocotb.start_soon(feed(env, k, per_node, pick_dst, max_gap))
               for k in range(env.num_nodes)]
    for task in feeders:
        await task
    await env.wait_delivered(watchdog)
    env.check()
    env.log.info("%d packets, %d head hops, %d flits delivered in %d cycles",
                 len(env.sb.packets), env.sb.hop_count, env.flits_delivered, env.cycle)


# -----------------------------------------------------------------------------
# Uniform random traffic with backpressure
# -----------------------------------------------------------------------------
@cocotb.test()
async def mesh_uniform(dut):
    env = MeshEnv(dut)
    await env.start()
    per_node = 40 if env.num_nodes <= 8 else 10
    await run_pattern(env, per_node, uniform_dst(env), max_gap=6, backpressure=0.3,
                      watchdog=20000)


# -----------------------------------------------------------------------------
# Permutation and hotspot patterns
# -----------------------------------------------------------------------------
@cocotb.test()
async def transpose(dut):
    env = MeshEnv(dut)
    await env.start()
    mx, my, mz = env.mesh

    def pick(node):
        x, y, z = env.coord(node)
        return env.index((y % mx, x % my, mz - 1 - z))

    await run_pattern(env, 10, pick, max_gap=2, backpressure=0.1, watchdog=20000)


@cocotb.test()
async def hotspot(dut):
    env = MeshEnv(dut)
    await env.start()
    mx, my, mz = env.mesh
    spot = env.index((mx // 2, my // 2, mz - 1))

    def pick(node):
        return spot if env.rng.random() < 0.3 else env.rng.randrange(env.num_nodes)

    await run_pattern(env, 8, pick, max_gap=4, backpressure=0.2, watchdog=40000)


# -----------------------------------------------------------------------------
# Zero-load latency at every distance
# -----------------------------------------------------------------------------
async def first_cycle(dut, handle_pair, limit: int):
    """TB cycle count at the first edge where every handle in the pair is 1."""
    edge = RisingEdge(dut.clk_i)
    for _ in range(limit):
        await edge
        if all(h.value == 1 for h in handle_pair):
            return int(dut.mon_cycle.value)
    return None


def write_measurement(name: str, lines) -> None:
    with open("measurements.txt", "a") as handle:
        for line in lines:
            handle.write("%s %s\n" % (name, line))


@cocotb.test()
async def latency(dut):
    env = MeshEnv(dut)
    await env.start()
    by_distance = {}
    for src in range(env.num_nodes):
        for dst in range(env.num_nodes):
            by_distance.setdefault(env.distance(src, dst), []).append((src, dst))
    failures = []
    report = []
    for distance in sorted(by_distance):
        pairs = by_distance[distance]
        chosen = [pairs[0], pairs[-1]] + env.rng.sample(pairs, min(2, len(pairs)))
        for src, dst in chosen:
            packet = env.random_packet(src, dst, length=2)
            node_src = dut.g_tb[src]
            node_dst = dut.g_tb[dst]
            accept = cocotb.start_soon(first_cycle(dut, (node_src.s_axis_tvalid,
                                                         node_src.s_axis_tready), 400))
            arrive = cocotb.start_soon(first_cycle(dut, (node_dst.m_axis_tvalid,), 400))
            env.send(packet)
            accepted = await accept
            arrived = await arrive
            await env.wait_delivered(400, "latency packet")
            hops = len(packet.hops)
            limit = 3 * (hops + 1) + 4
            if accepted is None or arrived is None:
                failures.append("%s->%s: no transfer seen" % (env.coord(src), env.coord(dst)))
                continue
            measured = arrived - accepted
            report.append((distance, hops, measured, limit, env.coord(src), env.coord(dst)))
            if hops != distance:
                failures.append("%s->%s: %d hops at zero load, minimal %d" % (
                    env.coord(src), env.coord(dst), hops, distance))
            if measured != limit:
                failures.append("%s->%s D=%d: head latency %d cycles, specified %d" % (
                    env.coord(src), env.coord(dst), hops, measured, limit))
    lines = ["D=%d hops=%d latency=%d spec=%d %s->%s" % r for r in report]
    for line in lines:
        env.log.info(line)
    write_measurement("latency", lines)
    env.check()
    if failures:
        raise TestFailure("; ".join(failures[:6]))


# -----------------------------------------------------------------------------
# One flit per cycle on one VC, through a link and through the egress
# -----------------------------------------------------------------------------
@cocotb.test()
async def stream(dut):
    """Eight-flit packets of one class from one source, then from two sources
    merging on one output, then of alternating classes, so that a bubble at
    a packet boundary can be placed."""
    env = MeshEnv(dut)
    await env.start()
    env.set_sink_backpressure(0.0)
    dst = env.index((1, 0, 0))
    link = env.index((0, 0, 0)) * 6 + 0
    window = 240
    lines = []
    failures = []
    phases = (("one source", [0], False),
              ("two sources", [0, env.index((0, 1, 0))], False),
              ("two classes", [0], True))
    for phase, sources, alternate in phases:
        for index in range(40):
            for src in sources:
                msg_class = index % 2 if alternate else 1
                env.send(env.random_packet(src, dst, length=8, msg_class=msg_class))
        await ClockCycles(dut.clk_i, 60)
        link_before = env.link_flits[link]
        out_before = env.flits_delivered
        in_before = env.flits_accepted
        await ClockCycles(dut.clk_i, window)
        rates = {
            "ingress total": (env.flits_accepted - in_before) / window,
            "link (0,0,0).E": (env.link_flits[link] - link_before) / window,
            "egress (1,0,0)": (env.flits_delivered - out_before) / window,
        }
        for name, rate in rates.items():
            lines.append("%s %s flits/cycle=%.3f" % (phase, name, rate))
            if rate < 1.0:
                failures.append("%s: %s %.3f flits per cycle" % (phase, name, rate))
        await env.wait_delivered(4000)
    for line in lines:
        env.log.info(line)
    write_measurement("stream", lines)
    env.check()
    if failures:
        raise TestFailure("single-VC stream below one flit per cycle: " + "; ".join(failures))


# -----------------------------------------------------------------------------
# Saturation throughput in Tr_B
# -----------------------------------------------------------------------------
SATURATION_TARGET = 0.45


async def backlog(env: MeshEnv, node: int, stop, pick_dst=None, length=None,
                  msg_class=None) -> None:
    """Keeps the node's source busy with packets until stop["now"] is set; by
    default to uniform random other nodes with random length and class."""
    source = env.sources[node]
    source.queue_occupancy_limit_frames = 2
    while not stop["now"]:
        if pick_dst is None:
            dst = env.rng.randrange(env.num_nodes - 1)
            if dst >= node:
                dst += 1
        else:
            dst = pick_dst(node)
        await env.send_wait(env.random_packet(node, dst, length=length, msg_class=msg_class))


@cocotb.test()
async def saturation(dut):
    env = MeshEnv(dut)
    await env.start()
    env.set_sink_backpressure(0.0)
    stop = {"now": False}
    feeders = [cocotb.start_soon(backlog(env, k, stop)) for k in range(env.num_nodes)]
    await ClockCycles(dut.clk_i, 400)
    window = 1200
    monitor = env.perf_monitor()
    if monitor:
        monitor.start()
    before = env.flits_accepted
    await ClockCycles(dut.clk_i, window)
    rate = (env.flits_accepted - before) / window / env.num_nodes
    if monitor:
        monitor.stop()
    stop["now"] = True
    for task in feeders:
        await task
    line = "mesh %dx%dx%d accepted flits/node/cycle=%.3f target=%.2f window=%d" % (
        *env.mesh, rate, SATURATION_TARGET, window)
    env.log.info(line)
    write_measurement("saturation", [line])
    if monitor:
        monitor.write("saturation, Tr_B, accepted flits/node/cycle %.3f" % rate)
    await env.wait_delivered(30000)
    env.check()
    if monitor:
        monitor.check()
    if rate < SATURATION_TARGET:
        raise TestFailure("saturation throughput %.3f flits/node/cycle below %.2f"
                          % (rate, SATURATION_TARGET))


# -----------------------------------------------------------------------------
# Back-to-back two-flit packets parked in a blocked VC
# -----------------------------------------------------------------------------
@cocotb.test()
async def vc_park(dut):
    """Several sources fill one input VC and the egress of a blocked node
    with two-flit packets, so every buffer holds heads of different packets."""
    env = MeshEnv(dut)
    await env.start()
    target = env.index((1, 0, 0))
    feeders = [env.index(c) for c in ((0, 0, 0), (0, 1, 0), (0, 0, 1))
               if env.index(c) < env.num_nodes]
    sink = env.sinks[target]
    sink.pause = True
    for round_ in range(12):
        for src in feeders:
            env.send(env.random_packet(src, target, length=2, msg_class=0))
    await ClockCycles(dut.clk_i, 300)
    parked = sum(1 for p in env.sb.packets.values() if p.delivered)
    if parked:
        raise TestFailure("%d packets delivered while TREADY was held low" % parked)

    # The egress buffer and the West input VC of the target hold five flits each
    into_target = env.link_flits[env.index((0, 0, 0)) * 6 + 0]
    env.log.info("%d flits parked behind the blocked egress", into_target)
    if into_target < 10:
        raise TestFailure("only %d flits reached the blocked node, expected 10" % into_target)
    sink.pause = False
    await env.wait_delivered(4000)

    # Second round with random release pattern and both classes
    sink.set_pause_generator(bool_pattern(random.Random(env.cfg.seed), 0.7))
    for round_ in range(12):
        for src in feeders:
            env.send(env.random_packet(src, target, length=2))
    await env.wait_delivered(8000)
    env.check()


# -----------------------------------------------------------------------------
# Contention toward one output while credits change
# -----------------------------------------------------------------------------
@cocotb.test()
async def vc_contention(dut):
    """Every node sends to one target whose TREADY toggles, so heads that won
    VC allocation keep losing the switch while credits come and go."""
    env = MeshEnv(dut)
    await env.start()
    target = env.num_nodes - 1
    env.sinks[target].set_pause_generator(bool_pattern(random.Random(env.cfg.seed), 0.5))
    others = [k for k in range(env.num_nodes) if k != target]

    async def sender(k):
        for _ in range(25):
            await ClockCycles(dut.clk_i, env.rng.randint(0, 3))
            dst = target if env.rng.random() < 0.8 else env.rng.choice(others)
            await env.send_wait(env.random_packet(k, dst))

    tasks = [cocotb.start_soon(sender(k)) for k in others]
    for task in tasks:
        await task
    await env.wait_delivered(30000)
    env.check()


# -----------------------------------------------------------------------------
# Sources that pause inside packets
# -----------------------------------------------------------------------------
@cocotb.test()
async def source_pause(dut):
    env = MeshEnv(dut)
    await env.start()
    for k, source in enumerate(env.sources):
        source.set_pause_generator(bool_pattern(random.Random(env.cfg.seed * 100 + k), 0.4))
    # One source stalls for a long time inside a packet
    stalled = env.num_nodes - 1
    env.set_sink_backpressure(0.2)
    feeders = [cocotb.start_soon(feed(env, k, 20, uniform_dst(env), 3))
               for k in range(env.num_nodes)]
    await ClockCycles(dut.clk_i, 80)
    source = env.sources[stalled]
    source.clear_pause_generator()
    source.pause = True
    await ClockCycles(dut.clk_i, 400)
    source.pause = False
    source.set_pause_generator(bool_pattern(random.Random(env.cfg.seed), 0.4))
    for task in feeders:
        await task
    await env.wait_delivered(30000)
    env.check()

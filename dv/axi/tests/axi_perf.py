# =============================================================================
# axi_perf.py : throughput targets and zero-load cycle counts
# =============================================================================

import logging

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from axi_env import AxiEnv, WBus, WMonitor
from model.axi import READ, WRITE, hops, tile_index

READ_TARGET = 0.75
WRITE_TARGET = 0.6
BURSTS = 48
IDS = 4
WARMUP_BEATS = 32


def two_hop_pair(env):
    manager = 0
    memory = tile_index((1, 1, 0), env.mesh)
    assert hops(manager, memory, env.mesh) == 2
    return manager, memory


def page(k):
    """A 4 KB page of its own for every burst, above the memory's error page, so
    that no same-ID hazard holds a burst back."""
    return 0x10000 + 0x1000 * k


def rate(times, margin):
    """Beats per cycle in steady state: the first and the last margin beats are
    left out, so that neither the start nor the final drain of buffered data
    counts."""
    if len(times) <= 2 * margin + 1:
        return 0.0
    window = times[margin:len(times) - margin]
    return (len(window) - 1) / max(1, window[-1] - window[0])


class Census:
    """Counts, cycle by cycle, the handshakes that wait on each side of one
    manager and one memory, to place a throughput loss."""

    def __init__(self, env, manager, memory):
        self.env = env
        self.manager = manager
        self.memory = memory
        self.stop = False
        self.counts = {}

    async def run(self):
        dut = self.env.dut
        req = dut.g_tile[self.manager]
        cpl = dut.g_tile[self.memory]
        mem = self.env.memories[self.memory]
        m, c = self.manager, self.memory
        checks = {
            "requester AR refused": lambda: int(req.s_axi_arvalid.value) and not int(req.s_axi_arready.value),
            "requester R valid": lambda: int(req.s_axi_rvalid.value),
            "memory R refused": lambda: int(cpl.m_axi_rvalid.value) and not int(cpl.m_axi_rready.value),
            "memory R valid": lambda: int(cpl.m_axi_rvalid.value),
            "memory beats waiting, R idle": lambda: (not int(cpl.m_axi_rvalid.value)) and bool(
                [job for job in mem.reads if job.ready <= self.env.now()]),
            "completer ingress valid": lambda: (int(dut.mesh_s_axis_tvalid.value) >> c) & 1,
            "completer ingress refused": lambda: ((int(dut.mesh_s_axis_tvalid.value) >> c) & 1)
                and not ((int(dut.mesh_s_axis_tready.value) >> c) & 1),
            "requester ingress valid": lambda: (int(dut.mesh_s_axis_tvalid.value) >> m) & 1,
            "requester egress valid": lambda: (int(dut.mesh_m_axis_tvalid.value) >> m) & 1,
            "completer egress valid": lambda: (int(dut.mesh_m_axis_tvalid.value) >> c) & 1,
        }
        active = False
        while not self.stop:
            await FallingEdge(dut.clk_i)
            if not active:
                active = bool(int(req.s_axi_rvalid.value))
                if not active:
                    continue
            self.counts["cycles"] = self.counts.get("cycles", 0) + 1
            for name, check in checks.items():
                if check():
                    self.counts[name] = self.counts.get(name, 0) + 1

    def report(self):
        for name, count in self.counts.items():
            line = "census %s: %d" % (name, count)
            self.env.log.info(line)
            print(line)


def report_memory(env, memory, kind):
    """Where the time went at the memory: its request and response rates over
    the run, to tell a slow memory from a slow interface."""
    tile = env.memories[memory]
    requests = tile.ar_times if kind == "read" else tile.aw_times
    responses = tile.r_times if kind == "read" else tile.b_times
    if len(requests) > 1 and len(responses) > 1:
        line = ("memory %s: %d requests in cycles %d to %d, %d responses in cycles %d to %d"
                % (kind, len(requests), requests[0], requests[-1], len(responses),
                   responses[0], responses[-1]))
        env.log.info(line)
        print(line)


# -----------------------------------------------------------------------------
# Throughput targets
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def read_throughput(dut):
    """One manager reads 16-beat bursts on four IDs from a memory two hops
    away; data beats per cycle at its R channel."""
    env = AxiEnv(dut)
    manager, memory = two_hop_pair(env)
    await env.start(tiles=(manager, memory))
    census = Census(env, manager, memory)
    cocotb.start_soon(census.run())
    for k in range(BURSTS):
        env.issue(manager, env.make_read(k % IDS, env.address(memory, page(k)), 16))
    await env.drain(limit=40000)
    census.stop = True
    census.report()
    steady = rate(env.managers[manager].r_times, WARMUP_BEATS)
    value = rate(env.managers[manager].r_times, 0)
    report_memory(env, memory, "read")
    line = ("target read_throughput %.3f beats per cycle at R over all beats, %.3f without "
            "the first and last %d (at least %.2f) on %s" % (
                value, steady, WARMUP_BEATS, READ_TARGET, "x".join(map(str, env.mesh))))
    env.log.info(line)
    print(line)
    if value < READ_TARGET:
        env.error("read throughput %.3f below %.2f" % (value, READ_TARGET))
    await env.finish(registers=False)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_throughput(dut):
    """One manager writes 16-beat bursts on four IDs to a memory two hops away;
    data beats per cycle accepted at its W channel."""
    env = AxiEnv(dut)
    manager, memory = two_hop_pair(env)
    await env.start(tiles=(manager, memory))
    monitor = WMonitor(WBus.from_prefix(dut.g_tile[manager], "s_axi"), dut.clk_i)
    monitor.log.setLevel(logging.WARNING)
    times = []

    async def count():
        while True:
            await monitor.recv()
            times.append(env.now())

    cocotb.start_soon(count())
    for k in range(BURSTS):
        env.issue(manager, env.make_write(k % IDS, env.address(memory, page(k)), 16))
    await env.drain(limit=40000)
    steady = rate(times, WARMUP_BEATS)
    value = rate(times, 0)
    report_memory(env, memory, "write")
    line = ("target write_throughput %.3f beats per cycle at W over all beats, %.3f without "
            "the first and last %d (at least %.2f) on %s" % (
                value, steady, WARMUP_BEATS, WRITE_TARGET, "x".join(map(str, env.mesh))))
    env.log.info(line)
    print(line)
    if value < WRITE_TARGET:
        env.error("write throughput %.3f below %.2f" % (value, WRITE_TARGET))
    await env.finish(registers=False)


# -----------------------------------------------------------------------------
# Zero-load cycle counts
# -----------------------------------------------------------------------------
# Cycle counts of the datasheet's zero-load latency table, by leg
FIGURES = {
    "read request": 3,
    "write request": 3,
    "completer read": 1,
    "completer write": 1,
    "completer wakeup": 1,
    "read response": 2,
    "write response": 2,
    "read return": 5,
    "write return": 3,
}


def fabric_cycles(distance):
    """Node ingress to egress at zero load, from the node's specification."""
    return 3 * (distance + 1) + 4


class PathProbe:
    """Cycle of the first occurrence of every event on the path of one
    transaction. Sampled mid-cycle, so a handshake counts in the cycle whose
    closing edge takes it."""

    def __init__(self, env, requester, completer):
        self.env = env
        self.requester = requester
        self.completer = completer
        self.times = {}
        self.stop = False

    async def run(self):
        dut = self.env.dut
        req = dut.g_tile[self.requester]
        cpl = dut.g_tile[self.completer]
        r, c = self.requester, self.completer
        cycle = 0
        while not self.stop:
            await FallingEdge(dut.clk_i)
            cycle += 1
            seen = set()

            def fire(valid, ready):
                return int(valid.value) and int(ready.value)

            def bit(vector, index):
                return (int(vector.value) >> index) & 1

            if fire(req.s_axi_arvalid, req.s_axi_arready):
                seen.add("ar")
            if fire(req.s_axi_awvalid, req.s_axi_awready):
                seen.add("aw")
            if fire(req.s_axi_wvalid, req.s_axi_wready):
                seen.add("w")
                if int(req.s_axi_wlast.value):
                    seen.add("wlast")
            if bit(dut.mesh_s_axis_tvalid, r) and bit(dut.mesh_s_axis_tready, r):
                seen.add("request head in")
            if bit(dut.mesh_m_axis_tvalid, c):
                seen.add("request offered out")
            if bit(dut.mesh_m_axis_tvalid, c) and bit(dut.mesh_m_axis_tready, c):
                seen.add("request head out")
                if bit(dut.mesh_m_axis_tlast, c):
                    seen.add("request tail out")
            if int(cpl.m_axi_awakeup.value):
                seen.add("awakeup")
            if int(cpl.m_axi_arvalid.value):
                seen.add("arvalid")
            if int(cpl.m_axi_awvalid.value) and int(cpl.m_axi_wvalid.value):
                seen.add("awvalid and wvalid")
            if int(cpl.m_axi_awvalid.value):
                seen.add("awvalid")
            if fire(cpl.m_axi_rvalid, cpl.m_axi_rready) and int(cpl.m_axi_rlast.value):
                seen.add("memory last r")
            if fire(cpl.m_axi_bvalid, cpl.m_axi_bready):
                seen.add("memory b")
            if bit(dut.mesh_s_axis_tvalid, c) and bit(dut.mesh_s_axis_tready, c):
                seen.add("response head in")
            if bit(dut.mesh_m_axis_tvalid, r):
                seen.add("response offered out")
            if bit(dut.mesh_m_axis_tvalid, r) and bit(dut.mesh_m_axis_tready, r):
                seen.add("response head out")
            if int(req.s_axi_rvalid.value):
                seen.add("rvalid")
            if int(req.s_axi_bvalid.value):
                seen.add("bvalid")
            for name in seen:
                self.times.setdefault(name, cycle)


def legs(times, direction, distance, beats):
    """Measured cycles of every leg the datasheet gives, end to end included."""
    def span(first, second):
        if first in times and second in times:
            return times[second] - times[first]
        return None

    fabric = fabric_cycles(distance)
    if direction == READ:
        memory = span("arvalid", "memory last r")
        found = {
            "read request": span("ar", "request head in"),
            "fabric request": span("request head in", "request offered out"),
            "completer read": span("request tail out", "arvalid"),
            "completer wakeup": span("request head out", "awakeup"),
            "read response": span("memory last r", "response head in"),
            "fabric response": span("response head in", "response offered out"),
            "read return": span("response head out", "rvalid"),
            "end to end": span("ar", "rvalid"),
        }
        expected_end = None if memory is None else 2 * fabric + memory + 12
    else:
        memory = span("awvalid", "memory b")
        found = {
            "write request": span("wlast", "request head in"),
            "fabric request": span("request head in", "request offered out"),
            "completer write": span("request tail out", "awvalid and wvalid"),
            "completer wakeup": span("request head out", "awakeup"),
            "write response": span("memory b", "response head in"),
            "fabric response": span("response head in", "response offered out"),
            "write return": span("response head out", "bvalid"),
            "end to end": span("wlast", "bvalid"),
        }
        expected_end = None if memory is None else 2 * fabric + beats + memory + 9
    expected = {name: FIGURES.get(name) for name in found}
    expected["fabric request"] = expected["fabric response"] = fabric
    expected["end to end"] = expected_end
    return found, expected, memory


@cocotb.test(timeout_time=200, timeout_unit="us")
async def zero_load(dut):
    """One-beat and three-beat reads and writes between tiles two hops apart on
    an idle mesh, every ready high; each leg against the datasheet."""
    env = AxiEnv(dut)
    requester, completer = 0, tile_index((1, 1, 0), env.mesh)
    distance = hops(requester, completer, env.mesh)
    await env.start(tiles=(requester, completer))
    manager = env.managers[requester]
    await ClockCycles(dut.clk_i, 20)
    for direction, beats in ((READ, 1), (READ, 3), (WRITE, 1), (WRITE, 3)):
        probe = PathProbe(env, requester, completer)
        task = cocotb.start_soon(probe.run())
        addr = env.address(completer, 0x40)
        if direction == READ:
            env.issue(requester, env.make_read(1, addr, beats))
        else:
            # AW is taken before the first W beat, as the datasheet's figure assumes
            txn = env.make_write(1, addr, beats)
            manager.issue(txn, send_w=False)
            while "aw" not in probe.times:
                await FallingEdge(dut.clk_i)
            await ClockCycles(dut.clk_i, 2)
            manager.send_w(txn)
        await env.drain()
        await ClockCycles(dut.clk_i, 5)
        probe.stop = True
        await ClockCycles(dut.clk_i, 2)
        task.cancel()
        found, expected, memory = legs(probe.times, direction, distance, beats)
        for name, cycles in found.items():
            want = expected[name]
            line = "target zero_load %s %d beats %s %s cycles, datasheet %s (D=%d, M=%s)" % (
                direction, beats, name, cycles, want, distance, memory)
            env.log.info(line)
            print(line)
            if cycles is None:
                env.error("%s %d beats at zero load: %s not observed" % (direction, beats, name))
            elif want is not None and cycles != want:
                env.error("%s %d beats at zero load: %s took %d cycles, datasheet %d"
                          % (direction, beats, name, cycles, want))
    await env.finish(registers=False)

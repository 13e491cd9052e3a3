# =============================================================================
# axi_traffic.py : directed and random traffic over the AXI5 mesh
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from axi_env import AxiEnv
from model.axi import FIXED, INCR, READ, WRAP, WRITE, hops
from model import registers as regs


def remote(env, tile, distance=None):
    """Tiles other than the given one, the farthest first."""
    others = [t for t in range(env.num_tiles) if t != tile]
    others.sort(key=lambda t: -hops(tile, t, env.mesh))
    if distance is not None:
        others = [t for t in others if hops(tile, t, env.mesh) == distance] or others
    return others


async def write_then_read(env, tile, txn):
    """Writes, waits for B, then reads the same bytes back through the model."""
    _, done = env.issue(tile, txn)
    await done.wait()
    back = env.make_read(txn.id, txn.addr, txn.beats, txn.size, txn.burst, cache=txn.cache)
    _, done = env.issue(tile, back)
    await done.wait()


# -----------------------------------------------------------------------------
# Directed
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def smoke(dut):
    """One-beat writes and reads between every pair of tiles, own tile included."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 4)
    for tile in range(env.num_tiles):
        for target in range(env.num_tiles):
            offset = 0x100 * tile
            env.issue(tile, env.make_write(tile, env.address(target, offset), 1))
    await env.drain()
    for tile in range(env.num_tiles):
        for target in range(env.num_tiles):
            env.issue(tile, env.make_read(tile, env.address(target, 0x100 * tile), 1))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def burst_types(dut):
    """Every burst type, every size, unaligned starts and strobes, written and
    read back on a remote tile."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 6)
    tile = 0
    target = remote(env, tile)[0]
    offset = 0
    writes = []
    for burst in (INCR, WRAP, FIXED):
        for size in range(6):
            number_bytes = 1 << size
            for beats in ((2, 4, 8, 16) if burst == WRAP else (1, 3, 7, 8, 12, 16)):
                offset = (offset + 0x200) % 0xE000
                base = offset + (0x40 if burst == WRAP else 0)
                start = base - base % number_bytes
                if burst != WRAP and size:
                    start += 1 + (beats % max(1, number_bytes - 1))
                    start = min(start, base + number_bytes - 1)
                writes.append(env.make_write(len(writes) % 16, env.address(target, start), beats,
                                             size, burst, strobe_probability=0.4,
                                             trace=beats & 1, idunq=size & 1))
    for txn in writes:
        env.issue(tile, txn)
    await env.drain()
    for txn in writes:
        env.issue(tile, env.make_read(txn.id, txn.addr, txn.beats, txn.size, txn.burst,
                                      trace=txn.trace ^ 1, idunq=txn.idunq))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def long_bursts(dut):
    """4 KB bursts of full beats and 256-beat bursts of 4-byte beats in both
    directions, more parts than tags (A2)."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 8)
    tile = 1
    target = remote(env, tile)[0]
    full = env.make_write(3, env.address(target, 0x1000), 128, 5)
    narrow = env.make_write(4, env.address(target, 0x2000), 256, 2, strobe_probability=0.2)
    narrow_unaligned = env.make_write(5, env.address(target, 0x3001), 256, 2)
    # With the smallest pools only the 256-beat bursts run, to keep the run short
    smallest = env.cfg.pools == "min"
    tasks = [cocotb.start_soon(write_then_read(env, tile, txn))
             for txn in ((narrow,) if smallest else
                         (full, narrow, narrow_unaligned))]
    for task in tasks:
        await task

    # Both directions at once, to the same tile and back
    env.issue(tile, env.make_write(6, env.address(target, 0x4000), 256, 2))
    env.issue(target, env.make_read(8, env.address(tile, 0x5000), 256, 2))
    if not smallest:
        env.issue(tile, env.make_read(7, env.address(target, 0x1000), 128, 5))
        env.issue(target, env.make_write(9, env.address(tile, 0x6000), 128, 5))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def same_id_streams(dut):
    """Streams of one ID to one node and to many nodes, short and long bursts
    mixed, so responses must be put back in order."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 30)
    env.backpressure(0.1)
    rng = env.rng
    for tile in range(env.num_tiles):
        one = remote(env, tile)[0]
        for k in range(12):
            target = one if tile % 2 else rng.randrange(env.num_tiles)
            direction = READ if k % 3 else WRITE
            region = (tile * 16 + k) % 96
            txn = env.random_txn(direction, 0x21, target, region, device=0.0)
            env.issue(tile, txn)
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hazards(dut):
    """Same-ID device transactions to one node and same-ID overlapping writes
    and reads; device order and overlap order are checked at the memory."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 40)
    for tile in range(env.num_tiles):
        target = remote(env, tile)[0]
        near = remote(env, tile)[-1]
        base = 0x400 * tile
        # Device writes and reads, short enough to be sent, to two addresses
        for k in range(6):
            env.issue(tile, env.make_write(2, env.address(target, base + 0x40 * (k % 2)), 1 + k % 5,
                                           cache=0x0))
            env.issue(tile, env.make_read(2, env.address(target, base + 0x100 + 0x40 * (k % 2)),
                                          1 + k % 7, cache=0x0))
        # Same-page overlapping writes of one ID: the last must win
        for k in range(6):
            env.issue(tile, env.make_write(3, env.address(near, base + 0x200 + 8 * k), 4, 5))
        # Same page, different IDs: free order, no waiting is required
        env.issue(tile, env.make_write(4, env.address(near, base + 0x380), 2))
        env.issue(tile, env.make_write(5, env.address(near, base + 0x3C0), 2))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def single_id_reuse(dut):
    """One manager on one ID mixes long and short bursts to several nodes, so
    record and tag numbers are reused while successors wait (A3)."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 25)
    tile = 0
    targets = remote(env, tile)
    rng = env.rng
    for k in range(40):
        target = targets[k % len(targets)]
        beats = rng.choice((1, 2, 16, 40, 1, 3))
        direction = READ if rng.random() < 0.5 else WRITE
        offset = 0x800 * (k % 8) + 0x40
        if direction == READ:
            txn = env.make_read(0x7, env.address(target, offset), beats, 5)
        else:
            txn = env.make_write(0x7, env.address(target, offset), beats, 5)
        env.issue(tile, txn)
        if k % 10 == 9:
            await ClockCycles(dut.clk_i, rng.randint(0, 50))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def fixed_writes(dut):
    """FIXED writes longer than one part to one address, with the memory
    answering parts out of order; the final memory must hold the last beat (A4)."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 40)
    for tile in range(env.num_tiles):
        target = remote(env, tile)[0]
        for k, (beats, size) in enumerate(((16, 5), (12, 2), (6, 0), (11, 3))):
            addr = env.address(target, 0x800 * k + 0x10 * tile + (1 if size == 0 else 0))
            env.issue(tile, env.make_write(k, addr, beats, size, FIXED))
    await env.drain()
    for tile in range(env.num_tiles):
        target = remote(env, tile)[0]
        env.issue(tile, env.make_read(0, env.address(target, 0x10 * tile), 16, 5, FIXED))
    await env.finish()


# -----------------------------------------------------------------------------
# Random
# -----------------------------------------------------------------------------
async def random_run(env, count, backpressure, latency, ids=8):
    """Every tile issues random transactions on several IDs, each ID in regions
    of its own so that only same-ID requests meet on one address."""
    env.memory_latency(*latency)
    env.backpressure(backpressure)
    rng = env.rng
    for k in range(count):
        for tile in range(env.num_tiles):
            ident = rng.randrange(ids)
            target = rng.randrange(env.num_tiles)
            region = (tile * ids + ident) * 3 + rng.randrange(3)
            direction = READ if rng.random() < 0.5 else WRITE
            env.issue(tile, env.random_txn(direction, ident, target, region))
        if k % 8 == 7:
            await ClockCycles(env.dut.clk_i, rng.randint(0, 60))
            await check_pool_use(env, k % env.num_tiles)
    await env.finish()


async def check_pool_use(env, tile):
    """Pool occupancy read over APB in mid-traffic stays within the pools."""
    records, tags, entries = (2, 2, 4) if env.cfg.pools == "min" else (16, 32, 16)
    outstanding = await env.apb_read(tile, regs.OUTSTANDING)
    in_use = await env.apb_read(tile, regs.TAGS_IN_USE)
    fields = {"read records": (outstanding & 0x1F, records),
              "write records": ((outstanding >> 8) & 0x1F, records),
              "tracker entries": ((outstanding >> 16) & 0x1F, entries),
              "read tags": (in_use & 0x3F, tags),
              "write tags": ((in_use >> 8) & 0x3F, tags)}
    for name, (value, limit) in fields.items():
        if value > limit:
            env.error("tile %d shows %d %s in use, pool of %d" % (tile, value, name, limit))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def random_traffic(dut):
    """Random bursts of every type between all tiles, light back-pressure."""
    env = AxiEnv(dut)
    await env.start()
    await random_run(env, 24, 0.1, (0, 20))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def backpressure(dut):
    """Random bursts with heavy back-pressure on every channel of both ports
    and slow memories."""
    env = AxiEnv(dut)
    await env.start()
    await random_run(env, 16, 0.5, (5, 60))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hotspot(dut):
    """Every tile reads and writes the memory of one tile, which is slow and
    back-pressures every channel, so its tracker and staging fill and request
    packets wait in the node while responses keep flowing."""
    env = AxiEnv(dut)
    await env.start()
    hot = env.num_tiles - 1
    env.memory_latency(0, 10)
    env.memories[hot].latency = (20, 80)
    env.memories[hot].backpressure(env.rng, 0.4)
    rng = env.rng
    for k in range(10):
        for tile in range(env.num_tiles):
            ident = rng.randrange(4)
            region = (tile * 4 + ident) * 3 + rng.randrange(3)
            direction = READ if rng.random() < 0.5 else WRITE
            env.issue(tile, env.random_txn(direction, ident, hot, region, device=0.2))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def long_backpressure(dut):
    """256-beat and 4 KB bursts between every tile and its farthest tile, both
    directions at once, with back-pressure on every channel, so R and W stall
    in the middle of parts and tags are reused while data waits."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 15)
    env.backpressure(0.3)
    for tile in range(env.num_tiles):
        target = remote(env, tile)[0]
        base = 0x2000 * tile
        env.issue(tile, env.make_write(1, env.address(target, base + 0x1000), 256, 2,
                                       strobe_probability=0.2))
        env.issue(tile, env.make_read(2, env.address(target, base), 128, 5))
        env.issue(tile, env.make_read(2, env.address(target, base + 0x1003), 200, 1))
    await env.finish()

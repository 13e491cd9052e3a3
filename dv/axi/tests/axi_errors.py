# =============================================================================
# axi_errors.py : locally answered errors, memory errors and registers
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from axi_env import AxiEnv
from model.axi import FIXED, INCR, READ, WRAP, WRITE, coord_node
from model.memory import ERROR_PAGE_OFFSET
from model import registers as regs


def outside(env, offset=0x80):
    """An address whose node field lies outside the mesh."""
    x, y, z = env.mesh
    node = coord_node(min(x, 7), 0, 0) if x < 8 else coord_node(0, 0, min(z, 3))
    return (node << env.node_lsb) | offset


# -----------------------------------------------------------------------------
# DECERR and SLVERR without injection
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def local_errors(dut):
    """DECERR for a node outside the mesh, SLVERR for long device bursts, each
    in the order of its ID between normal transactions, counted and captured."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 20)
    tile = 2
    target = 5
    # First error: a write outside the mesh, captured with its ID
    env.issue(tile, env.make_write(0x5A, outside(env, 0x1234), 3, trace=1))
    await env.drain()
    await env.check_registers(tile)

    # Errors between normal transactions of the same ID
    ident = 0x11
    env.issue(tile, env.make_read(ident, env.address(target, 0x100), 16))
    env.issue(tile, env.make_read(ident, outside(env), 4, trace=1))
    env.issue(tile, env.make_read(ident, env.address(target, 0x200), 8, cache=0x0, trace=1))
    env.issue(tile, env.make_read(ident, env.address(target, 0x300), 7, cache=0x0))
    env.issue(tile, env.make_write(ident, env.address(target, 0x400), 6, cache=0x0, trace=1))
    env.issue(tile, env.make_write(ident, env.address(target, 0x500), 5, cache=0x0))
    env.issue(tile, env.make_write(ident, env.address(target, 0x600), 20, 5))
    env.issue(tile, env.make_write(ident, outside(env, 0x700), 256, 2))
    env.issue(tile, env.make_read(ident, outside(env, 0x800), 256, 0, INCR))
    env.issue(tile, env.make_read(ident, outside(env, 0xC00), 16, 2, FIXED))
    env.issue(tile, env.make_read(ident, env.address(target, 0x900), 16, 3, WRAP, cache=0x1))
    # DECERR is checked before SLVERR
    env.issue(tile, env.make_read(ident, outside(env, 0xA00), 16, cache=0x0))
    # Exclusive accesses complete as normal accesses
    env.issue(tile, env.make_read(0x12, env.address(target, 0xB00), 1, lock=1))
    env.issue(tile, env.make_write(0x12, env.address(target, 0xB00), 1, lock=1))
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def memory_errors(dut):
    """SLVERR from the tile memory travels back per beat on R and as the worst
    part response on B, and is not counted as a local error."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 10)
    for tile in range(env.num_tiles):
        target = (tile + 3) % env.num_tiles
        bad = ERROR_PAGE_OFFSET + 0x100 * tile
        env.issue(tile, env.make_read(1, env.address(target, bad), 9))
        env.issue(tile, env.make_write(1, env.address(target, bad), 12, 2))
        env.issue(tile, env.make_read(1, env.address(target, 0x100 * tile), 2))
    await env.finish()


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def registers(dut):
    """Counters, first-error capture and re-arming, W1C, interrupt enable and
    unmapped addresses over APB."""
    env = AxiEnv(dut)
    await env.start()
    tile = 3
    await env.check_registers(tile)

    # Unmapped addresses answer zero with PSLVERR
    for address in (0x028, 0x100, 0xFFC):
        value = await env.apb_read(tile, address, error=True)
        if value != 0:
            env.error("unmapped 0x%03x reads 0x%x" % (address, value))
        await env.apb_write(tile, address, 0xFFFFFFFF)

    # Writes to read-only registers and partial strobes are refused
    for address in (regs.CNT_DECODE, regs.FIRST_ERR_INFO, regs.OUTSTANDING):
        await env.apb_write(tile, address, 0xFFFF)
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x7, strobe=0x1)
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x7, strobe=0xE)
    await env.check_registers(tile)

    # DECERR with the interrupt enabled, then SLVERR
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x1)
    env.issue(tile, env.make_read(0x33, outside(env, 0x40), 1))
    await env.drain()
    await env.check_registers(tile)
    env.issue(tile, env.make_write(0x44, env.address(0, 0x40), 8, cache=0x0))
    await env.drain()
    await env.check_registers(tile)

    # Clearing one bit keeps the capture, clearing the last re-arms it
    await env.apb_write(tile, regs.ERR_STATUS, 0x1)
    await env.check_registers(tile)
    await env.apb_write(tile, regs.ERR_STATUS, 0x2)
    await env.check_registers(tile)
    env.issue(tile, env.make_read(0x55, env.address(1, 0x40), 9, cache=0x0))
    await env.drain()
    await env.check_registers(tile)
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x2)
    await ClockCycles(dut.clk_i, 2)
    await env.check_registers(tile)

    # Counters of many errors, and the other tiles untouched
    for k in range(40):
        env.issue(tile, env.make_read(k % 4, outside(env, 0x40 * k), 1 + k % 3))
    await env.drain()
    await env.check_registers(tile)
    for other in range(env.num_tiles):
        if other != tile:
            await env.check_registers(other)
    env.check()

# =============================================================================
# axi_master_ram.py : stock AxiMaster and AxiRam on every tile
# =============================================================================

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer
from cocotbext.axi import AxiBus, AxiMaster, AxiRam, AxiResp

from axi_env import CLOCK_NS, RunConfig
from model.axi import tile_address

RAM_BYTES = 1 << 16


@cocotb.test(timeout_time=200, timeout_unit="us")
async def master_ram(dut):
    """Stock cocotbext-axi managers and memories on every tile: concurrent
    writes of random length and alignment on several IDs to remote tiles, read
    back and compared with what was written."""
    cfg = RunConfig()
    rng = random.Random(cfg.seed)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    tiles = cfg.num_tiles
    masters, rams = [], []
    for tile in range(tiles):
        scope = dut.g_tile[tile]
        master = AxiMaster(AxiBus.from_prefix(scope, "s_axi"), dut.clk_i, dut.tile_rst_n, False)
        ram = AxiRam(AxiBus.from_prefix(scope, "m_axi"), dut.clk_i, dut.tile_rst_n, False,
                     size=RAM_BYTES)
        for agent in (master, ram):
            agent.write_if.log.setLevel(logging.WARNING)
            agent.read_if.log.setLevel(logging.WARNING)
        masters.append(master)
        rams.append(ram)
        # The stock memory has no unique-ID signals. The interface drives
        # AxIDUNQ high on its manager port, so the echo is tied high.
        scope.m_axi_bidunq.value = 1
        scope.m_axi_ridunq.value = 1
    await ClockCycles(dut.clk_i, 8)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 4)

    expected = {}
    failures = []

    async def worker(tile, ident):
        for k in range(6):
            target = rng.randrange(tiles)
            offset = 0x1000 * (tile % 8) + 0x200 * ident + rng.randrange(0, 0x80)
            length = rng.randint(1, 300)
            data = bytes(rng.getrandbits(8) for _ in range(length))
            addr = tile_address(target, offset, cfg.mesh)
            result = await masters[tile].write(addr, data, awid=ident, size=rng.choice((2, 5)))
            if result.resp != AxiResp.OKAY:
                failures.append("tile %d write 0x%x: %s" % (tile, addr, result.resp))
            back = await masters[tile].read(addr, length, arid=ident)
            if back.resp != AxiResp.OKAY:
                failures.append("tile %d read 0x%x: %s" % (tile, addr, back.resp))
            if back.data != data:
                failures.append("tile %d read 0x%x length %d differs from what was written"
                                % (tile, addr, length))
            image = expected.setdefault(target, {})
            for index, value in enumerate(data):
                image[offset + index] = value

    tasks = [cocotb.start_soon(worker(tile, ident)) for tile in range(tiles) for ident in (1, 2)]
    for task in tasks:
        await task
    for target, image in expected.items():
        wrong = [offset for offset, value in image.items()
                 if rams[target].read(offset, 1)[0] != value]
        if wrong:
            failures.append("tile %d memory differs at %d bytes from 0x%x"
                            % (target, len(wrong), wrong[0]))
    assert not failures, "%d errors, first: %s" % (len(failures), failures[0])

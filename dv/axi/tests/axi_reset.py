# =============================================================================
# axi_reset.py : reset in mid-traffic, first-cycle access and wakeup
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from axi_env import AxiEnv
from axi_traffic import random_run
from model.axi import READ, WRITE, coord_node, tile_coord

KIND_WR_RSP = 3


# -----------------------------------------------------------------------------
# Reset in mid-traffic
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_traffic(dut):
    """A fabric reset while every tile has reads and writes in flight: nothing
    is offered or accepted during reset, and traffic after it completes with
    clean registers and pools."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 30)
    env.backpressure(0.2)
    rng = env.rng
    for round_number, wait in enumerate((150, 400)):
        for k in range(6):
            for tile in range(env.num_tiles):
                ident = rng.randrange(4)
                region = (tile * 4 + ident) * 3 + rng.randrange(3)
                direction = READ if rng.random() < 0.5 else WRITE
                env.issue(tile, env.random_txn(direction, ident, rng.randrange(env.num_tiles),
                                               region, max_beats=40 if k % 2 else 8))
        await ClockCycles(dut.clk_i, wait)
        env.log.info("reset %d with %d transactions outstanding", round_number,
                     len(env.model.outstanding()))
        await env.reset()
        for tile in range(env.num_tiles):
            await env.check_registers(tile)
    await random_run(env, 8, 0.2, (0, 30), ids=4)


# Ready outputs of each tile that must be low in the first cycle out of reset
FIRST_CYCLE_LOW = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "m_axi_rready",
                   "m_axi_bready", "ni_rx_tready", "ni_pready")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_first_cycle(dut):
    """AR, AW with W, an APB read and a stray write response at the node
    egress, offered in the first cycle after the interfaces leave reset on
    every tile. Every ready is low in that cycle, so nothing is taken; each
    offer is taken in the second cycle and completes."""
    env = AxiEnv(dut)
    await env.start(release=False)
    model = env.model
    wr_tags = 2 if env.cfg.pools == "min" else 32
    stray_tag = wr_tags - 1
    expects = []
    drives = []
    strays = []
    for tile in range(env.num_tiles):
        target = (tile + 5) % env.num_tiles
        read = env.make_read(tile, env.address(target, 0x40 * tile), 2, trace=1, idunq=1)
        write = env.make_write(tile, env.address(target, 0x400 + 0x40 * tile), 1, trace=1)
        expects.append(model.issue(tile, write))
        expects.append(model.issue(tile, read))
        drives.append(dict(awvalid=1, awid=write.id, awaddr=write.addr, awlen=0, awsize=5,
                           awburst=1, awlock=0, awcache=write.cache, awprot=0, awqos=0,
                           awregion=0, awtrace=1, awidunq=0, awakeup=0, wvalid=1,
                           wdata=write.wdata[0], wstrb=write.wstrb[0], wlast=1,
                           wtrace=write.wtrace[0], arvalid=1, arid=read.id, araddr=read.addr,
                           arlen=1, arsize=5, arburst=1, arlock=0, arcache=read.cache, arprot=0,
                           arqos=0, arregion=0, artrace=1, aridunq=1))
        scope = dut.g_tile[tile]
        for name, value in drives[-1].items():
            if name.endswith("valid"):
                getattr(scope, "s_axi_" + name).value = 0
            else:
                getattr(scope, "s_axi_" + name).value = value

        # Write response to a tag that is not outstanding, in place of the node
        source = coord_node(*tile_coord((tile + 1) % env.num_tiles, env.mesh))
        strays.append(([KIND_WR_RSP | (stray_tag << 2), 0], source))
        scope.rx_inject.value = 1
        scope.rx_tvalid.value = 0
        scope.rx_tlast.value = 0
        scope.rx_tuser.value = 1
        scope.rx_tid.value = source

    # Nothing is offered or taken during reset
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        env.check_quiet()
        for tile in range(env.num_tiles):
            if int(dut.g_tile[tile].ni_rx_tready.value):
                env.error("tile %d: node egress TREADY high during reset" % tile)
    await Timer(1, unit="ns")
    dut.rst_ni.value = 1

    # Find the edge that ends the interfaces' reset, then offer in the cycle after it
    for _ in range(10):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.tile_rst_n.value):
            break
    await Timer(1, unit="ps")
    for tile in range(env.num_tiles):
        scope = dut.g_tile[tile]
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(scope, "s_axi_" + name).value = 1
        scope.ni_psel.value = 1
        scope.ni_penable.value = 0
        scope.ni_pwrite.value = 0
        scope.ni_paddr.value = 0x020
        scope.ni_pstrb.value = 0
        scope.rx_tvalid.value = 1
        scope.rx_tdata.value = strays[tile][0][0]

    # Hand-driven handshakes; cycle 1 is the first cycle out of reset
    pending = {(tile, name) for tile in range(env.num_tiles)
               for name in ("awvalid", "wvalid", "arvalid", "psel", "rx_header", "rx_data")}
    taken_in = {}
    for cycle in range(1, 201):
        await FallingEdge(dut.clk_i)
        if cycle == 1:
            for tile in range(env.num_tiles):
                scope = dut.g_tile[tile]
                high = [name for name in FIRST_CYCLE_LOW if int(getattr(scope, name).value)]
                if high:
                    env.error("tile %d: %s high in the first cycle out of reset"
                              % (tile, ", ".join(high)))
        taken = []
        for tile, name in pending:
            scope = dut.g_tile[tile]
            if name == "psel":
                if int(scope.ni_penable.value) and int(scope.ni_pready.value):
                    if int(scope.ni_prdata.value) != 0 or int(scope.ni_pslverr.value):
                        env.error("tile %d first-cycle APB read: 0x%x pslverr %d"
                                  % (tile, int(scope.ni_prdata.value),
                                     int(scope.ni_pslverr.value)))
                    taken.append((tile, name))
            elif name == "rx_data":
                if (tile, "rx_header") not in pending and int(scope.ni_rx_tready.value):
                    taken.append((tile, name))
            elif name == "rx_header":
                if int(scope.ni_rx_tready.value):
                    taken.append((tile, name))
            else:
                ready = getattr(scope, "s_axi_" + name.replace("valid", "ready"))
                if int(ready.value):
                    taken.append((tile, name))
        await RisingEdge(dut.clk_i)
        for tile, name in taken:
            pending.discard((tile, name))
            taken_in[(tile, name)] = cycle
            scope = dut.g_tile[tile]
            if name == "psel":
                scope.ni_psel.value = 0
                scope.ni_penable.value = 0
            elif name == "rx_header":
                scope.rx_tdata.value = strays[tile][0][1]
                scope.rx_tlast.value = 1
            elif name == "rx_data":
                scope.rx_tvalid.value = 0
                scope.rx_tlast.value = 0
                model.regs[tile].unmatched(stray_tag, strays[tile][1], 1)
            else:
                getattr(scope, "s_axi_" + name).value = 0
        for tile, name in pending:
            if name == "psel":
                dut.g_tile[tile].ni_penable.value = 1
        if not pending:
            break
    if pending:
        env.error("not accepted after reset: %s" % sorted(pending))

    # The matched-response checks come back on only after the dropped packet has passed
    await ClockCycles(dut.clk_i, 4)
    for tile in range(env.num_tiles):
        dut.g_tile[tile].rx_inject.value = 0

    # Each offer is taken in the second cycle out of reset
    late = sorted("tile %d %s in cycle %d" % (tile, name, cycle)
                  for (tile, name), cycle in taken_in.items()
                  if cycle != (3 if name == "rx_data" else 2))
    if late:
        env.error("offers of the first cycle not taken in the second cycle out of reset "
                  "(stray data beat in the third): %s" % "; ".join(late))

    for _ in range(2000):
        if all(expect.done for expect in expects):
            break
        await RisingEdge(dut.clk_i)
    for line in model.outstanding():
        env.error(line)
    env.check_memories()
    for tile in range(env.num_tiles):
        await env.check_registers(tile)
    env.check()


# -----------------------------------------------------------------------------
# Wakeup
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def wakeup(dut):
    """AWAKEUP of the manager port rises at least a cycle before AWVALID or
    ARVALID, stays high while they are, and falls once the tracker is empty.
    The subordinate port ignores AWAKEUP (driven low here)."""
    env = AxiEnv(dut)
    await env.start()
    env.memory_latency(0, 10)
    for manager in env.managers:
        manager.wakeup = 0
    stop = {"now": False}
    counts = {"rises": 0}

    async def watch(tile):
        scope = dut.g_tile[tile]
        previous_wakeup = 0
        previous_valid = 0
        while not stop["now"]:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            wakeup = int(scope.m_axi_awakeup.value)
            valid = int(scope.m_axi_awvalid.value) | int(scope.m_axi_arvalid.value)
            if valid and not wakeup:
                env.error("tile %d AWVALID or ARVALID high with AWAKEUP low" % tile)
            if valid and not previous_valid:
                counts["rises"] += 1
                if not previous_wakeup:
                    env.error("tile %d valid rose in the cycle AWAKEUP rose" % tile)
            previous_wakeup, previous_valid = wakeup, valid

    for tile in range(env.num_tiles):
        cocotb.start_soon(watch(tile))
    rng = env.rng
    for k in range(10):
        for tile in range(env.num_tiles):
            direction = READ if k % 2 else WRITE
            env.issue(tile, env.random_txn(direction, k % 3, rng.randrange(env.num_tiles),
                                           tile * 4 + k % 3))
        await ClockCycles(dut.clk_i, rng.choice((0, 5, 80)))
    await env.drain()
    await ClockCycles(dut.clk_i, 10)
    stop["now"] = True
    for tile in range(env.num_tiles):
        if int(dut.g_tile[tile].m_axi_awakeup.value):
            env.error("tile %d AWAKEUP still high with no transaction in flight" % tile)
    if counts["rises"] == 0:
        env.error("no request reached any memory")
    await env.finish()

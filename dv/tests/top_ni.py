# =============================================================================
# top_ni.py : ingress error and APB register tests
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from mesh_env import MeshEnv, TestFailure
from sw_model.packets import KIND_DEST, KIND_LONG, KIND_RUNT
from sw_model.routing import pack_coord

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG_ID = 0x000
REG_NODE = 0x004
REG_STATE = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_ERR_RUNT = 0x014
REG_ERR_LONG = 0x018
REG_ERR_DEST = 0x01C
REG_THRESH = 0x020
REG_SAMPLE_PERIOD = 0x024
REG_THROTTLE_FLOOR = 0x028
REG_CTRL = 0x02C
REG_CTRL_STATUS = 0x030
REG_STATE_CHANGES = 0x034
REG_DRAIN_CYCLES = 0x038
REG_TEMP_MAX = 0x03C

IRQ_RUNT = 1 << 0
IRQ_LONG = 1 << 1
IRQ_DEST = 1 << 2
IRQ_ALL = 0x1F

ID_VALUE = 0x5357 << 16 | 0x01 << 8

READ_ONLY = [REG_ID, REG_NODE, REG_STATE, REG_ERR_RUNT, REG_ERR_LONG, REG_ERR_DEST,
             REG_CTRL_STATUS, REG_STATE_CHANGES, REG_DRAIN_CYCLES, REG_TEMP_MAX]
CONTROLLER = [REG_THRESH, REG_SAMPLE_PERIOD, REG_THROTTLE_FLOOR, REG_CTRL, REG_CTRL_STATUS,
              REG_STATE_CHANGES, REG_DRAIN_CYCLES, REG_TEMP_MAX]


class Checker:
    def __init__(self, env: MeshEnv):
        self.env = env
        self.failures = []

    def equal(self, what: str, seen: int, expected: int) -> None:
        if seen != expected:
            self.failures.append("%s: read 0x%08x, expected 0x%08x" % (what, seen, expected))

    def done(self) -> None:
        for failure in self.failures:
            self.env.log.error(failure)
        if self.failures:
            raise TestFailure("%d register mismatches, first: %s"
                              % (len(self.failures), self.failures[0]))


def node_value(env: MeshEnv, k: int) -> int:
    mx, my, mz = env.mesh
    coord = env.coord(k)
    return (pack_coord(coord)
            | int(env.cfg.thermal_en) << 8
            | int(env.cfg.nonminimal_en) << 9
            | int(k == 0) << 10
            | (mx - 1) << 16
            | (my - 1) << 19
            | (mz - 1) << 22)


# -----------------------------------------------------------------------------
# Ingress errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def ni_errors(dut):
    env = MeshEnv(dut)
    await env.start()
    check = Checker(env)
    mx, my, mz = env.mesh
    counts = {}

    def offer(src, kind, length, tdest=None):
        dst = env.rng.randrange(env.num_nodes)
        packet = env.factory.make(env.coord(src), env.coord(dst), env.rng.randint(0, 1),
                                  length, kind, tdest)
        env.send(packet)
        counts.setdefault(src, {KIND_RUNT: 0, KIND_LONG: 0, KIND_DEST: 0})
        if kind in counts[src]:
            counts[src][kind] += 1

    bad_dests = []
    if mx < 8:
        bad_dests.append(pack_coord((mx, 0, 0)))
    if my < 8:
        bad_dests.append(pack_coord((0, my, 0)))
    if mz < 4:
        bad_dests.append(pack_coord((0, 0, mz)))

    # Each node gets legal packets mixed with every kind of error
    for k in range(env.num_nodes):
        offer(k, "ok", 3)
        offer(k, KIND_RUNT, 1)
        offer(k, "ok", 2)
        offer(k, KIND_LONG, 9)
        offer(k, "ok", 8)
        offer(k, KIND_LONG, 8 + env.rng.randint(2, 12))
        if bad_dests:
            offer(k, KIND_DEST, env.rng.randint(2, 8), env.rng.choice(bad_dests))
            offer(k, KIND_DEST, 1, env.rng.choice(bad_dests))
            counts[k][KIND_DEST] -= 1
            counts[k][KIND_RUNT] += 1
        offer(k, "ok", 5)
    await env.wait_delivered(6000)
    env.check()

    # Counters, status and interrupt
    for k in range(env.num_nodes):
        expected = counts[k]
        check.equal("node %d ERR_RUNT" % k, await env.apb_read(k, REG_ERR_RUNT),
                    expected[KIND_RUNT])
        check.equal("node %d ERR_LONG" % k, await env.apb_read(k, REG_ERR_LONG),
                    expected[KIND_LONG])
        check.equal("node %d ERR_DEST" % k, await env.apb_read(k, REG_ERR_DEST),
                    expected[KIND_DEST])
        status = IRQ_RUNT | IRQ_LONG | (IRQ_DEST if expected[KIND_DEST] else 0)
        check.equal("node %d IRQ_STATUS" % k,
                    await env.apb_read(k, REG_IRQ_STATUS) & (IRQ_RUNT | IRQ_LONG | IRQ_DEST),
                    status)
        irq = dut.g_tb[k].irq
        if int(irq.value) != 0:
            check.failures.append("node %d irq_o high with IRQ_ENABLE at zero" % k)
        await env.apb_write(k, REG_IRQ_ENABLE, IRQ_LONG)
        await ClockCycles(dut.clk_i, 2)
        if int(irq.value) != 1:
            check.failures.append("node %d irq_o low with LONG status and enable" % k)
        await env.apb_write(k, REG_IRQ_STATUS, IRQ_LONG)
        await ClockCycles(dut.clk_i, 2)
        check.equal("node %d IRQ_STATUS after W1C of LONG" % k,
                    await env.apb_read(k, REG_IRQ_STATUS) & (IRQ_RUNT | IRQ_LONG | IRQ_DEST),
                    status & ~IRQ_LONG)
        if int(irq.value) != 0:
            check.failures.append("node %d irq_o high after W1C" % k)
        await env.apb_write(k, REG_IRQ_STATUS, IRQ_ALL)
        check.equal("node %d IRQ_STATUS after W1C of all" % k,
                    await env.apb_read(k, REG_IRQ_STATUS) & (IRQ_RUNT | IRQ_LONG | IRQ_DEST), 0)
        await env.apb_write(k, REG_IRQ_ENABLE, 0)

    # Traffic still flows after the errors
    for k in range(env.num_nodes):
        env.send(env.random_packet(k, env.rng.randrange(env.num_nodes)))
    await env.wait_delivered(3000)
    env.check()
    check.done()


# -----------------------------------------------------------------------------
# Register access
# -----------------------------------------------------------------------------
@cocotb.test()
async def apb_registers(dut):
    env = MeshEnv(dut)
    await env.start()
    check = Checker(env)
    mz = env.mesh[2]
    thermal = env.cfg.thermal_en
    await ClockCycles(dut.clk_i, 8)

    for k in range(env.num_nodes):
        root_active = thermal and k == 0

        # Reset values
        check.equal("node %d ID" % k, await env.apb_read(k, REG_ID), ID_VALUE)
        check.equal("node %d ID at byte offset 2" % k, await env.apb_read(k, REG_ID + 2),
                    ID_VALUE)
        check.equal("node %d NODE" % k, await env.apb_read(k, REG_NODE), node_value(env, k))
        state = await env.apb_read(k, REG_STATE)
        if thermal:
            check.equal("node %d STATE bits 8:0" % k, state & 0x1FF, mz << 1 | 1 << 5)
        else:
            check.equal("node %d STATE mode and epochs" % k, state & 0x91, 0)
        for address in (REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_RUNT, REG_ERR_LONG,
                        REG_ERR_DEST):
            check.equal("node %d reg 0x%03x reset" % (k, address),
                        await env.apb_read(k, address), 0)
        expected_ctrl = {
            REG_THRESH: 0x3FF,
            REG_SAMPLE_PERIOD: 1024,
            REG_THROTTLE_FLOOR: 64,
            REG_CTRL: 1,
            REG_STATE_CHANGES: 0,
            REG_DRAIN_CYCLES: 0,
            REG_TEMP_MAX: 0,
        }
        for address, value in expected_ctrl.items():
            check.equal("node %d reg 0x%03x reset" % (k, address),
                        await env.apb_read(k, address), value if root_active else 0)
        status = await env.apb_read(k, REG_CTRL_STATUS)
        check.equal("node %d CTRL_STATUS bits 8:0" % k, status & 0x1FF,
                    (mz << 1 | 1 << 5) if root_active else 0)

        # Read and write
        await env.apb_write(k, REG_IRQ_ENABLE, 0xFFFFFFFF)
        check.equal("node %d IRQ_ENABLE" % k, await env.apb_read(k, REG_IRQ_ENABLE), IRQ_ALL)
        await env.apb_write(k, REG_IRQ_ENABLE, 0x0A)
        check.equal("node %d IRQ_ENABLE" % k, await env.apb_read(k, REG_IRQ_ENABLE), 0x0A)
        await env.apb_write(k, REG_IRQ_ENABLE, 0)

        # Status bits with nothing pending stay clear
        await env.apb_write(k, REG_IRQ_STATUS, IRQ_ALL)
        check.equal("node %d IRQ_STATUS" % k, await env.apb_read(k, REG_IRQ_STATUS), 0)

        # Read-only registers refuse writes
        for address in READ_ONLY:
            if address in CONTROLLER and not root_active:
                continue
            before = await env.apb_read(k, address)
            await env.apb_write(k, address, ~before & 0xFFFFFFFF, error=True)
            if address not in (REG_STATE, REG_CTRL_STATUS, REG_TEMP_MAX):
                check.equal("node %d RO reg 0x%03x after write" % (k, address),
                            await env.apb_read(k, address), before)

        # Partial strobes are refused
        await env.apb_write(k, REG_IRQ_ENABLE, 0x1F, error=True, strobe=0x7)
        check.equal("node %d IRQ_ENABLE after PSTRB 0x7" % k,
                    await env.apb_read(k, REG_IRQ_ENABLE), 0)

        # Unmapped addresses
        for address in (0x040, 0x044, 0x100, 0x7FC, 0xFFC):
            check.equal("node %d unmapped 0x%03x" % (k, address),
                        await env.apb_read(k, address, error=True), 0)
            await env.apb_write(k, address, 0x12345678, error=True)

        # Controller registers
        if root_active:
            await env.apb_write(k, REG_THRESH, 0x200 | 0x100 << 16)
            check.equal("THRESH", await env.apb_read(k, REG_THRESH), 0x200 | 0x100 << 16)
            await env.apb_write(k, REG_THRESH, 0x150 | 0x150 << 16, error=True)
            await env.apb_write(k, REG_THRESH, 0x100 | 0x180 << 16, error=True)
            check.equal("THRESH after refused writes", await env.apb_read(k, REG_THRESH),
                        0x200 | 0x100 << 16)
            await env.apb_write(k, REG_THRESH, 0x3FF | 0x1FF << 16 | 0xFC00 | 0xFC000000)
            check.equal("THRESH field masks", await env.apb_read(k, REG_THRESH),
                        0x3FF | 0x1FF << 16)
            await env.apb_write(k, REG_THRESH, 0x3FF)
            await env.apb_write(k, REG_SAMPLE_PERIOD, 0, error=True)
            check.equal("SAMPLE_PERIOD after zero", await env.apb_read(k, REG_SAMPLE_PERIOD),
                        1024)
            await env.apb_write(k, REG_SAMPLE_PERIOD, 0xFFFFFFFF)
            check.equal("SAMPLE_PERIOD mask", await env.apb_read(k, REG_SAMPLE_PERIOD),
                        0xFFFFFF)
            await env.apb_write(k, REG_SAMPLE_PERIOD, 1024)
            await env.apb_write(k, REG_THROTTLE_FLOOR, 0, error=True)
            check.equal("THROTTLE_FLOOR after zero",
                        await env.apb_read(k, REG_THROTTLE_FLOOR), 64)
            await env.apb_write(k, REG_THROTTLE_FLOOR, 0x1FF)
            check.equal("THROTTLE_FLOOR mask", await env.apb_read(k, REG_THROTTLE_FLOOR), 0xFF)
            await env.apb_write(k, REG_THROTTLE_FLOOR, 64)
            await env.apb_write(k, REG_CTRL, 0)
            check.equal("CTRL", await env.apb_read(k, REG_CTRL), 0)
            await env.apb_write(k, REG_CTRL, 0xFFFFFFFF)
            check.equal("CTRL mask", await env.apb_read(k, REG_CTRL), 1)
        else:
            for address in (REG_THRESH, REG_SAMPLE_PERIOD, REG_THROTTLE_FLOOR, REG_CTRL):
                await env.apb_write(k, address, 0)
                await env.apb_write(k, address, 0x00550011)
                check.equal("node %d inactive controller reg 0x%03x" % (k, address),
                            await env.apb_read(k, address), 0)

    env.check()
    check.done()

# =============================================================================
# mesh_hbl_env.py : mesh environment with link controller pairs
# =============================================================================

import logging
import os
from typing import Dict, List, Optional, Tuple

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from mesh_env import MeshEnv, TestFailure
from sw_model.routing import DOWN, UP

# -----------------------------------------------------------------------------
# Link controller constants (datasheet sections 3, 8 and 10)
# -----------------------------------------------------------------------------
GROUP_LANES = 32
GROUP_PHYS = 34
NUM_GROUPS = 14
PHYS_LANES = NUM_GROUPS * GROUP_PHYS
FRAME_LANES = 351
SB_FIRST_LANE = 351
SB_WIDTH = 37

# Training without errors at the defaults: the limit, and the datasheet's
# exact count out of reset (section 8.7)
TRAIN_LIMIT = 2000
TRAIN_CYCLES_RESET = 1602

HBL_CTRL = 0x000
HBL_STATUS = 0x004
HBL_TRAIN_CYCLES = 0x008
HBL_IRQ_STATUS = 0x00C
HBL_IRQ_ENABLE = 0x010
HBL_RX_MAP = 0x080
HBL_TX_MAP = 0x0A0
HBL_CNT_CRC_ERR = 0x0C0
HBL_CNT_REPLAY = 0x0C4
HBL_CNT_RETRAIN = 0x0C8
HBL_CNT_TRAIN_FAIL = 0x0CC
HBL_CNT_SB_MISMATCH = 0x0D0
HBL_CNT_LANES_REPAIRED = 0x0D4

IRQ_LINK_DOWN = 1 << 0
IRQ_MAP_CHANGED = 1 << 1

COUNTERS = (("crc errors", HBL_CNT_CRC_ERR), ("replays", HBL_CNT_REPLAY),
            ("retrains", HBL_CNT_RETRAIN), ("failed trainings", HBL_CNT_TRAIN_FAIL),
            ("sideband mismatches", HBL_CNT_SB_MISMATCH),
            ("lanes repaired", HBL_CNT_LANES_REPAIRED))

# Bond directions: up carries half A to half B, down half B to half A
BOND_UP = "up"
BOND_DOWN = "down"
DIRECTIONS = (BOND_UP, BOND_DOWN)


def phys_lane(logical: int, failed: Tuple[int, ...] = ()) -> int:
    """Physical lane of a logical lane under a group's failed positions."""
    group, index = divmod(logical, GROUP_LANES)
    position = index
    for failed_position in sorted(failed):
        if failed_position <= position:
            position += 1
    return group * GROUP_PHYS + position


def sb_lane(bit: int, copy: int = 0) -> int:
    """Logical lane of a bit of the sideband link (sw_sb_link_t, bit 0 the
    state word's lowest)."""
    return SB_FIRST_LANE + copy * SB_WIDTH + bit


def pack_group_map(failed) -> int:
    positions = sorted(failed)
    first = positions[0] if positions else 0
    second = positions[1] if len(positions) > 1 else 0
    return len(positions) << 12 | first << 6 | second


def unpack_map(words: List[int]) -> List[Tuple[int, ...]]:
    groups = []
    for group in range(NUM_GROUPS):
        value = words[group // 2] >> (16 * (group % 2)) & 0x3FFF
        count = value >> 12 & 0x3
        first = value >> 6 & 0x3F
        second = value & 0x3F
        groups.append(tuple([first, second][:count]))
    return groups


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class HblMeshEnv(MeshEnv):
    def __init__(self, dut, config=None):
        super().__init__(dut, config)
        self.log = logging.getLogger("cocotb.mesh_hbl_env")
        mz = self.mesh[2]
        self.vertical = [k for k in range(self.num_nodes) if self.coord(k)[2] + 1 < mz]
        self.vertical_mask = sum(1 << k for k in self.vertical)
        self.root_column = [k for k in self.vertical if self.coord(k)[:2] == (0, 0)]
        self.train_cycles: Optional[int] = None
        self.link_drops = 0
        self.first_drop: Optional[int] = None
        self.watch_links = False
        self.hbl_apb: Dict[Tuple[int, str], ApbMaster] = {}

    # -------------------------------------------------------------------------
    # Handles
    # -------------------------------------------------------------------------
    def vert(self, k: int):
        return self.dut.u_mesh.g_node[k].g_vert

    def half(self, k: int, side: str):
        return self.vert(k).u_half_a if side == "a" else self.vert(k).u_half_b

    def bond(self, k: int, direction: str):
        return self.vert(k).u_bond_up if direction == BOND_UP else self.vert(k).u_bond_down

    def link_check(self, k: int, direction: str):
        return self.vert(k).u_check_up if direction == BOND_UP else self.vert(k).u_check_down

    @staticmethod
    def receiver(direction: str) -> str:
        return "b" if direction == BOND_UP else "a"

    # -------------------------------------------------------------------------
    # Start and training
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles: int = 8, train: bool = True) -> None:
        await super().start(reset_cycles)
        if train:
            self.train_cycles = await self.wait_links_active(TRAIN_LIMIT, "training after reset")
            self.log.info("every vertical link active %d cycles after reset", self.train_cycles)
            # Until its link is active a half passes the state word of reset, zero,
            # and the root's word reaches the farthest NI H + 1 cycles later
            # (interface specification, section 8.4), so traffic starts after that.
            await ClockCycles(self.dut.clk_i, sum(self.mesh) - 3 + 4)
            self.watch_links = True
            cocotb.start_soon(self._watch_links())
        if os.environ.get("SW_HBL_CHECK_STOP", "1") == "1":
            cocotb.start_soon(self._watch_checks())

    def links_active(self) -> bool:
        try:
            a = int(self.dut.u_mesh.active_a.value)
            b = int(self.dut.u_mesh.active_b.value)
        except ValueError:
            return False
        mask = self.vertical_mask
        return a & mask == mask and b & mask == mask

    async def wait_links_active(self, limit: int, what: str) -> int:
        edge = RisingEdge(self.dut.clk_i)
        for cycles in range(limit + 1):
            if self.links_active():
                return cycles
            await edge
        raise TestFailure("watchdog: %s, not every vertical link active after %d cycles "
                          "(half A %s, half B %s)" % (what, limit, self.dut.u_mesh.active_a.value,
                                                      self.dut.u_mesh.active_b.value))

    async def _watch_links(self) -> None:
        """Counts the cycles with a vertical link not active while watched,
        and logs every change of the halves' link_active_o."""
        edge = RisingEdge(self.dut.clk_i)
        mesh = self.dut.u_mesh
        previous = None
        while True:
            await edge
            if self.in_reset:
                continue
            now = (str(mesh.active_a.value), str(mesh.active_b.value))
            if now != previous:
                self.log.info("cycle %d: link_active_o of halves A %s, B %s", self.cycle, *now)
                previous = now
            if self.watch_links and not self.links_active():
                self.link_drops += 1
                if self.first_drop is None:
                    self.first_drop = self.cycle

    async def _watch_checks(self) -> None:
        """Ends the test at the first error of a link check, since a flit
        delivered wrongly makes the node's own assertions fire every cycle.
        SW_HBL_CHECK_STOP=0 lets the test run on to its end."""
        while True:
            await ClockCycles(self.dut.clk_i, 64)
            if self.in_reset:
                continue
            for k in self.vertical:
                for direction in DIRECTIONS:
                    errors = self.link_check(k, direction).errors.value
                    if not errors.is_resolvable or int(errors):
                        raise TestFailure("link %s %s: link check errors %s at cycle %d (sim.log)"
                                          % (self.coord(k), direction, errors, self.cycle))

    # -------------------------------------------------------------------------
    # Bond faults
    # -------------------------------------------------------------------------
    def set_flips(self, one_in: int, bits_max: int = 4, all_lanes: bool = False,
                  links: Optional[List[int]] = None) -> None:
        """Random corruption on both directions of the given links, every
        vertical link by default; one_in = 0 stops it."""
        for k in (self.vertical if links is None else links):
            for direction in DIRECTIONS:
                bond = self.bond(k, direction)
                bond.flip_bits_max.value = bits_max
                bond.flip_all_lanes.value = int(all_lanes)
                bond.flip_one_in.value = one_in

    def flip_events(self, k: int, direction: str) -> int:
        return int(self.bond(k, direction).flip_events.value)

    def total_flip_events(self) -> int:
        return sum(self.flip_events(k, d) for k in self.vertical for d in DIRECTIONS)

    def set_lane_faults(self, k: int, direction: str, stuck_zero=(), stuck_one=(),
                        open_lanes=(), bridge_and=(), bridge_or=()) -> None:
        bond = self.bond(k, direction)
        for name, lanes in (("stuck_zero", stuck_zero), ("stuck_one", stuck_one),
                            ("open_lanes", open_lanes), ("bridge_and", bridge_and),
                            ("bridge_or", bridge_or)):
            value = 0
            for lane in lanes:
                value |= 1 << lane
            getattr(bond, name).value = value

    # -------------------------------------------------------------------------
    # APB of the halves
    # -------------------------------------------------------------------------
    def hbl_master(self, k: int, side: str) -> ApbMaster:
        key = (k, side)
        if key not in self.hbl_apb:
            bus = ApbBus.from_prefix(self.vert(k), "apb_" + side)
            master = ApbMaster(bus, self.dut.clk_i)
            master.log.setLevel(logging.WARNING)
            master.return_int = True
            self.hbl_apb[key] = master
        return self.hbl_apb[key]

    async def hbl_read(self, k: int, side: str, address: int) -> int:
        return await self.hbl_master(k, side).read(address)

    async def hbl_write(self, k: int, side: str, address: int, value: int) -> None:
        await self.hbl_master(k, side).write(address, value)

    async def hbl_counters(self, k: int, side: str) -> Dict[str, int]:
        return {name: await self.hbl_read(k, side, address) for name, address in COUNTERS}

    async def hbl_map(self, k: int, side: str, base: int) -> List[Tuple[int, ...]]:
        words = [await self.hbl_read(k, side, base + 4 * i) for i in range(7)]
        return unpack_map(words)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def link_problems(self, final: bool, sideband_clean: bool) -> List[str]:
        problems = []
        for k in self.vertical:
            for direction in DIRECTIONS:
                check = self.link_check(k, direction)
                where = "link %s %s" % (self.coord(k), direction)
                try:
                    errors = int(check.errors.value)
                    sent = int(check.flits_sent.value)
                    delivered = int(check.flits_delivered.value)
                    credits = int(check.credits_pending.value)
                    substitutions = int(check.sb_substitutions.value)
                except ValueError:
                    problems.append("%s: unknown value in the link check" % where)
                    continue
                if errors:
                    problems.append("%s: %d flit, credit or sideband errors (sim.log)"
                                    % (where, errors))
                if final and sent != delivered:
                    problems.append("%s: %d flits sent, %d delivered" % (where, sent, delivered))
                if final and credits:
                    problems.append("%s: %d credits returned and not delivered"
                                    % (where, credits))
                if sideband_clean and substitutions:
                    problems.append("%s: %d sideband cycles substituted while active"
                                    % (where, substitutions))
        return problems

    def check(self, final: bool = True, sideband_clean: bool = True,
              stays_active: bool = True) -> None:
        for problem in self.link_problems(final, sideband_clean):
            self.sb.error(self.cycle, problem)
        if stays_active and self.link_drops:
            self.sb.error(self.cycle, "a vertical link left the active state for %d cycles, "
                          "first at cycle %d" % (self.link_drops, self.first_drop))
        super().check(final)

    # -------------------------------------------------------------------------
    # Hop counts
    # -------------------------------------------------------------------------
    @staticmethod
    def bonds_crossed(packet) -> int:
        return sum(1 for _, _, port in packet.hops if port in (UP, DOWN))

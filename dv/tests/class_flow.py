# =============================================================================
# class_flow.py : ingress space and egress class ready at the tile
# =============================================================================

from collections import deque
from typing import Dict, List, Optional

import cocotb
from cocotb.triggers import RisingEdge, Timer

from mesh_env import MeshEnv
from sw_model.flow import VC_SLOTS
from sw_model.packets import Packet, Tag

NUM_CLASSES = 2
SPACE_W = 4
SPACE_MASK = (1 << SPACE_W) - 1

# The space is computed from registered state, so it has settled this long
# after the clock edge and a tile may act on it within the same cycle.
SETTLE_NS = 1


# -----------------------------------------------------------------------------
# Testbench signals of the mesh
# -----------------------------------------------------------------------------
class ClassReady:
    """Drives the egress class ready of every node; a write applies from the
    cycle that starts at the next clock edge."""

    def __init__(self, env: MeshEnv):
        self.env = env
        self.handle = env.dut.mesh_m_axis_class_ready
        self.value = (1 << (env.num_nodes * NUM_CLASSES)) - 1
        self.handle.value = self.value

    def set(self, node: int, msg_class: int, level: int) -> None:
        bit = 1 << (node * NUM_CLASSES + msg_class)
        self.value = (self.value | bit) if level else (self.value & ~bit)
        self.handle.value = self.value

    def get(self, node: int, msg_class: int) -> int:
        return self.value >> (node * NUM_CLASSES + msg_class) & 1


def space_of(vector: int, node: int, msg_class: int) -> int:
    return vector >> ((node * NUM_CLASSES + msg_class) * SPACE_W) & SPACE_MASK


# -----------------------------------------------------------------------------
# Ingress space check on every NI
# -----------------------------------------------------------------------------
class SpaceCheck:
    """Checks the ingress space of every node against the slave port. A
    non-zero space is allowed only at a packet boundary with TREADY high, and
    a packet whose first beat is offered with space s has its first s beats
    accepted without a wait while they are offered one per cycle."""

    def __init__(self, env: MeshEnv):
        self.env = env
        dut = env.dut
        self.space = dut.mesh_s_axis_space
        self.tvalid = dut.mesh_s_axis_tvalid
        self.tready = dut.mesh_s_axis_tready
        self.tlast = dut.mesh_s_axis_tlast
        self.tuser = dut.mesh_s_axis_tuser
        n = env.num_nodes
        self.boundary = (1 << n) - 1
        self.covered = [0] * n
        self.offered = [0] * n
        self.first_beats = [0] * n
        self.covered_beats = 0
        self.stalls_within_space = 0
        self.max_space = 0
        self.cycles = 0
        self._task = None

    def start(self) -> None:
        self._task = cocotb.start_soon(self._run())

    def stop(self) -> None:
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def reset(self) -> None:
        self.boundary = (1 << self.env.num_nodes) - 1
        self.covered = [0] * self.env.num_nodes

    async def _run(self) -> None:
        env = self.env
        edge = RisingEdge(env.dut.clk_i)
        n = env.num_nodes
        everyone = (1 << n) - 1
        was_reset = True
        while True:
            await edge
            try:
                space = int(self.space.value)
            except ValueError:
                if not env.in_reset:
                    env.sb.error(env.cycle, "ingress space is unknown")
                continue
            if env.in_reset:
                if space:
                    env.sb.error(env.cycle, "ingress space 0x%x during reset" % space)
                was_reset = True
                continue
            if was_reset:
                self.reset()
                was_reset = False
            self.cycles += 1
            valid = int(self.tvalid.value)
            ready = int(self.tready.value)
            fire = valid & ready

            # Space only at a boundary with TREADY high, never above eight
            nonzero = 0
            if space:
                for k in range(n):
                    field = space >> (k * NUM_CLASSES * SPACE_W) & 0xFF
                    if field:
                        nonzero |= 1 << k
                        for c in range(NUM_CLASSES):
                            value = field >> (c * SPACE_W) & SPACE_MASK
                            self.max_space = max(self.max_space, value)
                            if value > VC_SLOTS:
                                env.sb.error(env.cycle, "node %d class %d space %d above %d"
                                             % (k, c, value, VC_SLOTS))
                bad = nonzero & ~(self.boundary & ready) & everyone
                for k in _bits(bad):
                    env.sb.error(env.cycle, "node %d space 0x%02x %s" % (
                        k, space >> (k * 8) & 0xFF,
                        "inside a packet" if not self.boundary >> k & 1 else "with TREADY low"))

            # Beats covered by the space of their packet's first beat
            if not valid:
                for k in range(n):
                    if self.covered[k]:
                        self.covered[k] = 0
                continue
            last = int(self.tlast.value) if fire else 0
            user = int(self.tuser.value)
            for k in _bits(valid):
                is_ready = ready >> k & 1
                if self.boundary >> k & 1:
                    value = space_of(space, k, user >> k & 1)
                    self.offered[k] += 1
                    if value and not is_ready:
                        env.sb.error(env.cycle, "node %d first beat offered with space %d and "
                                     "TREADY low" % (k, value))
                    if is_ready:
                        self.first_beats[k] += 1
                        self.covered[k] = max(value - 1, 0)
                        if value:
                            self.covered_beats += 1
                        if not last >> k & 1:
                            self.boundary &= ~(1 << k)
                    continue
                if self.covered[k]:
                    if not is_ready:
                        self.stalls_within_space += 1
                        env.sb.error(env.cycle, "node %d TREADY low on a beat covered by the "
                                     "space of its packet" % k)
                        self.covered[k] = 0
                    else:
                        self.covered[k] -= 1
                        self.covered_beats += 1
                if is_ready and last >> k & 1:
                    self.boundary |= 1 << k
                    self.covered[k] = 0
            # A gap ends the promise, which holds only for beats offered one per cycle
            for k in _bits(~valid & everyone):
                self.covered[k] = 0


def _bits(value: int):
    index = 0
    while value:
        if value & 1:
            yield index
        value >>= 1
        index += 1


# -----------------------------------------------------------------------------
# Source that waits for the ingress space
# -----------------------------------------------------------------------------
class SpaceSource:
    """Offers a class 0 packet only when the space of its class covers all of
    it, and a class 1 packet on any non-zero space, reading the space in the
    cycle in which it offers the first beat. Once started, a packet's beats
    follow one per cycle."""

    def __init__(self, env: MeshEnv, node: int):
        self.env = env
        self.node = node
        bus = env.dut.g_tb[node]
        self.tvalid = bus.s_axis_tvalid
        self.tready = bus.s_axis_tready
        self.tdata = bus.s_axis_tdata
        self.tlast = bus.s_axis_tlast
        self.tdest = bus.s_axis_tdest
        self.tuser = bus.s_axis_tuser
        self.space = env.dut.mesh_s_axis_space
        self.queues = {c: deque() for c in range(NUM_CLASSES)}
        self.current: Optional[Packet] = None
        self.beat = 0
        self.valid = 0
        self.prefer = 0
        self.starts: List[tuple] = []
        self.stalls = {c: 0 for c in range(NUM_CLASSES)}
        self.stall_log: List[tuple] = []
        self.beats = {c: 0 for c in range(NUM_CLASSES)}
        self.done_ids: List[int] = []
        self.enabled = {c: True for c in range(NUM_CLASSES)}
        self._task = cocotb.start_soon(self._run())

    def send(self, packet: Packet) -> None:
        self.env.sb.add(packet)
        self.queues[packet.msg_class].append(packet)

    def pending(self, msg_class: Optional[int] = None) -> int:
        classes = range(NUM_CLASSES) if msg_class is None else (msg_class,)
        busy = 1 if self.current is not None and (
            msg_class is None or self.current.msg_class == msg_class) else 0
        return sum(len(self.queues[c]) for c in classes) + busy

    def idle(self) -> bool:
        return self.pending() == 0

    def _drive(self) -> None:
        packet = self.current
        if packet is None:
            self.tvalid.value = 0
            self.tlast.value = 0
            self.valid = 0
            return
        self.tdata.value = packet.beats[self.beat]
        self.tlast.value = int(self.beat == len(packet.beats) - 1)
        self.tdest.value = packet.tdest
        self.tuser.value = packet.msg_class
        self.tvalid.value = 1
        self.valid = 1

    def _choose(self, space: int) -> Optional[Packet]:
        order = (self.prefer, 1 - self.prefer)
        for c in order:
            queue = self.queues[c]
            if not queue or not self.enabled[c]:
                continue
            room = space_of(space, self.node, c)
            need = len(queue[0].beats) if c == 0 else 1
            if room >= need:
                self.prefer = 1 - c
                return queue.popleft()
        return None

    async def _run(self) -> None:
        env = self.env
        edge = RisingEdge(env.dut.clk_i)
        self.tvalid.value = 0
        while True:
            await edge
            if env.in_reset:
                self.current = None
                self.valid = 0
                self.tvalid.value = 0
                continue
            # Handshake of the cycle that just ended
            if self.valid:
                packet = self.current
                if int(self.tready.value):
                    self.beats[packet.msg_class] += 1
                    self.beat += 1
                    if self.beat == len(packet.beats):
                        self.done_ids.append(packet.packet_id)
                        self.current = None
                elif self.beat:
                    self.stalls[packet.msg_class] += 1
                    self.stall_log.append((env.cycle, packet.msg_class, self.beat,
                                           self.starts[-1][3], len(packet.beats)))
            if self.current is not None:
                self._drive()
                continue

            # Packet boundary: read this cycle's space before offering
            await Timer(SETTLE_NS, unit="ns")
            try:
                space = int(self.space.value)
            except ValueError:
                space = 0
            packet = self._choose(space)
            if packet is not None:
                self.current = packet
                self.beat = 0
                self.starts.append((env.cycle, packet.msg_class, len(packet.beats),
                                    space_of(space, self.node, packet.msg_class)))
            self._drive()


# -----------------------------------------------------------------------------
# Tile on the egress
# -----------------------------------------------------------------------------
class EgressTile:
    """Watches one node's AXI master and its class ready. Every head must have
    been picked in the previous cycle with its class ready high (interface
    datasheet, egress class ready), and a head of a class whose room is used
    up is an error. room[c] is None for unlimited room.

    Class ready is written only from the listeners, which run after the tile
    has read the levels of the cycle that just ended, so that a write always
    applies from the next cycle."""

    def __init__(self, env: MeshEnv, node: int, ready: ClassReady):
        self.env = env
        self.node = node
        self.ready = ready
        bus = env.dut.g_tb[node]
        self.tvalid = bus.m_axis_tvalid
        self.tready = bus.m_axis_tready
        self.tlast = bus.m_axis_tlast
        self.tuser = bus.m_axis_tuser
        self.tdata = bus.m_axis_tdata
        self.room: Dict[int, Optional[int]] = {c: None for c in range(NUM_CLASSES)}
        self.level = {c: ready.get(node, c) for c in range(NUM_CLASSES)}
        self.in_packet = False
        self.presented = False
        self.heads: List[tuple] = []
        self.tails: List[tuple] = []
        self.no_room = 0
        self.late_picks = 0
        self.listeners = []
        self._task = cocotb.start_soon(self._run())

    def set_ready(self, msg_class: int, level: int) -> None:
        """Class ready from the next cycle on."""
        self.ready.set(self.node, msg_class, level)

    async def _run(self) -> None:
        env = self.env
        edge = RisingEdge(env.dut.clk_i)
        while True:
            await edge
            # Levels that the egress saw in the cycle that just ended
            seen = {c: self.ready.get(self.node, c) for c in range(NUM_CLASSES)}
            level_before = self.level
            self.level = seen
            if env.in_reset:
                self.in_packet = False
                self.presented = False
                continue
            cycle = env.cycle
            valid = int(self.tvalid.value)
            event = None
            if valid:
                taken = int(self.tready.value)
                msg_class = int(self.tuser.value)
                tag = Tag.unpack(int(self.tdata.value) & ((1 << 64) - 1))
                if not self.in_packet and not self.presented:
                    self._head(cycle, msg_class, tag, level_before)
                    event = ("head", msg_class, tag)
                self.presented = not taken
                self.in_packet = True
                if taken and int(self.tlast.value):
                    self.in_packet = False
                    self.tails.append((cycle, msg_class, tag.packet_id))
                    event = ("tail", msg_class, tag)
                elif taken:
                    event = event or ("beat", msg_class, tag)
            for listener in self.listeners:
                listener(cycle, event)

    def _head(self, cycle: int, msg_class: int, tag: Tag, level_before) -> None:
        self.heads.append((cycle, msg_class, tag.packet_id, tag.length))
        if not level_before[msg_class]:
            self.late_picks += 1
            self.env.sb.error(cycle, "node %d presented a class %d head (packet %d) whose pick "
                              "cycle had class ready low" % (self.node, msg_class,
                                                             tag.packet_id))
        room = self.room[msg_class]
        if room is not None:
            if room <= 0:
                self.no_room += 1
                self.env.sb.error(cycle, "node %d presented class %d packet %d with no room "
                                  "left in the tile" % (self.node, msg_class, tag.packet_id))
            self.room[msg_class] = room - 1

# =============================================================================
# top_node.py : node testbench, links, credits and reset
# =============================================================================

import logging
import random
from collections import deque
from typing import Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from mesh_env import CLOCK_NS, RunConfig, TestFailure
from sw_model.packets import Header, Tag, make_beats
from sw_model.regulation import StateWord, reset_word
from sw_model.routing import (
    LOCAL, MODE_TRB, NORTH, NUM_DIRS, WEST, Coord, in_mesh, pack_coord, route, route_mask, step,
)
from top_ni import REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATE, ID_VALUE

NODE = Coord(1, 0, 0)
CLASS_SLOTS = 10
GUARANTEED_SLOTS = 2
VC_SLOTS = 8
IRQ_THROTTLE = 1 << 3
TEMP_W = 10
STATE_W = 25


# -----------------------------------------------------------------------------
# Sideband link, most significant field first
# -----------------------------------------------------------------------------
def sideband_pack(idle: int, temp: int, word: StateWord) -> int:
    return idle << (TEMP_W + STATE_W) | temp << STATE_W | word.pack()


def sideband_unpack(value: int):
    return (value >> (TEMP_W + STATE_W) & 0x3, value >> STATE_W & 0x3FF,
            StateWord.unpack(value & ((1 << STATE_W) - 1)))


# -----------------------------------------------------------------------------
# Sending rule of the class buffers
# -----------------------------------------------------------------------------
def may_send(outstanding: List[int], vc: int, thermal_en: bool = True) -> bool:
    """outstanding holds the flits of every VC sent and not yet credited; the
    other epoch VC of a class is vc ^ 2."""
    if not thermal_en:
        return outstanding[vc] + 1 <= VC_SLOTS
    return outstanding[vc] + 1 + max(outstanding[vc ^ 2], GUARANTEED_SLOTS) <= CLASS_SLOTS


# -----------------------------------------------------------------------------
# Flits
# -----------------------------------------------------------------------------
class Flit:
    def __init__(self, vc: int, head: bool, tail: bool, header: int, data: int):
        self.vc = vc
        self.head = head
        self.tail = tail
        self.header = header
        self.data = data

    def tag(self) -> Tag:
        return Tag.unpack(self.data & ((1 << 64) - 1))


class NodePacket:
    def __init__(self, packet_id: int, src: Coord, dst: Coord, msg_class: int, epoch: int,
                 beats: List[int], entry: int):
        self.packet_id = packet_id
        self.src = src
        self.dst = dst
        self.msg_class = msg_class
        self.epoch = epoch
        self.beats = beats
        self.entry = entry
        self.vc = epoch << 1 | msg_class
        self.mode = MODE_TRB
        self.lth = None
        self.received: List[int] = []
        self.out_port: Optional[int] = None
        self.head_cycle: Optional[int] = None
        self.out_head_cycle: Optional[int] = None


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class NodeEnv:
    """Drives every port of one node from a single per-cycle loop. After the
    edge that ends cycle n the loop reads what happened in cycle n and writes
    the inputs of cycle n+1."""

    def __init__(self, dut):
        self.dut = dut
        self.cfg = RunConfig()
        self.mesh = self.cfg.mesh
        self.mz = self.mesh[2]
        self.rng = random.Random(self.cfg.seed)
        self.log = logging.getLogger("cocotb.node_env")
        self.cycle = 0
        self.in_reset = True
        self.failures: List[str] = []
        self.next_id = 1
        self.packets: Dict[int, NodePacket] = {}
        self.link_queue = [deque() for _ in range(NUM_DIRS)]
        self.link_outstanding = [[0] * 4 for _ in range(NUM_DIRS)]
        self.hold_credits = [False] * NUM_DIRS
        self.owed_credits = [deque() for _ in range(NUM_DIRS)]
        self.axi_queue = deque()
        self.sink_ready = True
        self.out_flits = [[] for _ in range(NUM_DIRS)]
        self.credit_events = [[] for _ in range(NUM_DIRS)]
        self.delivered: List[tuple] = []
        self.accepted: List[tuple] = []
        self.sideband_word = reset_word(self.mz)
        self.sideband_pulse: Optional[StateWord] = None
        self.quiet_failures: List[str] = []
        self.release_one = [0] * NUM_DIRS
        self.credit_driven = [[] for _ in range(NUM_DIRS)]
        self.pulse_driven = False
        self.release_request = False
        self.released = Event()
        self.release_cycle = 0

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles: int = 6) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("s_axis_tvalid", "s_axis_tdata", "s_axis_tlast", "s_axis_tdest",
                     "s_axis_tuser", "m_axis_tready", "psel", "penable", "pwrite", "paddr",
                     "pwdata", "pstrb", "pprot", "temp_code"):
            getattr(dut, name).value = 0
        for port in range(NUM_DIRS):
            link = dut.g_link[port]
            for name in ("in_valid", "in_vc", "in_head", "in_tail", "in_header", "in_data",
                         "credit_in_valid", "credit_in_vc"):
                getattr(link, name).value = 0
        self._drive_sideband(self.sideband_word)
        # Outputs are unknown until the reset has been seen at an edge
        self.quiet_armed = False
        cocotb.start_soon(self._loop())
        for _ in range(2):
            await RisingEdge(dut.clk_i)
        self.quiet_armed = True
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk_i)
        await self.release_reset()

    async def release_reset(self) -> None:
        """Returns right after the edge that ends the last reset cycle. The
        loop has written the inputs of the first cycle out of reset, and
        rst_ni rises 1 ns later, as from the mesh's synchronizer."""
        self.released.clear()
        self.release_request = True
        await self.released.wait()

    async def _raise_reset(self) -> None:
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 1

    async def assert_reset(self, cycles: int = 4) -> None:
        await Timer(CLOCK_NS * 3 / 8, unit="ns")
        self.dut.rst_ni.value = 0
        self.in_reset = True
        await Timer(1, unit="ns")
        self.check_quiet("just after rst_ni fell")
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    def forget_traffic(self) -> None:
        for port in range(NUM_DIRS):
            self.link_queue[port].clear()
            self.link_outstanding[port] = [0] * 4
            self.owed_credits[port].clear()
        self.axi_queue.clear()
        for packet_id in list(self.packets):
            packet = self.packets[packet_id]
            if len(packet.received) < len(packet.beats):
                del self.packets[packet_id]

    def check_quiet(self, when: str) -> None:
        dut = self.dut
        checks = [("TREADY", dut.s_axis_tready), ("TVALID", dut.m_axis_tvalid),
                  ("PREADY", dut.pready), ("link valid", dut.mon_flit_valid),
                  ("credit valid", dut.mon_credit_valid)]
        for name, handle in checks:
            value = handle.value
            if not value.is_resolvable or int(value) != 0:
                self.quiet_failures.append("%s is %s %s" % (name, value, when))

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def make_packet(self, src: Coord, dst: Coord, length: int, msg_class: int = 0,
                    epoch: int = 0, entry: int = LOCAL) -> NodePacket:
        packet_id = self.next_id
        self.next_id += 1
        beats = make_beats(self.rng, packet_id, entry, length)
        packet = NodePacket(packet_id, Coord(*src), Coord(*dst), msg_class, epoch, beats, entry)
        packet.lth = self.mz
        self.packets[packet_id] = packet
        return packet

    def offer_axi(self, dst: Coord, length: int, msg_class: int = 0) -> NodePacket:
        packet = self.make_packet(NODE, dst, length, msg_class)
        for index, beat in enumerate(packet.beats):
            self.axi_queue.append((beat, index == length - 1, pack_coord(dst), msg_class))
        return packet

    def offer_link(self, port: int, src: Coord, dst: Coord, length: int,
                   msg_class: int = 0, epoch: int = 0) -> NodePacket:
        """A packet arriving on input port, sent by the neighbor there."""
        packet = self.make_packet(src, dst, length, msg_class, epoch, port)
        mask = route_mask(NODE, src, dst, MODE_TRB, self.mz, self.mz, self.cfg.nonminimal_en)
        header = Header(dst, src, msg_class, MODE_TRB, self.mz, epoch, mask).pack()
        for index, beat in enumerate(packet.beats):
            self.link_queue[port].append(
                Flit(packet.vc, index == 0, index == length - 1, header, beat))
        return packet

    def _drive_sideband(self, word: StateWord) -> None:
        """The parent at -x sends the state word; (1,0,0) has no children,
        so every other sideband input is idle at zero, as in the mesh."""
        for port in range(NUM_DIRS):
            value = sideband_pack(0, 0, word) if port == WEST else 0
            self.dut.g_link[port].sb_in_bits.value = value

    # -------------------------------------------------------------------------
    # Per-cycle loop
    # -------------------------------------------------------------------------
    async def _loop(self) -> None:
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        links = [dut.g_link[port] for port in range(NUM_DIRS)]
        while True:
            await edge
            self.cycle += 1
            if self.in_reset:
                if self.quiet_armed:
                    self.check_quiet("in reset at edge %d" % self.cycle)
                if self.release_request:
                    self.release_request = False
                    self.in_reset = False
                    self.release_cycle = self.cycle
                    self._drive(links)
                    cocotb.start_soon(self._raise_reset())
                    self.released.set()
                else:
                    self._drive_idle(links)
                continue
            self._observe(links)
            self._drive(links)

    def _drive_idle(self, links) -> None:
        for link in links:
            link.in_valid.value = 0
            link.credit_in_valid.value = 0
        self.dut.s_axis_tvalid.value = 0

    def _observe(self, links) -> None:
        dut = self.dut
        try:
            flit_valid = int(dut.mon_flit_valid.value)
            credit_valid = int(dut.mon_credit_valid.value)
            in_fire = int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value)
            out_fire = int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value)
        except ValueError:
            self.fail("unknown value on a valid or handshake in cycle %d" % self.cycle)
            return

        # Credits returned by the node for flits it received
        for port in range(NUM_DIRS):
            if credit_valid >> port & 1:
                vc = int(links[port].credit_out_vc.value)
                self.credit_events[port].append((self.cycle, vc))
                self.link_outstanding[port][vc] -= 1
                if self.link_outstanding[port][vc] < 0:
                    self.fail("credit on port %d VC %d with no flit outstanding, cycle %d"
                              % (port, vc, self.cycle))

        # Flits sent by the node
        for port in range(NUM_DIRS):
            if flit_valid >> port & 1:
                link = links[port]
                flit = Flit(int(link.out_vc.value), bool(link.out_head.value),
                            bool(link.out_tail.value), int(link.out_header.value),
                            int(link.out_data.value))
                self.out_flits[port].append((self.cycle, flit))
                self._check_out_flit(port, flit)
                self.owed_credits[port].append(flit.vc)

        # AXI transfers
        if in_fire:
            self.accepted.append((self.cycle, self.axi_queue.popleft()))
        if out_fire:
            self._check_delivery(int(dut.m_axis_tdata.value), int(dut.m_axis_tlast.value),
                                 int(dut.m_axis_tid.value), int(dut.m_axis_tuser.value))

    def _drive(self, links) -> None:
        dut = self.dut

        # Link inputs, one flit per cycle while the node's VC has a credit
        for port in range(NUM_DIRS):
            link = links[port]
            queue = self.link_queue[port]
            if queue and may_send(self.link_outstanding[port], queue[0].vc,
                                  self.cfg.thermal_en):
                flit = queue.popleft()
                self.link_outstanding[port][flit.vc] += 1
                link.in_valid.value = 1
                link.in_vc.value = flit.vc
                link.in_head.value = int(flit.head)
                link.in_tail.value = int(flit.tail)
                link.in_header.value = flit.header
                link.in_data.value = flit.data
                if flit.head:
                    self.packets[flit.tag().packet_id].head_cycle = self.cycle + 1
            else:
                link.in_valid.value = 0

        # Credits back to the node for flits it sent, unless withheld
        for port in range(NUM_DIRS):
            link = links[port]
            release = self.release_one[port] > 0
            if self.owed_credits[port] and (release or not self.hold_credits[port]):
                if self.hold_credits[port]:
                    self.release_one[port] -= 1
                link.credit_in_valid.value = 1
                link.credit_in_vc.value = self.owed_credits[port].popleft()
                self.credit_driven[port].append(self.cycle + 1)
            else:
                link.credit_in_valid.value = 0

        # AXI slave and master
        if self.axi_queue:
            beat, last, tdest, tuser = self.axi_queue[0]
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tdata.value = beat
            dut.s_axis_tlast.value = int(last)
            dut.s_axis_tdest.value = tdest
            dut.s_axis_tuser.value = tuser
        else:
            dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = int(self.sink_ready)

        # Sideband word from the parent, with an optional one-cycle pulse
        if self.sideband_pulse is not None:
            self._drive_sideband(self.sideband_pulse)
            self.sideband_pulse = None
            self.pulse_driven = True
        elif self.pulse_driven:
            self._drive_sideband(self.sideband_word)
            self.pulse_driven = False

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def fail(self, message: str) -> None:
        self.log.error(message)
        self.failures.append(message)

    def _check_out_flit(self, port: int, flit: Flit) -> None:
        tag = flit.tag()
        packet = self.packets.get(tag.packet_id)
        if packet is None:
            self.fail("port %d sent unknown flit with tag %s in cycle %d" % (port, tag, self.cycle))
            return
        if flit.head:
            header = Header.unpack(flit.header)
            permitted = route(NODE, packet.src, packet.dst, packet.mode, packet.lth, self.mz,
                              self.cfg.nonminimal_en)
            if port not in permitted:
                self.fail("packet %d left on port %d, permitted %s"
                          % (packet.packet_id, port, sorted(permitted)))
            neighbor = step(NODE, port)
            if not in_mesh(neighbor, self.mesh):
                self.fail("packet %d left the mesh on port %d" % (packet.packet_id, port))
            else:
                expected = route_mask(neighbor, packet.src, packet.dst, packet.mode, packet.lth,
                                      self.mz, self.cfg.nonminimal_en)
                if header.route_mask != expected:
                    self.fail("packet %d route mask 0x%02x, expected 0x%02x at %s"
                              % (packet.packet_id, header.route_mask, expected, neighbor))
            stamp = (header.dst, header.src, header.msg_class, header.mode, header.lth,
                     header.epoch)
            wanted = (packet.dst, packet.src, packet.msg_class, packet.mode, packet.lth,
                      packet.epoch)
            if stamp != wanted:
                self.fail("packet %d header %s, expected %s" % (packet.packet_id, stamp, wanted))
            packet.out_port = port
            packet.out_head_cycle = self.cycle
        if flit.vc != packet.vc:
            self.fail("packet %d on VC %d, expected %d" % (packet.packet_id, flit.vc, packet.vc))
        if packet.out_port != port:
            self.fail("packet %d flit on port %d, head went to %s"
                      % (packet.packet_id, port, packet.out_port))
        self._take_beat(packet, flit.data, flit.tail)

    def _take_beat(self, packet: NodePacket, data: int, last: bool) -> None:
        index = len(packet.received)
        if index >= len(packet.beats) or packet.beats[index] != data:
            self.fail("packet %d beat %d wrong or extra in cycle %d"
                      % (packet.packet_id, index, self.cycle))
            return
        packet.received.append(data)
        if bool(last) != (index == len(packet.beats) - 1):
            self.fail("packet %d tail marker wrong on beat %d" % (packet.packet_id, index))

    def _check_delivery(self, data: int, last: int, tid: int, tuser: int) -> None:
        tag = Tag.unpack(data & ((1 << 64) - 1))
        packet = self.packets.get(tag.packet_id)
        if packet is None:
            self.fail("delivered unknown beat %s in cycle %d" % (tag, self.cycle))
            return
        if packet.dst != NODE:
            self.fail("packet %d for %s delivered here" % (packet.packet_id, packet.dst))
        if tid != pack_coord(packet.src) or tuser != packet.msg_class:
            self.fail("packet %d TID 0x%02x TUSER %d" % (packet.packet_id, tid, tuser))
        if not packet.received:
            packet.out_port = LOCAL
            packet.out_head_cycle = self.cycle
        self.delivered.append((self.cycle, packet.packet_id))
        self._take_beat(packet, data, last)

    def outstanding(self) -> List[NodePacket]:
        return [p for p in self.packets.values() if len(p.received) < len(p.beats)]

    async def wait_done(self, limit: int, what: str) -> None:
        start = self.cycle
        while self.outstanding() or self.axi_queue or any(self.link_queue):
            await RisingEdge(self.dut.clk_i)
            if self.cycle - start > limit:
                waiting = [(p.packet_id, p.src, p.dst, len(p.received))
                           for p in self.outstanding()[:6]]
                raise TestFailure("watchdog: %s not done after %d cycles: %s"
                                  % (what, limit, waiting))
        for _ in range(12):
            await RisingEdge(self.dut.clk_i)

    def credits_home(self) -> None:
        for port in range(NUM_DIRS):
            if self.link_outstanding[port] != [0] * 4:
                self.fail("port %d has flits %s outstanding after the traffic, expected none"
                          % (port, self.link_outstanding[port]))

    def finish(self) -> None:
        problems = self.quiet_failures + self.failures
        if problems:
            raise TestFailure("%d problems, first: %s" % (len(problems), "; ".join(problems[:4])))

    # -------------------------------------------------------------------------
    # APB, driven from the test
    # -------------------------------------------------------------------------
    async def apb(self, address: int, write: bool = False, value: int = 0):
        """Setup phase in the next cycle, access in the one after; returns
        (data, PREADY, PSLVERR) sampled at the end of the access phase."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = value
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk_i)
        dut.penable.value = 1
        await RisingEdge(dut.clk_i)
        ready = int(dut.pready.value)
        error = int(dut.pslverr.value)
        data = int(dut.prdata.value) if dut.prdata.value.is_resolvable else None
        dut.psel.value = 0
        dut.penable.value = 0
        return data, ready, error


async def cycles(env: NodeEnv, count: int) -> None:
    for _ in range(count):
        await RisingEdge(env.dut.clk_i)


# -----------------------------------------------------------------------------
# Every port used in the first cycle out of reset
# -----------------------------------------------------------------------------
@cocotb.test()
async def node_first_cycle(dut):
    env = NodeEnv(dut)
    await env.start()
    west_src = Coord(0, 0, 0)
    north_src = Coord(1, 1, 0)

    for round_ in range(2):
        await env.assert_reset(5)
        env.forget_traffic()
        env.accepted.clear()
        env.sink_ready = True

        # Link flits, an AXI beat and a sideband pulse in the first cycle
        through = env.offer_link(WEST, west_src, Coord(1, 1, 1), 3, msg_class=round_)
        local = env.offer_link(NORTH, north_src, NODE, 2, msg_class=1 - round_)
        sent = env.offer_axi(west_src, 2, msg_class=round_)
        env.sideband_pulse = env.sideband_word._replace(throttle=1)
        await env.release_reset()
        first = env.release_cycle + 1

        # APB setup phase in the first cycle: a write, then a read
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(round_ == 0)
        dut.paddr.value = REG_IRQ_ENABLE if round_ == 0 else REG_ID
        dut.pwdata.value = 0x1F
        dut.pstrb.value = 0xF
        await FallingEdge(dut.clk_i)
        if int(dut.pready.value) or int(dut.s_axis_tready.value):
            env.fail("round %d: PREADY %d and TREADY %d in the first cycle out of reset, "
                     "expected both low" % (round_, int(dut.pready.value),
                                            int(dut.s_axis_tready.value)))
        await RisingEdge(dut.clk_i)
        dut.penable.value = 1
        await RisingEdge(dut.clk_i)
        ready, error = int(dut.pready.value), int(dut.pslverr.value)
        data = int(dut.prdata.value) if dut.prdata.value.is_resolvable else None
        dut.psel.value = 0
        dut.penable.value = 0
        if not ready or error:
            env.fail("round %d: APB access begun in the first cycle: PREADY %d PSLVERR %d"
                     % (round_, ready, error))
        if round_ == 1 and data != ID_VALUE:
            env.fail("round 1: ID read begun in the first cycle gave %s" % data)

        await env.wait_done(400, "first-cycle packets")

        # Ingress beat offered in the first cycle, accepted in the second
        if not env.accepted or env.accepted[0][0] != first + 1:
            env.fail("round %d: first AXI beat accepted in cycle %s, expected the second "
                     "cycle out of reset, %d" % (round_, env.accepted[0][0] if env.accepted
                                                 else None, first + 1))

        # Link flits taken in the first cycle, forwarded three cycles later
        for packet in (through, local):
            if packet.head_cycle != first:
                env.fail("round %d: packet %d head offered in cycle %s, not the first"
                         % (round_, packet.packet_id, packet.head_cycle))
        if through.out_head_cycle != first + 3:
            env.fail("round %d: head of the through packet on its next link in cycle %s, "
                     "expected %d" % (round_, through.out_head_cycle, first + 3))
        # Two cycles in each NI and three in the router (datasheet, section 5.1)
        if local.out_port != LOCAL or local.out_head_cycle != first + 5:
            env.fail("round %d: packet to this node delivered on port %s from cycle %s, "
                     "expected the AXI master from cycle %d"
                     % (round_, local.out_port, local.out_head_cycle, first + 5))
        if sent.out_port != WEST or sent.out_head_cycle != first + 6:
            env.fail("round %d: AXI packet to (0,0,0) left on port %s in cycle %s, expected "
                     "West in cycle %d" % (round_, sent.out_port, sent.out_head_cycle, first + 6))

        env.log.info("round %d: first cycle %d, AXI beats accepted in %s, through head out "
                     "in %s on port %s, local delivery from %s", round_, first,
                     [cycle for cycle, _ in env.accepted], through.out_head_cycle,
                     through.out_port, local.out_head_cycle)

        # One credit per link flit, on its own port and VC
        for port, packet in ((WEST, through), (NORTH, local)):
            credits = [vc for cycle, vc in env.credit_events[port] if cycle >= first]
            if credits != [packet.vc] * len(packet.beats):
                env.fail("round %d: credits on port %d were %s" % (round_, port, credits))
            env.credit_events[port].clear()
        env.credits_home()

        # Results of the register write and the sideband pulse
        if round_ == 0:
            value, _, _ = await env.apb(REG_IRQ_ENABLE)
            if value != 0x1F:
                env.fail("IRQ_ENABLE written in the first cycle reads %s" % value)
        status, _, _ = await env.apb(REG_IRQ_STATUS)
        if status is None or not status & IRQ_THROTTLE:
            env.fail("round %d: throttle flag raised on the sideband in the first cycle "
                     "did not set THROTTLE, IRQ_STATUS %s" % (round_, status))
        await env.apb(REG_IRQ_STATUS, write=True, value=0x1F)

    # A pulse of the throttle flag during reset is not taken
    await env.assert_reset(4)
    env._drive_sideband(env.sideband_word._replace(throttle=1))
    env.pulse_driven = True
    await RisingEdge(dut.clk_i)
    await env.release_reset()
    await cycles(env, 4)
    status, _, _ = await env.apb(REG_IRQ_STATUS)
    if status is None or status & IRQ_THROTTLE:
        env.fail("throttle flag pulsed in reset set THROTTLE, IRQ_STATUS %s" % status)

    # Partial toward the parent: own code, idle flag of the set not in use
    dut.temp_code.value = 0x155
    await cycles(env, 20)
    idle, temp, _ = sideband_unpack(int(dut.g_link[WEST].sb_out_bits.value))
    if temp != 0x155 or idle != 0b10:
        env.fail("partial to the parent: idle %s temperature 0x%03x, expected 0b10 and 0x155"
                 % (bin(idle), temp))

    # State word from the parent: a new epoch is adopted and stamped
    word = env.sideband_word._replace(epoch=1, drained=0)
    env.sideband_word = word
    env._drive_sideband(word)
    await cycles(env, 8)
    state, _, _ = await env.apb(REG_STATE)
    if state is None or (state >> 4 & 1, state >> 7 & 1) != (1, 1):
        env.fail("STATE 0x%s after epoch 1 on the sideband" % state)
    packet = env.offer_axi(west_src, 2)
    packet.epoch = 1
    packet.vc = 2
    await env.wait_done(200, "packet in epoch 1")
    env.finish()


# -----------------------------------------------------------------------------
# Credit protocol on the link outputs
# -----------------------------------------------------------------------------
@cocotb.test()
async def node_credits(dut):
    env = NodeEnv(dut)
    await env.start()
    west = Coord(0, 0, 0)

    # Eight flits of one VC go out without a credit back, then the link stops.
    # The short packet goes first, so that the flit left waiting is a body
    # flit, which needs no new output selection once a credit returns.
    env.hold_credits[WEST] = True
    env.offer_axi(west, 2, msg_class=0)
    env.offer_axi(west, 8, msg_class=0)
    await cycles(env, 40)
    if len(env.out_flits[WEST]) != VC_SLOTS:
        env.fail("%d flits sent on VC 0 with credits withheld, expected %d"
                 % (len(env.out_flits[WEST]), VC_SLOTS))

    # The other class of the port has its own class buffer
    env.offer_axi(west, 3, msg_class=1)
    await cycles(env, 30)
    on_vc1 = [flit for _, flit in env.out_flits[WEST] if flit.vc == 1]
    if len(on_vc1) != 3:
        env.fail("%d flits of VC 1 sent while VC 0 was out of credits, expected 3"
                 % len(on_vc1))

    # A credit returned in cycle c is spent from c+1, so the flit is on the
    # link in c+3
    sent_before = len(env.out_flits[WEST])
    env.release_one[WEST] = 1
    await cycles(env, 12)
    returned = env.credit_driven[WEST][-1]
    after = [cycle for cycle, _ in env.out_flits[WEST][sent_before:]]
    if after != [returned + 3]:
        env.fail("one VC 0 credit returned in cycle %d gave flits in cycles %s, expected one "
                 "in cycle %d" % (returned, after, returned + 3))

    # The rest of the credits let the packet finish at one flit per cycle
    env.hold_credits[WEST] = False
    await env.wait_done(200, "packets after the credits")
    vc0 = [cycle for cycle, flit in env.out_flits[WEST] if flit.vc == 0]
    if len(vc0) != 10:
        env.fail("%d flits of the two packets seen, expected 10" % len(vc0))
    env.credits_home()

    # Input side: with TREADY low the node's buffers for VC 0 fill and the
    # credits stop; they all come home once the packets are delivered
    env.sink_ready = False
    for _ in range(5):
        env.offer_link(WEST, west, NODE, 4, msg_class=0)
    await cycles(env, 60)
    if env.link_outstanding[WEST][0] != VC_SLOTS:
        env.fail("input VC 0 of port West has %d flits outstanding with TREADY low, "
                 "expected %d" % (env.link_outstanding[WEST][0], VC_SLOTS))
    env.log.info("flits taken with TREADY low: %d of 20", 20 - len(env.link_queue[WEST]))
    env.sink_ready = True
    await env.wait_done(400, "blocked local packets")
    env.credits_home()
    env.finish()


# -----------------------------------------------------------------------------
# Reset in mid-traffic on every port
# -----------------------------------------------------------------------------
@cocotb.test()
async def node_reset_traffic(dut):
    env = NodeEnv(dut)
    await env.start()
    neighbors = {port: step(NODE, port) for port in range(NUM_DIRS)
                 if in_mesh(step(NODE, port), env.mesh)}
    targets = list(neighbors.values()) + [NODE]

    def load(count: int) -> None:
        for _ in range(count):
            env.offer_axi(env.rng.choice(targets), env.rng.randint(2, 8), env.rng.randint(0, 1))
            for port, src in neighbors.items():
                choices = [t for t in targets if t != src]
                env.offer_link(port, src, env.rng.choice(choices), env.rng.randint(2, 8),
                               env.rng.randint(0, 1))

    # Traffic with backpressure on every port, then reset in the middle
    load(12)
    for _ in range(env.rng.randint(40, 70)):
        await RisingEdge(dut.clk_i)
        env.sink_ready = env.rng.random() > 0.3
        for port in neighbors:
            env.hold_credits[port] = env.rng.random() < 0.3
    in_flight = len(env.outstanding())
    if in_flight == 0:
        env.fail("no packet in flight at the reset")
    await env.assert_reset(6)
    env.forget_traffic()
    env.sink_ready = True
    env.hold_credits = [False] * NUM_DIRS
    await env.release_reset()

    # Nothing outstanding: eight flits of each class leave every output with
    # no credit returned, one output at a time
    for port, dst in neighbors.items():
        env.hold_credits[port] = True
        before = len(env.out_flits[port])
        for msg_class in (0, 1, 0, 1):
            env.offer_axi(dst, 8, msg_class)
        await cycles(env, 50)
        counts = [0, 0, 0, 0]
        for _, flit in env.out_flits[port][before:]:
            counts[flit.vc] += 1
        if counts != [VC_SLOTS, VC_SLOTS, 0, 0]:
            env.fail("port %d sent %s flits per VC after reset with no credit back, expected "
                     "eight on VC 0 and 1" % (port, counts))
        env.hold_credits[port] = False
        await env.wait_done(200, "packets on port %d" % port)

    # Input buffers empty: eight flits of each VC on every input at once
    for port, src in neighbors.items():
        for msg_class in (0, 1):
            env.offer_link(port, src, NODE, 8, msg_class)
    load(6)
    await env.wait_done(3000, "traffic after reset")
    env.credits_home()
    env.log.info("%d packets in flight at the reset", in_flight)
    env.finish()

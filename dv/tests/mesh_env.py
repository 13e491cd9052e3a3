# =============================================================================
# mesh_env.py : cocotb environment of the mesh testbench
# =============================================================================

import logging
import os
import random
from typing import Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from sw_model.packets import KIND_OK, Packet, PacketFactory
from sw_model.regulation import StateWord, check_word_change, reset_word
from sw_model.thermal import ThermalPlant
from sw_model.routing import NUM_DIRS, Coord, minimal_hops
from sw_model.scoreboard import Scoreboard

from perf_monitor import PerfMonitor

CLOCK_NS = 4


# -----------------------------------------------------------------------------
# Run settings from the makefile
# -----------------------------------------------------------------------------
class RunConfig:
    def __init__(self):
        dims = os.environ.get("SW_MESH", "2x2x2").split("x")
        self.mesh = tuple(int(d) for d in dims)
        self.seed = int(os.environ.get("SW_SEED", "1"))
        self.thermal_en = os.environ.get("SW_THERMAL_EN", "1") == "1"
        self.nonminimal_en = os.environ.get("SW_NONMINIMAL_EN", "1") == "1"
        self.random_init = os.environ.get("SW_RANDOM_INIT", "0") == "1"
        self.perf_monitor = os.environ.get("SW_PERF_MONITOR", "1") == "1"

    @property
    def num_nodes(self) -> int:
        return self.mesh[0] * self.mesh[1] * self.mesh[2]


class TestFailure(AssertionError):
    pass


def bool_pattern(rng: random.Random, probability: float):
    while True:
        yield rng.random() < probability


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class MeshEnv:
    def __init__(self, dut, config: Optional[RunConfig] = None):
        self.dut = dut
        self.cfg = config or RunConfig()
        self.rng = random.Random(self.cfg.seed)
        self.log = logging.getLogger("cocotb.mesh_env")
        self.mesh = self.cfg.mesh
        self.num_nodes = self.cfg.num_nodes
        self.num_links = self.num_nodes * NUM_DIRS
        self.sb = Scoreboard(self.mesh, self.cfg.thermal_en, self.cfg.nonminimal_en)
        self.factory = PacketFactory(self.rng, self.mesh)
        self.cycle = 0
        self.in_reset = True
        self.sources: List[AxiStreamSource] = []
        self.sinks: List[AxiStreamSink] = []
        self.apb: Dict[int, ApbMaster] = {}
        self.flits_accepted = 0
        self.node_accepted = [0] * self.num_nodes
        self.flits_delivered = 0
        self.link_flits = [0] * self.num_links
        self.node_flits = [0] * self.num_nodes
        self.ctrl_word: Optional[StateWord] = None
        self.ctrl_events: List[tuple] = []
        self._tasks = []

        for name in ("cocotb.sw_mesh_tb", "cocotb.apb_host"):
            logging.getLogger(name).setLevel(logging.WARNING)

    # -------------------------------------------------------------------------
    # Geometry
    # -------------------------------------------------------------------------
    def coord(self, k: int) -> Coord:
        return self.sb.coord(k)

    def index(self, coord) -> int:
        return self.sb.index(coord)

    def all_coords(self) -> List[Coord]:
        return [self.coord(k) for k in range(self.num_nodes)]

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, reset_cycles: int = 8) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for k in range(self.num_nodes):
            node = dut.g_tb[k]
            node.psel.value = 0
            node.penable.value = 0
            node.pwrite.value = 0
            node.paddr.value = 0
            node.pwdata.value = 0
            node.pstrb.value = 0
            node.pprot.value = 0
            node.temp_code.value = 0
            node.m_axis_tready.value = 0
            node.s_axis_tvalid.value = 0
        for k in range(self.num_nodes):
            node = dut.g_tb[k]
            source = AxiStreamSource(AxiStreamBus.from_prefix(node, "s_axis"), dut.clk_i,
                                     dut.rst_ni, reset_active_level=False, byte_size=256)
            sink = AxiStreamSink(AxiStreamBus.from_prefix(node, "m_axis"), dut.clk_i,
                                 dut.rst_ni, reset_active_level=False, byte_size=256)
            source.log.setLevel(logging.WARNING)
            sink.log.setLevel(logging.WARNING)
            self.sources.append(source)
            self.sinks.append(sink)
        self._header_handles = [dut.mon_link_header[i] for i in range(self.num_links)]
        self._tag_handles = [dut.mon_link_tag[i] for i in range(self.num_links)]
        self._vc_handles = [dut.mon_link_vc[i] for i in range(self.num_links)]
        self._in_tag_handles = [dut.mon_in_tag[k] for k in range(self.num_nodes)]
        self._tasks.append(cocotb.start_soon(self._monitor()))
        for k in range(self.num_nodes):
            self._tasks.append(cocotb.start_soon(self._collect(k)))
        await ClockCycles(dut.clk_i, reset_cycles)
        await self.release_reset()

    async def release_reset(self) -> None:
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 1
        # The mesh leaves reset on the second edge after rst_ni rises
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        self.in_reset = False

    async def assert_reset(self, cycles: int = 4) -> None:
        self.in_reset = True
        self.ctrl_word = None
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)

    def forget_traffic(self) -> int:
        """Drops every packet that a reset lost; returns how many."""
        lost = 0
        for source in self.sources:
            source.clear()
        for sink in self.sinks:
            sink.clear()
        for packet_id in list(self.sb.packets):
            packet = self.sb.packets[packet_id]
            if packet.delivered == 0:
                del self.sb.packets[packet_id]
                lost += 1
        return lost

    # -------------------------------------------------------------------------
    # Monitors
    # -------------------------------------------------------------------------
    async def _monitor(self) -> None:
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        head_handle = dut.mon_link_head
        valid_handle = dut.mon_link_valid
        in_fire_handle = dut.mon_in_fire
        out_fire_handle = dut.mon_out_fire
        out_last_handle = dut.mon_out_last
        out_tag_handles = [dut.mon_out_tag[k] for k in range(self.num_nodes)]
        ctrl_handle = dut.mon_ctrl_state
        nodes_per_link = NUM_DIRS
        while True:
            await edge
            self.cycle += 1
            if self.in_reset:
                continue
            try:
                heads = int(head_handle.value)
                valids = int(valid_handle.value)
                in_fire = int(in_fire_handle.value)
                out_fire = int(out_fire_handle.value)
                ctrl = int(ctrl_handle.value)
            except ValueError:
                self.sb.error(self.cycle, "unknown value on a link valid, handshake or state word")
                continue

            # Link flits
            if valids:
                link = 0
                bits = valids
                while bits:
                    if bits & 1:
                        self.link_flits[link] += 1
                        self.node_flits[link // nodes_per_link] += 1
                    bits >>= 1
                    link += 1
            if heads:
                link = 0
                bits = heads
                while bits:
                    if bits & 1:
                        k, port = divmod(link, nodes_per_link)
                        header = int(self._header_handles[link].value)
                        tag = int(self._tag_handles[link].value)
                        vc = int(self._vc_handles[link].value)
                        self.sb.hop(self.cycle, k, port, header, tag, vc)
                    bits >>= 1
                    link += 1

            # Ingress acceptances and egress deliveries
            if in_fire:
                self.flits_accepted += bin(in_fire).count("1")
                k = 0
                bits = in_fire
                while bits:
                    if bits & 1:
                        self.node_accepted[k] += 1
                        self.sb.accepted(self.cycle, k, int(self._in_tag_handles[k].value))
                    bits >>= 1
                    k += 1
            if out_fire:
                self.flits_delivered += bin(out_fire).count("1")
                out_last = int(out_last_handle.value)
                k = 0
                while out_last:
                    if out_last & 1:
                        self.sb.tail_accepted(self.cycle, k, int(out_tag_handles[k].value))
                    out_last >>= 1
                    k += 1

            # Controller word of the root
            word = StateWord.unpack(ctrl)
            if self.ctrl_word is None and self.cfg.thermal_en:
                expected = reset_word(self.mesh[2])
                if (word.mode, word.lth, word.epoch, word.drained) != (
                        expected.mode, expected.lth, expected.epoch, expected.drained):
                    self.sb.error(self.cycle, "state word %s after reset" % (word,))
            if self.ctrl_word is not None and word != self.ctrl_word:
                old = self.ctrl_word
                self.ctrl_events.append((self.cycle, old, word))
                for problem in check_word_change(old, word, self.mesh[2]):
                    self.sb.error(self.cycle, "state word %s -> %s: %s" % (old, word, problem))
                if word.epoch != old.epoch:
                    self.sb.epoch_flip(self.cycle, word.epoch)
                if word.drained and not old.drained:
                    self.sb.drained_set(self.cycle, word.epoch)
                    self._check_links_clear(word.epoch ^ 1, valids)
            self.ctrl_word = word

    def _check_links_clear(self, old_epoch: int, valids: int) -> None:
        """No flit or credit of the old epoch set may be on a link when the
        drain is confirmed."""
        link = 0
        while valids:
            if valids & 1 and (int(self._vc_handles[link].value) >> 1) == old_epoch:
                self.sb.error(self.cycle, "drained with an old-epoch flit on link %d" % link)
            valids >>= 1
            link += 1
        credits = int(self.dut.mon_credit_valid.value)
        link = 0
        while credits:
            if credits & 1:
                k, port = divmod(link, NUM_DIRS)
                credit = int(self.dut.u_mesh.link_credit[k][port].value)
                if ((credit & 0x3) >> 1) == old_epoch:
                    self.sb.error(self.cycle, "drained with an old-epoch credit on link %d" % link)
            credits >>= 1
            link += 1

    async def _collect(self, k: int) -> None:
        sink = self.sinks[k]
        while True:
            frame = await sink.recv(compact=False)
            self.sb.delivered(self.cycle, k, list(frame.tdata), list(frame.tid), list(frame.tuser))

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def frame_of(self, packet: Packet) -> AxiStreamFrame:
        return AxiStreamFrame(tdata=list(packet.beats), tdest=packet.tdest, tuser=packet.msg_class)

    def send(self, packet: Packet) -> None:
        self.sb.add(packet)
        self.sources[packet.src_node].send_nowait(self.frame_of(packet))

    async def send_wait(self, packet: Packet) -> None:
        self.sb.add(packet)
        await self.sources[packet.src_node].send(self.frame_of(packet))

    def random_packet(self, src_node: int, dst_node: int, length: Optional[int] = None,
                      msg_class: Optional[int] = None, kind: str = KIND_OK) -> Packet:
        if length is None:
            length = self.rng.randint(2, 8)
        if msg_class is None:
            msg_class = self.rng.randint(0, 1)
        return self.factory.make(self.coord(src_node), self.coord(dst_node), msg_class, length,
                                 kind)

    def set_sink_backpressure(self, probability: float) -> None:
        """Each sink holds TREADY low with the given probability per cycle."""
        for sink in self.sinks:
            if probability > 0:
                sink.set_pause_generator(bool_pattern(random.Random(self.rng.random()),
                                                      probability))
            else:
                sink.clear_pause_generator()
                sink.pause = False

    def sources_idle(self) -> bool:
        return all(source.idle() for source in self.sources)

    # -------------------------------------------------------------------------
    # Completion
    # -------------------------------------------------------------------------
    async def wait_delivered(self, max_cycles: int, what: str = "traffic") -> int:
        """Waits until every offered packet is delivered; the cycle watchdog
        fails the test when that takes longer than max_cycles."""
        start = self.cycle
        while True:
            await ClockCycles(self.dut.clk_i, 16)
            if self.sources_idle() and not self.sb.outstanding():
                await ClockCycles(self.dut.clk_i, 32)
                return self.cycle - start
            if self.cycle - start > max_cycles:
                waiting = self.sb.outstanding()
                detail = ", ".join(
                    "%d %s->%s hops %s" % (p.packet_id, p.src, p.dst,
                                          [(k, port) for _, k, port in p.hops])
                    for p in waiting[:8])
                raise TestFailure("watchdog: %s not delivered after %d cycles, %d packets "
                                  "outstanding: %s" % (what, max_cycles, len(waiting), detail))

    def check(self, final: bool = True) -> None:
        if final:
            self.sb.final_check(self.cycle)
        errors = self.sb.errors()
        for error in errors:
            self.log.error(error)
        if errors:
            raise TestFailure("%d scoreboard errors, first: %s" % (len(errors), errors[0]))

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def apb_master(self, k: int) -> ApbMaster:
        if k not in self.apb:
            master = ApbMaster(ApbBus(self.dut.g_tb[k]), self.dut.clk_i)
            master.log.setLevel(logging.WARNING)
            master.return_int = True
            self.apb[k] = master
        return self.apb[k]

    async def apb_read(self, k: int, address: int, error: bool = False) -> int:
        return await self.apb_master(k).read(address, error_expected=error)

    async def apb_write(self, k: int, address: int, value: int, error: bool = False,
                        strobe: int = -1) -> None:
        await self.apb_master(k).write(address, value, strb=strobe, error_expected=error)

    # -------------------------------------------------------------------------
    # Thermal plant in the loop
    # -------------------------------------------------------------------------
    def set_temperatures(self, codes: List[int]) -> None:
        for k, code in enumerate(codes):
            self.dut.g_tb[k].temp_code.value = code

    async def thermal_loop(self, plant: ThermalPlant, period: int, stop) -> None:
        """Every period cycles, heats the plant by each node's forwarded flits
        and drives the resulting sensor codes."""
        last = list(self.node_flits)
        self.set_temperatures(plant.codes())
        while not stop["now"]:
            await ClockCycles(self.dut.clk_i, period)
            rates = [(now - before) / period for now, before in zip(self.node_flits, last)]
            last = list(self.node_flits)
            plant.set_activity(rates)
            plant.advance(period)
            self.set_temperatures(plant.codes())

    # -------------------------------------------------------------------------
    # Helpers for tests
    # -------------------------------------------------------------------------
    def distance(self, a: int, b: int) -> int:
        return minimal_hops(self.coord(a), self.coord(b))

    def perf_monitor(self) -> Optional[PerfMonitor]:
        """Bandwidth-loss monitor, or None when the run turns it off
        (SW_PERF_MONITOR=0, for timing the monitor itself)."""
        if not self.cfg.perf_monitor:
            return None
        return PerfMonitor(self)

# =============================================================================
# axi_env.py : cocotb environment of the mesh with AXI5 tiles
# =============================================================================

import logging
import os
import random
from typing import Dict, List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi.stream import define_stream

from model.axi import (FIXED, INCR, OKAY, READ, WRAP, WRITE, Txn, beat_addresses, lane_mask,
                       local_offset, tile_address, txn_beat_addresses, NODE_LSB)
from model.memory import initial_byte, memory_btrace, memory_resp, memory_rtrace
from model.reference import Reference
from model import registers as regs

CLOCK_NS = 4
DEBUG = os.environ.get("AXI_DEBUG", "0") == "1"

# -----------------------------------------------------------------------------
# AXI5 channels with the trace, unique-ID and wakeup signals
# -----------------------------------------------------------------------------
AwBus, AwTxn, AwSource, AwSink, AwMonitor = define_stream(
    "Axi5AW", signals=["awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready"],
    optional_signals=["awlock", "awcache", "awprot", "awqos", "awregion", "awtrace", "awidunq",
                      "awakeup"])
WBus, WTxn, WSource, WSink, WMonitor = define_stream(
    "Axi5W", signals=["wdata", "wlast", "wvalid", "wready"], optional_signals=["wstrb", "wtrace"])
BBus, BTxn, BSource, BSink, BMonitor = define_stream(
    "Axi5B", signals=["bid", "bvalid", "bready"], optional_signals=["bresp", "btrace", "bidunq"])
ArBus, ArTxn, ArSource, ArSink, ArMonitor = define_stream(
    "Axi5AR", signals=["arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready"],
    optional_signals=["arlock", "arcache", "arprot", "arqos", "arregion", "artrace", "aridunq",
                      "awakeup"])
RBus, RTxn, RSource, RSink, RMonitor = define_stream(
    "Axi5R", signals=["rid", "rdata", "rlast", "rvalid", "rready"],
    optional_signals=["rresp", "rtrace", "ridunq"])


class TestFailure(AssertionError):
    pass


def pattern(rng: random.Random, probability: float):
    """Cycle-by-cycle pause pattern: True pauses the channel."""
    while True:
        yield rng.random() < probability


# -----------------------------------------------------------------------------
# Run settings from the makefile
# -----------------------------------------------------------------------------
class RunConfig:
    def __init__(self):
        self.mesh = tuple(int(d) for d in os.environ.get("AXI_MESH", "2x2x2").split("x"))
        self.seed = int(os.environ.get("AXI_SEED", "1"))
        self.pools = os.environ.get("AXI_POOLS", "default")

    @property
    def num_tiles(self) -> int:
        return self.mesh[0] * self.mesh[1] * self.mesh[2]


# -----------------------------------------------------------------------------
# Tile manager on the subordinate port
# -----------------------------------------------------------------------------
class Manager:
    def __init__(self, env, tile: int):
        self.env = env
        self.tile = tile
        scope = env.dut.g_tile[tile]
        clock, reset = env.dut.clk_i, env.dut.tile_rst_n
        self.aw = AwSource(AwBus.from_prefix(scope, "s_axi"), clock, reset, False)
        self.w = WSource(WBus.from_prefix(scope, "s_axi"), clock, reset, False)
        self.ar = ArSource(ArBus.from_prefix(scope, "s_axi"), clock, reset, False)
        self.b = BSink(BBus.from_prefix(scope, "s_axi"), clock, reset, False)
        self.r = RSink(RBus.from_prefix(scope, "s_axi"), clock, reset, False)
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.log.setLevel(logging.WARNING)
        self.events: Dict[object, Event] = {}
        self.wakeup = 1
        self.r_beats = 0
        self.b_count = 0
        self.r_times: List[int] = []
        self.b_times: List[int] = []
        cocotb.start_soon(self._collect_r())
        cocotb.start_soon(self._collect_b())

    def issue(self, txn: Txn, send_w: bool = True):
        """Queues a transaction; returns the model's expectation and an event set
        when its response has arrived."""
        expect = self.env.model.issue(self.tile, txn)
        if DEBUG:
            self.env.log.info("tile %d issue serial %d %s id %d addr 0x%x len %d size %d burst %d",
                              self.tile, expect.serial, txn.direction, txn.id, txn.addr, txn.len,
                              txn.size, txn.burst)
        done = Event()
        self.events[expect] = done
        if txn.direction == READ:
            self.ar.send_nowait(ArTxn(arid=txn.id, araddr=txn.addr, arlen=txn.len,
                                      arsize=txn.size, arburst=txn.burst, arlock=txn.lock,
                                      arcache=txn.cache, arprot=txn.prot, arqos=txn.qos,
                                      arregion=txn.region, artrace=txn.trace,
                                      aridunq=txn.idunq))
        else:
            self.aw.send_nowait(AwTxn(awid=txn.id, awaddr=txn.addr, awlen=txn.len,
                                      awsize=txn.size, awburst=txn.burst, awlock=txn.lock,
                                      awcache=txn.cache, awprot=txn.prot, awqos=txn.qos,
                                      awregion=txn.region, awtrace=txn.trace,
                                      awidunq=txn.idunq, awakeup=self.wakeup))
            if send_w:
                self.send_w(txn)
        return expect, done

    def send_w(self, txn: Txn) -> None:
        for beat in range(txn.beats):
            self.w.send_nowait(WTxn(wdata=txn.wdata[beat], wstrb=txn.wstrb[beat],
                                    wlast=int(beat == txn.len), wtrace=txn.wtrace[beat]))

    def _finish(self) -> None:
        for expect, event in list(self.events.items()):
            if expect.done:
                event.set()
                del self.events[expect]

    async def _collect_r(self) -> None:
        while True:
            beat = await self.r.recv()
            self.r_beats += 1
            self.r_times.append(self.env.now())
            self.env.errors(self.env.model.on_r(
                self.tile, int(beat.rid), int(beat.rdata), int(beat.rresp), int(beat.rlast),
                int(beat.rtrace), int(beat.ridunq)))
            if beat.rlast:
                self._finish()

    async def _collect_b(self) -> None:
        while True:
            resp = await self.b.recv()
            self.b_count += 1
            self.b_times.append(self.env.now())
            self.env.errors(self.env.model.on_b(self.tile, int(resp.bid), int(resp.bresp),
                                                int(resp.btrace), int(resp.bidunq)))
            self._finish()

    def backpressure(self, rng: random.Random, probability: float) -> None:
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            if probability:
                channel.set_pause_generator(pattern(rng, probability))
            else:
                channel.clear_pause_generator()

    def clear(self) -> None:
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()
        self.events.clear()

    def idle(self) -> bool:
        return not self.events


# -----------------------------------------------------------------------------
# Tile memory on the manager port
# -----------------------------------------------------------------------------
class Job:
    def __init__(self, ident, state, direction, beats, addrs, size, trace, idunq, ready):
        self.id = ident
        self.state = state
        self.direction = direction
        self.beats = beats
        self.addrs = addrs
        self.size = size
        self.trace = trace
        self.idunq = idunq
        self.ready = ready
        self.next = 0
        self.wbeats: List[tuple] = []
        self.resp = OKAY


class TileMemory:
    """Tile memory with random latency, responses out of order across IDs and
    R beats of different IDs interleaved."""

    def __init__(self, env, tile: int):
        self.env = env
        self.tile = tile
        self.bytes: Dict[int, int] = {}
        scope = env.dut.g_tile[tile]
        clock, reset = env.dut.clk_i, env.dut.tile_rst_n
        self.aw = AwSink(AwBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.w = WSink(WBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.ar = ArSink(ArBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.b = BSource(BBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.r = RSource(RBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.b_seen = BMonitor(BBus.from_prefix(scope, "m_axi"), clock, reset, False)
        self.r_seen = RMonitor(RBus.from_prefix(scope, "m_axi"), clock, reset, False)
        for channel in (self.aw, self.w, self.ar, self.b, self.r, self.b_seen, self.r_seen):
            channel.log.setLevel(logging.WARNING)
        self.latency = (0, 0)
        self.interleave = True
        self.rng = random.Random(env.cfg.seed * 1000 + tile)
        self.busy: Dict[int, Job] = {}
        self.reads: List[Job] = []
        self.writes: List[Job] = []
        self.wait_data: List[Job] = []
        self.w_beats: List[tuple] = []
        self.requests = 0
        self.ar_times: List[int] = []
        self.aw_times: List[int] = []
        self.r_times: List[int] = []
        self.b_times: List[int] = []
        self.max_busy = 0
        for routine in (self._take_ar, self._take_aw, self._take_w, self._respond,
                        self._seen_b, self._seen_r):
            cocotb.start_soon(routine())

    def read_byte(self, offset: int) -> int:
        value = self.bytes.get(offset)
        return initial_byte(self.tile, offset) if value is None else value

    def _claim(self, ident: int, job: Job) -> None:
        if ident in self.busy:
            self.env.error("tile %d memory: ID %d reused while its transaction is outstanding"
                           % (self.tile, ident))
        if ident >= self.env.cpl_entries:
            self.env.error("tile %d memory: ID %d beyond the %d tracker entries"
                           % (self.tile, ident, self.env.cpl_entries))
        self.busy[ident] = job
        self.max_busy = max(self.max_busy, len(self.busy))

    def _delay(self) -> int:
        low, high = self.latency
        return self.env.now() + self.rng.randint(low, high)

    async def _take_ar(self) -> None:
        while True:
            req = await self.ar.recv()
            self.requests += 1
            self.ar_times.append(self.env.now())
            if not int(req.awakeup):
                self.env.error("tile %d memory: AR handshake with AWAKEUP low" % self.tile)
            if not int(req.aridunq):
                self.env.error("tile %d memory: ARIDUNQ low" % self.tile)
            size, length, addr = int(req.arsize), int(req.arlen), int(req.araddr)
            state, found = self.env.model.on_memory_request(
                self.tile, READ, addr, length, size, int(req.arburst), int(req.arcache),
                int(req.arprot), int(req.arqos), int(req.arregion), int(req.artrace))
            self.env.errors(found)
            addrs = beat_addresses(addr, length + 1, size, int(req.arburst))
            job = Job(int(req.arid), state, READ, length + 1, addrs, size, int(req.artrace),
                      int(req.aridunq), self._delay())
            self._claim(job.id, job)
            self.reads.append(job)

    async def _take_aw(self) -> None:
        while True:
            req = await self.aw.recv()
            self.requests += 1
            self.aw_times.append(self.env.now())
            if not int(req.awakeup):
                self.env.error("tile %d memory: AW handshake with AWAKEUP low" % self.tile)
            if not int(req.awidunq):
                self.env.error("tile %d memory: AWIDUNQ low" % self.tile)
            size, length, addr = int(req.awsize), int(req.awlen), int(req.awaddr)
            addrs = beat_addresses(addr, length + 1, size, int(req.awburst))
            job = Job(int(req.awid), None, WRITE, length + 1, addrs, size, int(req.awtrace),
                      int(req.awidunq), 0)
            job.request = (addr, length, size, int(req.awburst), int(req.awcache),
                           int(req.awprot), int(req.awqos), int(req.awregion), int(req.awtrace))
            self.env.errors(self.env.model.precheck_write(self.tile, *job.request))
            self._claim(job.id, job)
            self.wait_data.append(job)
            self._pair()

    async def _take_w(self) -> None:
        while True:
            beat = await self.w.recv()
            self.w_beats.append((int(beat.wdata), int(beat.wstrb), int(beat.wtrace),
                                 int(beat.wlast)))
            self._pair()

    def _pair(self) -> None:
        """Gives W beats to AWs in order. W may arrive ahead of its AW."""
        while self.wait_data and self.w_beats:
            job = self.wait_data[0]
            data, strobe, trace, wlast = self.w_beats.pop(0)
            job.wbeats.append((data, strobe, trace))
            last = len(job.wbeats) == job.beats
            if wlast != int(last):
                self.env.error("tile %d memory: WLAST %d on beat %d of %d"
                               % (self.tile, wlast, len(job.wbeats), job.beats))
            if last:
                self.wait_data.pop(0)
                self._write(job)

    def _write(self, job: Job) -> None:
        addr, length, size, burst, cache, prot, qos, region, trace = job.request
        state, found = self.env.model.on_memory_request(self.tile, WRITE, addr, length, size,
                                                        burst, cache, prot, qos, region, trace,
                                                        job.wbeats)
        self.env.errors(found)
        job.state = state
        if DEBUG:
            self.env.log.info("tile %d memory write 0x%x len %d size %d id %d part of serial %s",
                              self.tile, addr, length, size, job.id,
                              state.expect.serial if state else None)
        resp = OKAY
        for beat_addr, (data, strobe, _) in zip(job.addrs, job.wbeats):
            offset = local_offset(beat_addr, self.env.node_lsb)
            base = offset - offset % 32
            resp = max(resp, memory_resp(offset))
            if memory_resp(offset) != OKAY:
                continue
            strobe &= lane_mask(beat_addr, size)
            for lane in range(32):
                if strobe >> lane & 1:
                    self.bytes[base + lane] = (data >> (8 * lane)) & 0xFF
        job.resp = resp
        job.ready = self._delay()
        self.writes.append(job)

    async def _respond(self) -> None:
        edge = RisingEdge(self.env.dut.clk_i)
        while True:
            await edge
            now = self.env.now()
            if self.b.count() < 2:
                ready = [job for job in self.writes if job.ready <= now]
                if ready:
                    job = self.rng.choice(ready)
                    self.writes.remove(job)
                    self.b.send_nowait(BTxn(bid=job.id, bresp=job.resp,
                                            btrace=memory_btrace(job.trace), bidunq=job.idunq))
            if self.r.count() < 2:
                ready = [job for job in self.reads if job.ready <= now]
                if ready:
                    started = [job for job in ready if job.next]
                    if self.interleave or not started:
                        job = self.rng.choice(ready)
                    else:
                        job = started[0]
                    self.r.send_nowait(self._r_beat(job))
                    job.next += 1
                    if job.next == job.beats:
                        self.reads.remove(job)

    def _r_beat(self, job: Job):
        beat_addr = job.addrs[job.next]
        offset = local_offset(beat_addr, self.env.node_lsb)
        base = offset - offset % 32
        data = 0
        for lane in range(32):
            data |= self.read_byte(base + lane) << (8 * lane)
        return RTxn(rid=job.id, rdata=data, rresp=memory_resp(offset),
                    rlast=int(job.next == job.beats - 1),
                    rtrace=memory_rtrace(job.trace, beat_addr, job.size), ridunq=job.idunq)

    async def _seen_b(self) -> None:
        while True:
            resp = await self.b_seen.recv()
            self.b_times.append(self.env.now())
            self._done(int(resp.bid))

    async def _seen_r(self) -> None:
        while True:
            beat = await self.r_seen.recv()
            self.r_times.append(self.env.now())
            if int(beat.rlast):
                self._done(int(beat.rid))

    def _done(self, ident: int) -> None:
        job = self.busy.pop(ident, None)
        if job is not None and job.state is not None:
            self.env.model.on_memory_done(job.state)

    def backpressure(self, rng: random.Random, probability: float) -> None:
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            if probability:
                channel.set_pause_generator(pattern(rng, probability))
            else:
                channel.clear_pause_generator()

    def clear(self) -> None:
        for channel in (self.aw, self.w, self.ar, self.b, self.r, self.b_seen, self.r_seen):
            channel.clear()
        self.busy.clear()
        self.reads.clear()
        self.writes.clear()
        self.wait_data.clear()
        self.w_beats.clear()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class AxiEnv:
    def __init__(self, dut, config: Optional[RunConfig] = None):
        self.dut = dut
        self.cfg = config or RunConfig()
        self.mesh = self.cfg.mesh
        self.num_tiles = self.cfg.num_tiles
        self.rng = random.Random(self.cfg.seed)
        self.log = logging.getLogger("cocotb.axi_env")
        self.node_lsb = NODE_LSB
        self.cpl_entries = 4 if self.cfg.pools == "min" else 16
        self.model = Reference(self.mesh, self.node_lsb)
        self.managers: List[Optional[Manager]] = []
        self.memories: List[Optional[TileMemory]] = []
        self.active: List[int] = []
        self.apb: Dict[int, ApbMaster] = {}
        self.failures: List[str] = []
        self.serial = 0

    def now(self) -> int:
        return int(get_sim_time("ns")) // CLOCK_NS

    # -------------------------------------------------------------------------
    # Errors
    # -------------------------------------------------------------------------
    def error(self, text: str) -> None:
        if len(self.failures) < 200:
            self.log.error(text)
        self.failures.append(text)

    def errors(self, texts) -> None:
        for text in texts:
            self.error(text)

    def check(self) -> None:
        if self.failures:
            raise TestFailure("%d errors, first: %s" % (len(self.failures), self.failures[0]))

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self, tiles=None, release: bool = True) -> None:
        """Starts the clock and reset, with a manager and a memory on every tile
        or on the tiles given."""
        dut = self.dut
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        await ClockCycles(dut.clk_i, 2)
        self.active = list(range(self.num_tiles)) if tiles is None else list(tiles)
        self.managers = [None] * self.num_tiles
        self.memories = [None] * self.num_tiles
        for tile in self.active:
            self.managers[tile] = Manager(self, tile)
            self.memories[tile] = TileMemory(self, tile)
        await ClockCycles(dut.clk_i, 6)
        if release:
            await self.release_reset()

    async def release_reset(self) -> None:
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 1
        while not int(self.dut.tile_rst_n.value):
            await RisingEdge(self.dut.clk_i)

    async def reset(self, cycles: int = 6) -> None:
        """Fabric reset in the middle of whatever is running. Checks that no
        port offers or accepts a transfer while the interfaces are in reset."""
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        for tile in self.active:
            self.managers[tile].clear()
            self.memories[tile].clear()
        self.model.reset()
        for cycle in range(cycles):
            await RisingEdge(self.dut.clk_i)
            self.check_quiet()
        await self.release_reset()

    QUIET = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid",
             "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready",
             "ni_pready", "ni_irq")

    def check_quiet(self) -> None:
        for tile in range(self.num_tiles):
            scope = self.dut.g_tile[tile]
            for name in self.QUIET:
                value = getattr(scope, name).value
                if not value.is_resolvable or int(value):
                    self.error("tile %d: %s is %s during reset" % (tile, name, value))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def issue(self, tile: int, txn: Txn):
        return self.managers[tile].issue(txn)

    async def drain(self, limit: int = 20000) -> None:
        """Waits until every issued transaction has its response."""
        for _ in range(limit // 10):
            if all(self.managers[t].idle() for t in self.active):
                await ClockCycles(self.dut.clk_i, 4)
                return
            await ClockCycles(self.dut.clk_i, 10)
        for line in self.model.outstanding()[:20]:
            self.error(line)
        self.error("traffic did not drain within %d cycles" % limit)

    def backpressure(self, probability: float, memory_probability: Optional[float] = None) -> None:
        if memory_probability is None:
            memory_probability = probability
        for tile in self.active:
            rng = random.Random(self.cfg.seed * 7919 + tile)
            self.managers[tile].backpressure(rng, probability)
            self.memories[tile].backpressure(rng, memory_probability)

    def memory_latency(self, low: int, high: int) -> None:
        for tile in self.active:
            self.memories[tile].latency = (low, high)

    def check_memories(self) -> None:
        for tile in self.active:
            memory = self.memories[tile]
            self.errors(self.model.memory_mismatches(tile, memory.read_byte)[:10])

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def address(self, target: int, offset: int) -> int:
        return tile_address(target, offset, self.mesh, self.node_lsb)

    def make_write(self, ident: int, addr: int, beats: int, size: int = 5, burst: int = INCR,
                   cache: int = 0x3, strobe_probability: float = 0.0, **fields) -> Txn:
        txn = Txn(WRITE, ident, addr, beats - 1, size, burst, cache=cache, **fields)
        for beat_addr in txn_beat_addresses(txn):
            mask = lane_mask(beat_addr, size)
            if strobe_probability:
                mask &= self.rng.getrandbits(32) | (0 if self.rng.random() < strobe_probability
                                                    else mask)
            txn.wdata.append(self.rng.getrandbits(256))
            txn.wstrb.append(mask)
            txn.wtrace.append(self.rng.getrandbits(1))
        return txn

    def make_read(self, ident: int, addr: int, beats: int, size: int = 5, burst: int = INCR,
                  cache: int = 0x3, **fields) -> Txn:
        return Txn(READ, ident, addr, beats - 1, size, burst, cache=cache, **fields)

    def random_txn(self, direction: str, ident: int, target: int, region: int,
                   region_bytes: int = 512, max_beats: int = 16, device: float = 0.1) -> Txn:
        """Random legal transaction inside one region of a target tile. A region
        is a power of two of at least 512 bytes, so no burst leaves it."""
        rng = self.rng
        burst = rng.choice((INCR, INCR, WRAP, FIXED))
        size = rng.choice((0, 1, 2, 3, 4, 5, 5, 5))
        number_bytes = 1 << size
        if burst == WRAP:
            beats = rng.choice((2, 4, 8, 16))
        elif burst == FIXED:
            beats = rng.randint(1, min(16, max_beats))
        else:
            beats = rng.randint(1, min(max_beats, region_bytes // number_bytes))
        span = beats * number_bytes if burst != FIXED else number_bytes
        base = region * region_bytes
        start = rng.randrange(0, region_bytes - span + 1, number_bytes)
        if burst != WRAP:
            start += rng.randrange(0, number_bytes)
        cache = 0x0 if rng.random() < device else rng.choice((0x2, 0x3, 0xF))
        if cache == 0 and beats > (7 if direction == READ else 5):
            beats = rng.randint(1, 5)
            if burst == WRAP:
                beats = rng.choice((2, 4))
                start -= start % (beats * number_bytes)
        fields = dict(trace=rng.getrandbits(1), idunq=rng.getrandbits(1),
                      prot=rng.getrandbits(3), qos=rng.getrandbits(4),
                      region=rng.getrandbits(4), cache=cache, lock=int(rng.random() < 0.05))
        addr = self.address(target, base + start)
        if direction == READ:
            return self.make_read(ident, addr, beats, size, burst, **fields)
        return self.make_write(ident, addr, beats, size, burst, strobe_probability=0.3, **fields)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def apb_master(self, tile: int) -> ApbMaster:
        if tile not in self.apb:
            master = ApbMaster(ApbBus(self.dut.g_tile[tile], "ni"), self.dut.clk_i)
            master.log.setLevel(logging.WARNING)
            master.return_int = True
            self.apb[tile] = master
        return self.apb[tile]

    async def apb_read(self, tile: int, address: int, error: bool = False) -> int:
        return await self.apb_master(tile).read(address, error_expected=error)

    async def apb_write(self, tile: int, address: int, value: int, strobe: int = 0xF) -> None:
        """Writes a register; PSLVERR is expected where the model refuses it."""
        refused = self.model.regs[tile].write(address, value, strobe)
        await self.apb_master(tile).write(address, value, strb=strobe, error_expected=refused)

    async def check_registers(self, tile: int, idle: bool = True) -> None:
        """Reads every register of a tile and compares it with the model."""
        expected = self.model.regs[tile]
        for address in regs.MAPPED:
            if address in (regs.OUTSTANDING, regs.TAGS_IN_USE) and not idle:
                continue
            value = await self.apb_read(tile, address)
            want = expected.read(address)
            if want is not None and value != want:
                self.error("tile %d register 0x%03x reads 0x%x, expected 0x%x"
                           % (tile, address, value, want))
        irq = int(self.dut.g_tile[tile].ni_irq.value)
        if irq != expected.irq:
            self.error("tile %d irq %d, expected %d" % (tile, irq, expected.irq))

    async def finish(self, registers: bool = True) -> None:
        await self.drain()
        done = self.model.completed
        self.log.info("%d reads and %d writes answered, %d memory requests", done[READ],
                      done[WRITE], sum(self.memories[t].requests for t in self.active))
        if self.model.serial and not (done[READ] or done[WRITE]):
            self.error("no transaction was answered")
        self.check_memories()
        if registers:
            for tile in self.active:
                await self.check_registers(tile)
        self.check()

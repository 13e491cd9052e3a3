# =============================================================================
# axi_order_rules.py : hazard holds, class 0 turn and error reports
# =============================================================================

from dataclasses import dataclass, field
from typing import Dict, List, Optional

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from axi_env import AxiEnv
from axi_errors import outside
from model.axi import FIXED, READ, WRAP, WRITE, coord_node, cut, tile_coord
from model import registers as regs

KIND_RD_REQ = 0
KIND_WR_REQ = 1
KIND_RD_RSP = 2
KIND_WR_RSP = 3
ADDR_MASK = (1 << 48) - 1
SPACE_OPEN = 0xF


# -----------------------------------------------------------------------------
# Packets at the node ports of one tile
# -----------------------------------------------------------------------------
@dataclass
class Packet:
    start: int
    header: int
    beats: int = 0
    end: Optional[int] = None
    space: int = 0

    @property
    def kind(self) -> int:
        return self.header & 3

    @property
    def tag(self) -> int:
        return (self.header >> 2) & 0x1F

    @property
    def addr(self) -> int:
        return (self.header >> 7) & ADDR_MASK

    @property
    def len(self) -> int:
        if self.kind in (KIND_RD_REQ, KIND_WR_REQ):
            return (self.header >> 55) & 7
        return (self.header >> 7) & 7

    @property
    def request(self) -> bool:
        return self.kind in (KIND_RD_REQ, KIND_WR_REQ)


@dataclass
class Handshake:
    cycle: int
    ident: int
    addr: int = 0
    last: int = 0


@dataclass
class TileProbe:
    """Samples one tile in the middle of every cycle: the packets it injects,
    the packets it takes from its node, the handshakes of its subordinate port
    and its interrupt. A handshake counts in the cycle whose closing edge takes
    it."""

    env: object
    tile: int
    sent: List[Packet] = field(default_factory=list)
    received: List[Packet] = field(default_factory=list)
    ar: List[Handshake] = field(default_factory=list)
    aw: List[Handshake] = field(default_factory=list)
    wlast: List[Handshake] = field(default_factory=list)
    r: List[Handshake] = field(default_factory=list)
    b: List[Handshake] = field(default_factory=list)
    irq: Dict[int, int] = field(default_factory=dict)
    claimed: set = field(default_factory=set)

    def __post_init__(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        scope = self.env.dut.g_tile[self.tile]
        sending = None
        receiving = None

        def fire(valid, ready):
            return int(valid.value) and int(ready.value)

        while True:
            await FallingEdge(self.env.dut.clk_i)
            now = self.env.now()
            if not int(self.env.dut.tile_rst_n.value):
                sending = receiving = None
                continue
            self.irq[now] = int(scope.ni_irq.value)

            # Injection
            if int(scope.tx_valid.value):
                if sending is None:
                    sending = Packet(now, int(scope.tx_data.value),
                                     space=int(scope.request_space.value))
                    self.sent.append(sending)
                if int(scope.tx_ready.value):
                    sending.beats += 1
                    if (int(self.env.dut.mesh_s_axis_tlast.value) >> self.tile) & 1:
                        sending.end = now
                        sending = None

            # Ejection
            if fire(scope.ni_rx_tvalid, scope.ni_rx_tready):
                if receiving is None:
                    receiving = Packet(now, int(scope.ni_rx_tdata.value))
                    self.received.append(receiving)
                receiving.beats += 1
                if int(scope.ni_rx_tlast.value):
                    receiving.end = now
                    receiving = None

            # Subordinate port
            if fire(scope.s_axi_arvalid, scope.s_axi_arready):
                self.ar.append(Handshake(now, int(scope.s_axi_arid.value),
                                         int(scope.s_axi_araddr.value)))
            if fire(scope.s_axi_awvalid, scope.s_axi_awready):
                self.aw.append(Handshake(now, int(scope.s_axi_awid.value),
                                         int(scope.s_axi_awaddr.value)))
            if fire(scope.s_axi_wvalid, scope.s_axi_wready) and int(scope.s_axi_wlast.value):
                self.wlast.append(Handshake(now, 0))
            if fire(scope.s_axi_rvalid, scope.s_axi_rready):
                self.r.append(Handshake(now, int(scope.s_axi_rid.value),
                                        last=int(scope.s_axi_rlast.value)))
            if fire(scope.s_axi_bvalid, scope.s_axi_bready):
                self.b.append(Handshake(now, int(scope.s_axi_bid.value)))

    # -------------------------------------------------------------------------
    # Transactions on the fabric
    # -------------------------------------------------------------------------
    def requests_of(self, txn) -> List[Optional[Packet]]:
        """Request packets of every part of a transaction, matched by kind,
        address and length in injection order."""
        kind = KIND_RD_REQ if txn.direction == READ else KIND_WR_REQ
        found = []
        for part in cut(txn):
            match = None
            for index, packet in enumerate(self.sent):
                if (index not in self.claimed and packet.kind == kind
                        and packet.addr == part.addr and packet.len == part.len):
                    self.claimed.add(index)
                    match = packet
                    break
            found.append(match)
        return found

    def response_to(self, request: Packet) -> Optional[Packet]:
        kind = KIND_RD_RSP if request.kind == KIND_RD_REQ else KIND_WR_RSP
        for packet in self.received:
            if packet.kind == kind and packet.tag == request.tag and packet.start > request.start:
                return packet
        return None

    def class0_starts(self, after: int = -1) -> List[Packet]:
        return [p for p in self.sent if p.request and p.start > after]

    def irq_at(self, cycle: int) -> Optional[int]:
        return self.irq.get(cycle)


# -----------------------------------------------------------------------------
# Memory side times
# -----------------------------------------------------------------------------
class MemoryTimes:
    """Records when every fabric transaction reaches a tile memory (AR, or AW)
    and when the memory has answered it in full."""

    def __init__(self, env):
        self.env = env
        self.aw: Dict[tuple, List[int]] = {}
        model = env.model
        on_request = model.on_memory_request
        precheck = model.precheck_write
        on_done = model.on_memory_done

        def request(target, direction, addr, *rest, **named):
            state, found = on_request(target, direction, addr, *rest, **named)
            if state is not None and direction == READ:
                state.request_cycle = env.now()
            return state, found

        def check_aw(target, addr, *rest):
            self.aw.setdefault((target, addr), []).append(env.now())
            return precheck(target, addr, *rest)

        def done(state):
            state.done_cycle = env.now()
            return on_done(state)

        model.on_memory_request = request
        model.precheck_write = check_aw
        model.on_memory_done = done

    def arrivals(self, expect) -> List[Optional[int]]:
        """Cycle at which each part reached its memory."""
        times = []
        rank: Dict[int, int] = {}
        for state in expect.parts:
            if expect.txn.direction == READ:
                times.append(getattr(state, "request_cycle", None))
                continue
            # Parts of a FIXED write share one address and reach it in order
            addr = state.part.addr
            index = rank.get(addr, 0)
            rank[addr] = index + 1
            seen = self.aw.get((expect.target, addr), [])
            times.append(seen[index] if index < len(seen) else None)
        return times

    @staticmethod
    def answered(expect) -> Optional[int]:
        """Cycle at which the memory had answered every part."""
        times = [getattr(state, "done_cycle", None) for state in expect.parts]
        return None if None in times or not times else max(times)


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
async def wait_for(env, condition, limit: int, what: str) -> bool:
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk_i)
    env.error("%s not seen within %d cycles" % (what, limit))
    return False


async def at_cycle(env, cycle: int) -> None:
    """Returns at the rising edge that starts the given cycle."""
    while env.now() < cycle:
        await RisingEdge(env.dut.clk_i)


class Tracked:
    """A transaction of a directed case, with what the probes saw of it."""

    def __init__(self, env, probe, name, tile, txn, send_w: bool = True):
        self.env = env
        self.probe = probe
        self.name = name
        self.txn = txn
        self.expect, _ = env.managers[tile].issue(txn, send_w)
        self.requests: List[Optional[Packet]] = []
        self.responses: List[Optional[Packet]] = []

    def resolve(self) -> bool:
        self.requests = self.probe.requests_of(self.txn)
        self.responses = [None if p is None else self.probe.response_to(p)
                          for p in self.requests]
        missing = [k for k, p in enumerate(self.requests) if p is None]
        if missing:
            self.env.error("%s: no request packet seen for parts %s" % (self.name, missing))
            return False
        if None in self.responses:
            self.env.error("%s: a response packet was not seen" % self.name)
            return False
        return True

    @property
    def first_start(self) -> int:
        return self.requests[0].start

    @property
    def arrived(self) -> int:
        """Cycle in which the last beat of its last response packet arrived."""
        return max(p.end for p in self.responses)


def handshake_cycle(env, handshakes: List[Handshake], txn, name: str) -> Optional[int]:
    for handshake in handshakes:
        if handshake.ident == txn.id and handshake.addr == txn.addr:
            return handshake.cycle
    env.error("%s: address handshake not seen" % name)
    return None


def responses(probe, kind: int) -> int:
    return len([p for p in probe.received if p.kind == kind and p.end is not None])


def resolve_all(cases) -> bool:
    return all([case.resolve() for case in cases])


# -----------------------------------------------------------------------------
# Hazard holds
# -----------------------------------------------------------------------------
def check_waiter(env, waiter: Tracked, earlier: Tracked, response_left: Optional[int]):
    """The waiting transaction leaves after the last response packet of the
    earlier one has arrived, and before that response has left on R or B."""
    start, ended = waiter.first_start, earlier.arrived
    env.log.info("%s waited on %s: response in cycle %d, request out in cycle %d (%d later)",
                 waiter.name, earlier.name, ended, start, start - ended)
    if start <= ended:
        env.error("%s: request left in cycle %d, before the response of %s arrived in "
                  "cycle %d" % (waiter.name, start, earlier.name, ended))
    if response_left is not None and start >= response_left:
        env.error("%s: request left in cycle %d, only after %s had its response at the "
                  "manager in cycle %d" % (waiter.name, start, earlier.name, response_left))


def check_behind(env, memory_times, later: Tracked, waiter: Tracked, earlier: Tracked):
    """A later transaction of the waiting one's channel does not leave before
    it, and reaches its memory only after the earlier transaction was answered
    there."""
    if later.first_start <= waiter.first_start:
        env.error("%s: request left in cycle %d, ahead of the waiting %s (cycle %d)"
                  % (later.name, later.first_start, waiter.name, waiter.first_start))
    answered = memory_times.answered(earlier.expect)
    reached = [t for t in memory_times.arrivals(later.expect) if t is not None]
    if answered is None or not reached:
        env.error("%s: memory times missing" % later.name)
    elif min(reached) <= answered:
        env.error("%s: reached its memory in cycle %d, before %s was answered there in "
                  "cycle %d" % (later.name, min(reached), earlier.name, answered))


def check_address_held(env, later: Tracked, waiter: Tracked, earlier: Tracked,
                       handshakes: List[Handshake]):
    """No later address of the channel is taken while a transaction waits."""
    taken = handshake_cycle(env, handshakes, later.txn, later.name)
    env.log.info("%s: address taken in cycle %s, the waiting %s in cycle %s, wait ended in "
                 "cycle %d", later.name, taken, waiter.name,
                 handshake_cycle(env, handshakes, waiter.txn, waiter.name), earlier.arrived)
    if taken is not None and taken <= earlier.arrived:
        env.error("%s: address taken in cycle %d while %s waited (until cycle %d)"
                  % (later.name, taken, waiter.name, earlier.arrived))


def check_proceeds(env, memory_times, free: Tracked, earlier: Tracked):
    """A transaction that the hazard rule does not hold is in flight while the
    earlier one is still outstanding."""
    if free.first_start >= earlier.arrived:
        env.error("%s: request left in cycle %d, not before the response of %s arrived in "
                  "cycle %d" % (free.name, free.first_start, earlier.name, earlier.arrived))
    answered = memory_times.answered(earlier.expect)
    reached = memory_times.arrivals(free.expect)
    if answered is None or None in reached:
        env.error("%s: memory times missing" % free.name)
    elif max(reached) >= answered:
        env.error("%s: reached its memory in cycle %d, not before %s was answered in "
                  "cycle %d" % (free.name, max(reached), earlier.name, answered))


def check_parts_together(env, memory_times, case: Tracked):
    """Parts of one INCR or WRAP transaction are all at the memory before the
    memory answers any of them."""
    reached = memory_times.arrivals(case.expect)
    answered = [getattr(state, "done_cycle", None) for state in case.expect.parts]
    if None in reached or None in answered:
        env.error("%s: memory times missing" % case.name)
    elif max(reached) >= min(answered):
        env.error("%s: part reached the memory in cycle %d, after another part was answered "
                  "in cycle %d" % (case.name, max(reached), min(answered)))


async def held_reads(env, probe, memory_times, later_count: int, held_check: bool,
                     same_page: bool = False, base: int = 0):
    """Two reads of one ID to one node, device reads in two pages or
    modifiable reads in one page, with R held at the manager, and later reads
    of other IDs and nodes behind the waiting one."""
    tile, far, targets = 0, 7, (3, 5, 6)
    manager = env.managers[tile]
    begin = env.now()

    def address(target, offset):
        return env.address(target, base + offset)

    env.memories[far].latency = (120, 130)
    manager.r.pause = True
    before = responses(probe, KIND_RD_RSP)
    if same_page:
        first = Tracked(env, probe, "read E", tile, env.make_read(1, address(far, 0x1000), 21))
        waiter = Tracked(env, probe, "same-page read T", tile,
                         env.make_read(1, address(far, 0x1800), 2))
    else:
        first = Tracked(env, probe, "device read E", tile,
                        env.make_read(1, address(far, 0x1000), 4, cache=0x0))
        waiter = Tracked(env, probe, "device read T", tile,
                         env.make_read(1, address(far, 0x2040), 2, cache=0x0))
    parts = len(cut(first.txn))
    later = [Tracked(env, probe, "read F%d" % k, tile,
                     env.make_read(2 + k, address(targets[k % 3], 0x1000 + 0x100 * k), 3 + 6 * k))
             for k in range(later_count)]
    crossing = Tracked(env, probe, "write W0 of the waiting ID", tile,
                       env.make_write(1, address(targets[0], 0x3000), 2))
    await wait_for(env, lambda: responses(probe, KIND_RD_RSP) >= before + parts, 2000,
                   "responses of the first read")
    await ClockCycles(env.dut.clk_i, 200)
    released = env.now()
    manager.r.pause = False
    await env.drain()
    if resolve_all([first, waiter, crossing] + later):
        r_start = next((h.cycle for h in probe.r if h.ident == 1 and h.cycle > begin), None)
        check_waiter(env, waiter, first, min(released, r_start or released))
        for case in later:
            check_behind(env, memory_times, case, waiter, first)
            if held_check:
                check_address_held(env, case, waiter, first, probe.ar)
        check_proceeds(env, memory_times, crossing, first)
    return first, waiter, later, crossing


async def held_writes(env, probe, memory_times, later_count: int, held_check: bool,
                      device: bool = False, base: int = 0):
    """Two writes of one ID to one node, modifiable writes in one page or a
    device write followed by a write to another page, with B held at the
    manager, and later writes of other IDs and nodes behind the waiting one."""
    tile, far, targets = 0, 7, (5, 3, 6)
    manager = env.managers[tile]
    begin = env.now()

    def address(target, offset):
        return env.address(target, base + offset)

    env.memories[far].latency = (120, 130)
    manager.b.pause = True
    before = responses(probe, KIND_WR_RSP)
    if device:
        first = Tracked(env, probe, "device write E", tile,
                        env.make_write(4, address(far, 0x4000), 5, cache=0x0))
        waiter = Tracked(env, probe, "write T after a device write", tile,
                         env.make_write(4, address(far, 0xB800), 2))
    else:
        first = Tracked(env, probe, "write E", tile, env.make_write(4, address(far, 0x4000), 12))
        waiter = Tracked(env, probe, "same-page write T", tile,
                         env.make_write(4, address(far, 0x4800), 2))
    parts = len(cut(first.txn))
    later = [Tracked(env, probe, "write F%d" % k, tile,
                     env.make_write(5 + k, address(targets[k % 3], 0x4000 + 0x100 * k), 2 + k))
             for k in range(later_count)]
    crossing = Tracked(env, probe, "read R0 of the waiting ID and page", tile,
                       env.make_read(4, address(far, 0x4400), 2))
    await wait_for(env, lambda: responses(probe, KIND_WR_RSP) >= before + parts, 2000,
                   "responses of the first write")
    await ClockCycles(env.dut.clk_i, 200)
    released = env.now()
    manager.b.pause = False
    await env.drain()
    if resolve_all([first, waiter, crossing] + later):
        b_start = next((h.cycle for h in probe.b if h.ident == 4 and h.cycle > begin), None)
        check_waiter(env, waiter, first, min(released, b_start or released))
        for case in later:
            check_behind(env, memory_times, case, waiter, first)
            if held_check:
                check_address_held(env, case, waiter, first, probe.aw)
        check_proceeds(env, memory_times, crossing, first)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hazard_hold(dut):
    """A transaction that waits on a same-ID hazard holds back the later ones
    of its channel, leaves once the earlier response packet has arrived even
    while R or B is held, and the transactions that the rule does not hold
    stay in flight."""
    env = AxiEnv(dut)
    await env.start()
    tile = 0
    far, near = 7, 3
    probe = TileProbe(env, tile)
    memory_times = MemoryTimes(env)
    env.memory_latency(0, 6)
    address = env.address
    await held_reads(env, probe, memory_times, 3, held_check=True)
    await held_reads(env, probe, memory_times, 3, held_check=True, same_page=True, base=0x10000)
    await held_writes(env, probe, memory_times, 2, held_check=False)
    await held_writes(env, probe, memory_times, 2, held_check=False, device=True,
                      base=0x10000)

    # FIXED write: each part waits for the previous response, later writes behind it
    env.memories[far].latency = (30, 40)
    fixed = Tracked(env, probe, "FIXED write", tile,
                    env.make_write(12, address(far, 0x5000), 11, 5, FIXED))
    after = Tracked(env, probe, "write after the FIXED write", tile,
                    env.make_write(13, address(near, 0x5000), 2))
    await env.drain()
    if resolve_all([fixed, after]):
        for index in range(1, len(fixed.requests)):
            start = fixed.requests[index].start
            ended = fixed.responses[index - 1].end
            if start <= ended:
                env.error("FIXED part %d left in cycle %d, before the response of part %d "
                          "arrived in cycle %d" % (index, start, index - 1, ended))
        if after.first_start <= fixed.requests[-1].start:
            env.error("write after the FIXED write left in cycle %d, ahead of its last part "
                      "(cycle %d)" % (after.first_start, fixed.requests[-1].start))

    # Reads the rule does not hold
    env.memories[far].latency = (150, 160)
    first = Tracked(env, probe, "read E", tile, env.make_read(6, address(far, 0x6000), 2))
    free = [Tracked(env, probe, "same-ID read to another node", tile,
                    env.make_read(6, address(near, 0x6000), 2)),
            Tracked(env, probe, "same-ID read to another page", tile,
                    env.make_read(6, address(far, 0x7000), 2)),
            Tracked(env, probe, "other-ID read to the same page", tile,
                    env.make_read(7, address(far, 0x6100), 2))]
    together = [Tracked(env, probe, "INCR read of three parts", tile,
                        env.make_read(8, address(far, 0x8000), 21)),
                Tracked(env, probe, "WRAP read of four parts", tile,
                        env.make_read(9, address(far, 0x9100), 16, 5, WRAP))]
    await env.drain()
    if resolve_all([first] + free + together):
        for case in free:
            check_proceeds(env, memory_times, case, first)
        for case in together:
            check_parts_together(env, memory_times, case)

    # Writes the rule does not hold
    first = Tracked(env, probe, "write E", tile, env.make_write(10, address(far, 0xA000), 2))
    free = [Tracked(env, probe, "same-ID write to another node", tile,
                    env.make_write(10, address(near, 0xA000), 2)),
            Tracked(env, probe, "same-ID write to another page", tile,
                    env.make_write(10, address(far, 0xB000), 2)),
            Tracked(env, probe, "other-ID write to the same page", tile,
                    env.make_write(11, address(far, 0xA100), 2))]
    together = [Tracked(env, probe, "INCR write of three parts", tile,
                        env.make_write(14, address(far, 0xC000), 15))]
    await env.drain()
    if resolve_all([first] + free + together):
        for case in free:
            check_proceeds(env, memory_times, case, first)
        for case in together:
            check_parts_together(env, memory_times, case)

    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hazard_aw_hold(dut):
    """While a write waits on a same-ID hazard, no later AW is taken."""
    env = AxiEnv(dut)
    await env.start()
    probe = TileProbe(env, 0)
    memory_times = MemoryTimes(env)
    env.memory_latency(0, 6)
    await held_writes(env, probe, memory_times, 3, held_check=True)
    await held_writes(env, probe, memory_times, 3, held_check=True, device=True, base=0x10000)
    await env.finish()


# -----------------------------------------------------------------------------
# Cycle at which a held transaction leaves
# -----------------------------------------------------------------------------
HELD_READ_CYCLES = 4
HELD_WRITE_CYCLES = 3


async def last_response(env, tile: int, kind: int, packets: int, action=None) -> int:
    """Returns the cycle in which the node egress of a tile takes the TLAST of
    the given number of response packets of one kind. The action is called
    mid-cycle in that cycle, so that what it drives is offered in it."""
    scope = env.dut.g_tile[tile]
    header = None
    seen = 0
    while True:
        await FallingEdge(env.dut.clk_i)
        if not (int(scope.ni_rx_tvalid.value) and int(scope.ni_rx_tready.value)):
            continue
        if header is None:
            header = int(scope.ni_rx_tdata.value) & 3
        if not int(scope.ni_rx_tlast.value):
            continue
        if header == kind:
            seen += 1
        header = None
        if seen == packets:
            if action is not None:
                action()
            return env.now()


class WriteData:
    """W beats of one write driven on the subordinate port's pins, the first
    from the middle of a chosen cycle, the others back to back."""

    def __init__(self, env, tile: int, txn):
        self.env = env
        self.scope = env.dut.g_tile[tile]
        self.txn = txn
        self.offered: Optional[int] = None
        self.taken: List[int] = []

    def _drive(self, beat: int) -> None:
        scope, txn = self.scope, self.txn
        scope.s_axi_wvalid.value = 1
        scope.s_axi_wdata.value = txn.wdata[beat]
        scope.s_axi_wstrb.value = txn.wstrb[beat]
        scope.s_axi_wtrace.value = txn.wtrace[beat]
        scope.s_axi_wlast.value = int(beat == txn.len)

    def start(self) -> None:
        self.offered = self.env.now()
        self._drive(0)
        cocotb.start_soon(self._run())

    async def _run(self) -> None:
        scope = self.scope
        beat = 0
        while beat < self.txn.beats:
            await RisingEdge(self.env.dut.clk_i)
            if not int(scope.s_axi_wready.value):
                continue
            self.taken.append(self.env.now() - 1)
            beat += 1
            if beat < self.txn.beats:
                self._drive(beat)
        scope.s_axi_wvalid.value = 0
        scope.s_axi_wlast.value = 0


async def held_release(env, probe, name: str, earlier_txn, held_txn) -> None:
    """One transaction held behind one earlier transaction of its ID on an
    idle mesh with every ready high. The held one's first request beat must
    be offered at the node ingress 4 cycles (read) or 3 + B cycles (write of
    B beats in its first part) after the earlier one's last response beat."""
    tile = 0
    write = held_txn.direction == WRITE
    kind = KIND_WR_RSP if write else KIND_RD_RSP
    first_part = cut(held_txn)[0].beats
    expected_cycles = HELD_WRITE_CYCLES + first_part if write else HELD_READ_CYCLES
    data = WriteData(env, tile, held_txn) if write else None
    watch = cocotb.start_soon(last_response(env, tile, kind, len(cut(earlier_txn)),
                                            data.start if write else None))
    earlier = Tracked(env, probe, name + ", earlier", tile, earlier_txn)
    held = Tracked(env, probe, name + ", held", tile, held_txn, send_w=not write)
    await env.drain()
    if not watch.done():
        env.error("%s: last response beat of the earlier transaction not seen" % name)
        watch.cancel()
        return
    if not resolve_all([earlier, held]):
        return
    ended = watch.result()
    handshakes = probe.aw if write else probe.ar
    taken = handshake_cycle(env, handshakes, held_txn, held.name)
    seen = held.first_start - ended
    env.log.info("%s: last response beat in cycle %d, held address taken in cycle %s, %s"
                 "first request beat offered in cycle %d, %d cycles later, datasheet %d",
                 name, ended, taken,
                 "W offered from cycle %s and taken in cycles %s, " % (data.offered, data.taken)
                 if write else "", held.first_start, seen, expected_cycles)

    # Conditions of the datasheet's held rows
    if ended != earlier.arrived:
        env.error("%s: last response beat in cycle %d by the watch, %d by the probe"
                  % (name, ended, earlier.arrived))
    if taken is None or taken > ended:
        env.error("%s: held address taken in cycle %s, after the last response beat in "
                  "cycle %d" % (name, taken, ended))
    if write and (data.offered != ended or len(data.taken) != held_txn.beats):
        env.error("%s: W offered from cycle %s with %d of %d beats taken, expected from "
                  "cycle %d" % (name, data.offered, len(data.taken), held_txn.beats, ended))

    if seen != expected_cycles:
        env.error("%s: first request beat of the held %s offered %d cycles after the last "
                  "response beat of the earlier one, datasheet %d"
                  % (name, "write" if write else "read", seen, expected_cycles))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def hazard_release(dut):
    """Held reads and held writes whose first part has 1 to 5 beats, each
    behind one earlier transaction of its ID to one node, leave at the cycle
    of the datasheet's zero-load table."""
    env = AxiEnv(dut)
    tile, far = 0, 7
    await env.start(tiles=(tile, far))
    probe = TileProbe(env, tile)
    env.memory_latency(0, 6)
    await ClockCycles(dut.clk_i, 20)

    def address(page, offset=0):
        return env.address(far, 0x20000 + 0x1000 * page + offset)

    # Reads
    await held_release(env, probe, "device read after a device read",
                       env.make_read(1, address(0), 1, cache=0x0),
                       env.make_read(1, address(1, 0x40), 2, cache=0x0))
    await held_release(env, probe, "same-page read after a read of three parts",
                       env.make_read(1, address(2), 21),
                       env.make_read(1, address(2, 0x800), 1))
    await held_release(env, probe, "read of two parts after a device read",
                       env.make_read(1, address(3), 4, cache=0x0),
                       env.make_read(1, address(3, 0x400), 12))

    # Writes, first part of 1 to 5 beats
    for beats in range(1, 6):
        if beats % 2:
            await held_release(env, probe, "same-page write of %d beat%s"
                               % (beats, "s" if beats > 1 else ""),
                               env.make_write(4, address(4 + beats), 2),
                               env.make_write(4, address(4 + beats, 0x800), beats))
        else:
            await held_release(env, probe, "write of %d beats after a device write" % beats,
                               env.make_write(4, address(4 + beats), 3, cache=0x0),
                               env.make_write(4, address(10 + beats, 0x100), beats))
    await held_release(env, probe, "same-page write of 12 beats",
                       env.make_write(4, address(16), 2),
                       env.make_write(4, address(16, 0x800), 12))
    await held_release(env, probe, "same-page write after a write of three parts",
                       env.make_write(4, address(17), 12),
                       env.make_write(4, address(17, 0x800), 1))

    await env.finish()


# -----------------------------------------------------------------------------
# Class 0 turn at the injection
# -----------------------------------------------------------------------------
def check_turns(env, starts: List[Packet], turn: int, reads_ready: int, writes_ready: int,
                what: str):
    """While both requesters hold a packet, class 0 starts alternate, from the
    requester that has the turn. A requester holds a packet until it has
    started as many as it had ready when the space opened."""
    reads = writes = 0
    order = []
    for packet in starts:
        order.append("R" if packet.kind == KIND_RD_REQ else "W")
        if reads < reads_ready and writes < writes_ready and packet.kind != turn:
            env.error("%s: %s request started in cycle %d while the %s requester had the "
                      "turn and a packet (order so far %s)"
                      % (what, "read" if packet.kind == KIND_RD_REQ else "write", packet.start,
                         "read" if turn == KIND_RD_REQ else "write", "".join(order)))
        if packet.kind == KIND_RD_REQ:
            reads += 1
        else:
            writes += 1
        turn = KIND_WR_REQ if packet.kind == KIND_RD_REQ else KIND_RD_REQ
    env.log.info("%s: class 0 order %s in cycles %s with %d reads and %d writes ready", what,
                 "".join(order), [p.start for p in starts], reads_ready, writes_ready)
    if reads < reads_ready or writes < writes_ready:
        env.error("%s: %d of %d reads and %d of %d writes started"
                  % (what, reads, reads_ready, writes, writes_ready))


async def queue_behind_closed_space(env, probe, tile, targets, base, turn, what):
    """Writes first, then reads, all ready while the class 0 space is held at
    zero; then the space opens and the order of starts is checked."""
    scope = env.dut.g_tile[tile]
    what = "tile %d %s" % (tile, what)
    begin = env.now()
    for k in range(3):
        env.issue(tile, env.make_write(k, env.address(targets[k % len(targets)],
                                                      base + 0x1000 * k), 5))
    await ClockCycles(env.dut.clk_i, 60)
    for k in range(4):
        env.issue(tile, env.make_read(8 + k, env.address(targets[k % len(targets)],
                                                         base + 0x1000 * k + 0x800), 2))
    await ClockCycles(env.dut.clk_i, 100)
    opened = env.now()
    env.log.info("%s: AR taken in cycles %s, WLAST in cycles %s, space opened in cycle %d", what,
                 [h.cycle for h in probe.ar if h.cycle >= begin],
                 [h.cycle for h in probe.wlast if h.cycle >= begin], opened)
    if probe.class0_starts(after=begin):
        env.error("%s: a request started while the class 0 space was zero" % what)
    reads_ready = len([h for h in probe.ar if h.cycle >= begin])
    writes_ready = len([h for h in probe.wlast if h.cycle >= begin])
    scope.tx_space_limit.value = SPACE_OPEN
    await env.drain()
    check_turns(env, probe.class0_starts(after=opened - 1), turn, reads_ready, writes_ready,
                what)


async def write_short_of_room(env, probe, tile, targets, lead, offset):
    """A six-beat write request waits against four beats of class 0 space,
    then ten reads arrive. The one read that has the turn after a write
    request passes it, and no other, and the write starts first when the
    space opens."""
    scope = env.dut.g_tile[tile]
    what = "tile %d %s" % (tile, "after a lone write" if lead == WRITE else "after the turn test")
    scope.tx_space_limit.value = 4
    writes_before = len(probe.wlast)
    env.issue(tile, env.make_write(2, env.address(targets[0], 0x6000 + offset), 5))
    await wait_for(env, lambda: len(probe.wlast) > writes_before, 200, "W of the long write")
    waiting = probe.wlast[-1].cycle + 8
    await at_cycle(env, waiting)
    for k in range(10):
        env.issue(tile, env.make_read(k, env.address(targets[k % 4],
                                                     0x6800 + 0x40 * k + offset), 2))
    await ClockCycles(env.dut.clk_i, 300)
    opened = env.now()
    passed = [p for p in probe.class0_starts(after=waiting) if p.start < opened]
    reads_passed = [p for p in passed if p.kind == KIND_RD_REQ]
    env.log.info("%s: write short of room from cycle %d to %d, passed by %d reads", what,
                 waiting, opened, len(reads_passed))
    expected = 1 if lead == WRITE else 0
    if len(reads_passed) != expected:
        env.error("%s: a write request waiting for room was passed by %d read requests "
                  "(cycles %s), expected %d" % (what, len(reads_passed),
                                                [p.start for p in reads_passed], expected))
    if [p for p in passed if p.kind == KIND_WR_REQ]:
        env.error("%s: the six-beat write request started with four beats of space" % what)
    scope.tx_space_limit.value = SPACE_OPEN
    await env.drain()
    after = probe.class0_starts(after=opened - 1)
    if not after or after[0].kind != KIND_WR_REQ:
        env.error("%s: the first request after the space opened was not the waiting write"
                  % what)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def class0_turn(dut):
    """On every tile at once: the read requester has the class 0 turn out of
    reset and after a fabric reset, the write requester after a read request,
    the two alternate while both hold a packet, and a write short of room is
    passed by at most one read."""
    env = AxiEnv(dut)
    await env.start(release=False)
    tiles = list(range(env.num_tiles))
    for tile in tiles:
        dut.g_tile[tile].tx_space_limit.value = 0
    await env.release_reset()
    probes = {tile: TileProbe(env, tile) for tile in tiles}
    env.memory_latency(0, 6)

    # Other tiles as targets, and a separate 256-byte slot of each page per tile
    def targets(tile):
        return [(tile + step) % env.num_tiles for step in (7, 3, 5, 6)]

    def offset(tile):
        return 0x100 * tile

    async def every_tile(phase):
        tasks = [cocotb.start_soon(phase(tile)) for tile in tiles]
        for task in tasks:
            await task

    # Out of reset, both requesters waiting
    await every_tile(lambda tile: queue_behind_closed_space(
        env, probes[tile], tile, targets(tile), offset(tile), KIND_RD_REQ, "out of reset"))

    # One read alone hands the turn to the write requester
    async def after_read(tile):
        env.issue(tile, env.make_read(15, env.address(targets(tile)[3], 0x7000 + offset(tile)),
                                      2))
        await env.drain()
        dut.g_tile[tile].tx_space_limit.value = 0
        await queue_behind_closed_space(env, probes[tile], tile, targets(tile),
                                        0x8000 + offset(tile), KIND_WR_REQ,
                                        "after a read request")

    await every_tile(after_read)

    # A six-beat write request against four beats of space, with either turn
    async def short_of_room(tile):
        for lead in (None, WRITE):
            if lead == WRITE:
                env.issue(tile, env.make_write(3, env.address(targets(tile)[2],
                                                              0x7800 + offset(tile)), 1))
                await env.drain()
            await write_short_of_room(env, probes[tile], tile, targets(tile), lead, offset(tile))

    await every_tile(short_of_room)

    # After a fabric reset the read requester has the turn again
    for tile in tiles:
        dut.g_tile[tile].tx_space_limit.value = 0
    await env.reset()
    await every_tile(lambda tile: queue_behind_closed_space(
        env, probes[tile], tile, targets(tile), 0x4000 + offset(tile), KIND_RD_REQ,
        "after a fabric reset"))
    await env.finish()


# -----------------------------------------------------------------------------
# Error reports meeting in one cycle
# -----------------------------------------------------------------------------
class ApbPins:
    """Drives one APB write on the pins at a chosen cycle, so that it can be
    placed against an error report. The register model is not told."""

    def __init__(self, env, tile):
        self.env = env
        self.scope = env.dut.g_tile[tile]

    async def write(self, address: int, value: int, access: int) -> None:
        scope = self.scope
        await at_cycle(self.env, access - 1)
        scope.ni_psel.value = 1
        scope.ni_penable.value = 0
        scope.ni_pwrite.value = 1
        scope.ni_paddr.value = address
        scope.ni_pwdata.value = value
        scope.ni_pstrb.value = 0xF
        await RisingEdge(self.env.dut.clk_i)
        scope.ni_penable.value = 1
        await RisingEdge(self.env.dut.clk_i)
        scope.ni_psel.value = 0
        scope.ni_penable.value = 0
        scope.ni_pwrite.value = 0

    async def read(self, address: int, setup: int) -> Optional[int]:
        """One read with its setup phase in the given cycle. Returns at the
        edge after the access phase, so that reads can follow back to back."""
        scope = self.scope
        clk = self.env.dut.clk_i
        await at_cycle(self.env, setup)
        scope.ni_psel.value = 1
        scope.ni_penable.value = 0
        scope.ni_pwrite.value = 0
        scope.ni_paddr.value = address
        scope.ni_pstrb.value = 0
        await RisingEdge(clk)
        scope.ni_penable.value = 1
        await FallingEdge(clk)
        value = None
        if int(scope.ni_pready.value) and not int(scope.ni_pslverr.value):
            value = int(scope.ni_prdata.value)
        await RisingEdge(clk)
        scope.ni_psel.value = 0
        scope.ni_penable.value = 0
        return value

    async def poll(self, address: int, first: int, count: int) -> List[tuple]:
        """Back-to-back reads from setup cycle first: (setup cycle, value)."""
        values = []
        for index in range(count):
            setup = first + 2 * index
            values.append((setup, await self.read(address, setup)))
        return values


def visible_from(values: List[tuple], bit: int, state: int) -> Optional[set]:
    """Cycles from which a bit can have read as state, given reads of it
    every other cycle, or None if no read showed the change."""
    for index, (setup, value) in enumerate(values):
        if value is None:
            return None
        if (value >> bit) & 1 == state:
            if index == 0:
                return None
            return {values[index - 1][0] + 1, setup}
    return None


def first_error(txn, kind: int) -> Dict[int, int]:
    return {regs.FIRST_ERR_ADDR_LO: txn.addr & 0xFFFFFFFF,
            regs.FIRST_ERR_ADDR_HI: (txn.addr >> 32) & 0xFFFF,
            regs.FIRST_ERR_INFO: (txn.id & 0xFF) | (kind << 8)
            | (int(txn.direction == WRITE) << 16) | (1 << 31)}


NO_ERROR = {regs.FIRST_ERR_ADDR_LO: 0, regs.FIRST_ERR_ADDR_HI: 0, regs.FIRST_ERR_INFO: 0}


async def expect_registers(env, tile, status: int, capture: Dict[int, int], what: str):
    value = await env.apb_read(tile, regs.ERR_STATUS)
    if value != status:
        env.error("%s: ERR_STATUS 0x%x, expected 0x%x" % (what, value, status))
    for address, want in capture.items():
        value = await env.apb_read(tile, address)
        if value != want:
            env.error("%s: register 0x%03x reads 0x%x, expected 0x%x"
                      % (what, address, value, want))


def rise_after(probe, cycle: int, limit: int = 60) -> Optional[int]:
    for now in range(cycle, cycle + limit):
        if probe.irq_at(now) == 1:
            return now
    return None


def fall_after(probe, cycle: int, limit: int = 60) -> Optional[int]:
    for now in range(cycle, cycle + limit):
        if probe.irq_at(now) == 0:
            return now
    return None


@cocotb.test(timeout_time=200, timeout_unit="us")
async def error_collisions(dut):
    """Error reports of the read and write paths in one cycle, and a
    write-one-to-clear of ERR_STATUS in the cycle of a report, placed by the
    cycle in which each path's report reaches ERR_STATUS, read over APB."""
    env = AxiEnv(dut)
    await env.start()
    tile = 2
    target = 5
    probe = TileProbe(env, tile)
    pins = ApbPins(env, tile)
    clk = dut.clk_i
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x3)
    serial = [0]

    def decode_read():
        serial[0] += 1
        return env.make_read(0x40 + serial[0] % 0x40, outside(env, 0x40 * serial[0]), 1)

    def unsupported_write():
        serial[0] += 1
        return env.make_write(0x80 + serial[0] % 0x40,
                              env.address(target, 0x40 * serial[0]), 6, cache=0x0)

    async def clear(value=0x3):
        await pins.write(regs.ERR_STATUS, value, env.now() + 2)
        await ClockCycles(clk, 4)

    # Cycles from the address handshake to ERR_STATUS showing the report, and
    # from the access phase of a clear to ERR_STATUS reading zero, measured by
    # reads every other cycle at both phases until one cycle remains
    async def report_latency(make_txn, handshakes, bit, what):
        candidates = None
        for trial in range(6):
            txn = make_txn()
            first = env.now() + 2
            poller = cocotb.start_soon(pins.poll(regs.ERR_STATUS, first, 24))
            await at_cycle(env, first + 3 + trial % 2)
            env.issue(tile, txn)
            values = await poller
            taken = handshake_cycle(env, handshakes, txn, what)
            seen = visible_from(values, bit, 1)
            await clear()
            if taken is None or seen is None:
                env.error("%s: ERR_STATUS did not show the report (reads %s)" % (what, values))
                return None
            window = {cycle - taken for cycle in seen}
            candidates = window if candidates is None else candidates & window
            if len(candidates) <= 1:
                break
        if not candidates or len(candidates) != 1:
            env.error("%s: report cycle not resolved (%s)" % (what, candidates))
            return None
        return candidates.pop()

    async def clear_latency_of():
        candidates = None
        for trial in range(4):
            env.issue(tile, decode_read())
            await ClockCycles(clk, 40)
            access = env.now() + 3
            await pins.write(regs.ERR_STATUS, 0x3, access)
            values = await pins.poll(regs.ERR_STATUS, access + 1 + trial % 2, 6)
            seen = visible_from([(access, 1)] + values, 0, 0)
            if seen is None:
                env.error("a clear of ERR_STATUS was not seen (reads %s)" % values)
                return None
            window = {cycle - access for cycle in seen if cycle > access}
            candidates = window if candidates is None else candidates & window
            if len(candidates) <= 1:
                break
        if not candidates or len(candidates) != 1:
            env.error("clear cycle not resolved (%s)" % candidates)
            return None
        return candidates.pop()

    read_latency = await report_latency(decode_read, probe.ar, 0, "DECERR read")
    write_latency = await report_latency(unsupported_write, probe.aw, 1, "SLVERR write")
    clear_latency = await clear_latency_of()
    env.log.info("cycles to ERR_STATUS: read report %s, write report %s, clear %s",
                 read_latency, write_latency, clear_latency)
    if None in (read_latency, write_latency, clear_latency):
        await env.apb_write(tile, regs.ERR_STATUS, 0x7)
        await env.finish()
        return

    # irq_o follows ERR_STATUS AND IRQ_ENABLE in the same cycle
    env.issue(tile, decode_read())
    await ClockCycles(clk, 40)
    taken = probe.ar[-1].cycle
    if rise_after(probe, taken) != taken + read_latency:
        env.error("irq_o rose in cycle %s, ERR_STATUS showed the read report from cycle %d"
                  % (rise_after(probe, taken), taken + read_latency))
    access = env.now() + 3
    await pins.write(regs.ERR_STATUS, 0x3, access)
    await ClockCycles(clk, 10)
    if fall_after(probe, access) != access + clear_latency:
        env.error("irq_o fell in cycle %s, ERR_STATUS read zero from cycle %d"
                  % (fall_after(probe, access), access + clear_latency))
    env.issue(tile, unsupported_write())
    await ClockCycles(clk, 40)
    taken = probe.aw[-1].cycle
    if rise_after(probe, taken) != taken + write_latency:
        env.error("irq_o rose in cycle %s, ERR_STATUS showed the write report from cycle %d"
                  % (rise_after(probe, taken), taken + write_latency))
    await clear()

    # Read and write reports swept across each other
    met = 0
    for offset in range(-4, 5):
        read, write = decode_read(), unsupported_write()
        start = env.now() + 2
        for when, txn in sorted(((start + max(0, -offset), read), (start + max(0, offset), write)),
                                key=lambda item: item[0]):
            await at_cycle(env, when)
            env.issue(tile, txn)
        await ClockCycles(clk, 40)
        read_taken = handshake_cycle(env, probe.ar, read, "read")
        write_taken = handshake_cycle(env, probe.aw, write, "write")
        if read_taken is None or write_taken is None:
            break
        read_report = read_taken + read_latency
        write_report = write_taken + write_latency
        if read_report == write_report:
            met += 1
        first = read if read_report <= write_report else write
        kind = regs.KIND_DECODE if first is read else regs.KIND_UNSUPPORTED
        env.log.info("write report %d cycles after the read report, %s captured",
                     write_report - read_report, first.direction)
        await expect_registers(env, tile, 0x3, first_error(first, kind),
                               "reports %d cycles apart" % (write_report - read_report))
        await clear()
    env.log.info("read and write reports met in one cycle in %d of 9 trials", met)
    if not met:
        env.error("no read and write reports met in one cycle")

    # Clear swept across a report, with DECODE already set
    met = 0
    for offset in range(read_latency - clear_latency - 3, read_latency - clear_latency + 4):
        held = decode_read()
        env.issue(tile, held)
        await ClockCycles(clk, 40)
        new = decode_read()
        start = env.now() + 4
        access = start + offset
        writer = cocotb.start_soon(pins.write(regs.ERR_STATUS, 0x1, access))
        await at_cycle(env, start)
        env.issue(tile, new)
        await writer
        await ClockCycles(clk, 40)
        taken = handshake_cycle(env, probe.ar, new, "read")
        if taken is None:
            break
        report = taken + read_latency
        cleared = access + clear_latency
        window = [probe.irq_at(c) for c in range(min(report, cleared) - 1,
                                                  max(report, cleared) + 2)]
        what = "clear %d cycles after the report" % (cleared - report)
        if cleared < report:
            status, capture = 0x1, first_error(new, regs.KIND_DECODE)
        elif cleared == report:
            met += 1
            status, capture = 0x1, first_error(held, regs.KIND_DECODE)
            if 0 in window:
                env.error("%s: irq_o fell (%s)" % (what, window))
        else:
            status, capture = 0x0, NO_ERROR
        await expect_registers(env, tile, status, capture, what)
        await clear()
    env.log.info("a clear met a report in one cycle in %d of 7 trials", met)
    if not met:
        env.error("no clear met a report in one cycle")

    # Many reports of both paths overlapping, every one counted
    await env.apb_write(tile, regs.ERR_STATUS, 0x7)
    for k in range(24):
        env.issue(tile, env.make_read(k, outside(env, 0x100 + 0x40 * k), 1) if k % 2 else
                  env.make_read(k, env.address(target, 0x2000 + 0x40 * k), 8, cache=0x0))
        env.issue(tile, env.make_write(k, outside(env, 0x800 + 0x40 * k), 1) if k % 2 else
                  env.make_write(k, env.address(target, 0x3000 + 0x40 * k), 6, cache=0x0))
    await env.drain()
    await env.apb_write(tile, regs.ERR_STATUS, 0x7)
    await env.finish()


# -----------------------------------------------------------------------------
# Response packets that match no outstanding part
# -----------------------------------------------------------------------------
async def inject(env, tile, beats: List[int], source: int) -> None:
    """Offers one class 1 packet to the interface's egress in place of the node."""
    scope = env.dut.g_tile[tile]
    clk = env.dut.clk_i
    await RisingEdge(clk)
    for index, data in enumerate(beats):
        scope.rx_tvalid.value = 1
        scope.rx_tdata.value = data
        scope.rx_tlast.value = int(index == len(beats) - 1)
        scope.rx_tid.value = source
        scope.rx_tuser.value = 1
        while True:
            await FallingEdge(clk)
            ready = int(scope.ni_rx_tready.value)
            await RisingEdge(clk)
            if ready:
                break
    scope.rx_tvalid.value = 0
    scope.rx_tlast.value = 0
    await ClockCycles(clk, 4)


def response_header(kind: int, tag: int, length: int = 0) -> int:
    return kind | (tag << 2) | (length << 7)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def unmatched_response(dut):
    """Response packets for a tag not outstanding, of the wrong kind, of the
    wrong length and without a data beat are dropped, counted and captured,
    and the genuine responses still complete."""
    env = AxiEnv(dut)
    await env.start()
    tile, server = 6, 1
    scope = dut.g_tile[tile]
    probe = TileProbe(env, tile)
    model = env.model.regs[tile]
    source = coord_node(*tile_coord(server, env.mesh))
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x4)

    # One read and one write left outstanding at a slow memory
    env.memories[server].latency = (500, 520)
    read = env.make_read(5, env.address(server, 0x200), 3)
    write = env.make_write(6, env.address(server, 0x400), 2)
    env.issue(tile, read)
    env.issue(tile, write)
    await wait_for(env, lambda: len(probe.class0_starts()) >= 2, 200, "both requests")
    read_tag = next(p.tag for p in probe.sent if p.kind == KIND_RD_REQ)
    write_tag = next(p.tag for p in probe.sent if p.kind == KIND_WR_REQ)
    await ClockCycles(dut.clk_i, 20)
    if int(dut.mesh_m_axis_tvalid.value) >> tile & 1:
        env.error("the node offered a packet when the egress was taken over")
    scope.rx_inject.value = 1
    zero = 0

    cases = [
        ("read response to a free tag", [response_header(KIND_RD_RSP, (read_tag + 1) % 32), zero],
         (read_tag + 1) % 32, 0),
        ("write response to a free tag", [response_header(KIND_WR_RSP, (write_tag + 1) % 32),
                                          zero], (write_tag + 1) % 32, 1),
        ("response with a request kind", [response_header(KIND_RD_REQ, read_tag), zero],
         read_tag, 0),
        ("read response of the wrong length", [response_header(KIND_RD_RSP, read_tag, 5)]
         + [0x5A] * 6, read_tag, 0),
        ("read response without a data beat", [response_header(KIND_RD_RSP, read_tag, 2)],
         read_tag, 0),
    ]
    for index, (what, beats, tag, is_write) in enumerate(cases):
        await inject(env, tile, beats, source)
        model.unmatched(tag, source, is_write)
        await ClockCycles(dut.clk_i, 10)
        await env.check_registers(tile, idle=False)
        if index == 0:
            await env.apb_write(tile, regs.ERR_STATUS, 0x4)

    scope.rx_inject.value = 0
    await env.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def write_response_no_data(dut):
    """A write response packet of one beat, TLAST on its header, is dropped
    and counted whether or not its tag is outstanding. The outstanding write
    keeps its record and tag and completes with its own response."""
    env = AxiEnv(dut)
    await env.start()
    tile, server = 6, 1
    scope = dut.g_tile[tile]
    probe = TileProbe(env, tile)
    model = env.model.regs[tile]
    source = coord_node(*tile_coord(server, env.mesh))
    await env.apb_write(tile, regs.IRQ_ENABLE, 0x4)

    # One write left outstanding at a slow memory
    env.memories[server].latency = (400, 420)
    write = Tracked(env, probe, "write", tile, env.make_write(6, env.address(server, 0x400), 2))
    await wait_for(env, lambda: len(probe.class0_starts()) >= 1, 200, "write request")
    write_tag = next(p.tag for p in probe.sent if p.kind == KIND_WR_REQ)
    await ClockCycles(dut.clk_i, 20)
    if int(dut.mesh_m_axis_tvalid.value) >> tile & 1:
        env.error("the node offered a packet when the egress was taken over")
    scope.rx_inject.value = 1

    cases = [("one-beat write response to the outstanding tag", write_tag),
             ("one-beat write response to a free tag", (write_tag + 1) % 32)]
    for what, tag in cases:
        await inject(env, tile, [response_header(KIND_WR_RSP, tag)], source)
        model.unmatched(tag, source, 1)
        await ClockCycles(dut.clk_i, 10)
        status = await env.apb_read(tile, regs.OUTSTANDING)
        if (status >> 8) & 0x1F != 1:
            env.error("%s: OUTSTANDING reads 0x%x, expected one write record" % (what, status))
        tags = await env.apb_read(tile, regs.TAGS_IN_USE)
        if (tags >> 8) & 0x3F != 1:
            env.error("%s: TAGS_IN_USE reads 0x%x, expected one write tag" % (what, tags))
        if [h for h in probe.b if h.ident == write.txn.id]:
            env.error("%s: B given before the write's own response arrived" % what)
        await env.check_registers(tile, idle=False)

    scope.rx_inject.value = 0
    await env.finish()
    if write.resolve() and write.responses[0].start <= write.requests[0].start:
        env.error("write response seen before its request")
    env.check()

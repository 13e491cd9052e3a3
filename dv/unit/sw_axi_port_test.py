# =============================================================================
# sw_axi_port_test.py : injection choice of the AXI5 NI node port
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from unit_common import Mismatches, after_edge, make_rng, read_int, settle, start_clock_and_reset

# -----------------------------------------------------------------------------
# Sources and the injection rule of the block datasheet (section 8.1)
# -----------------------------------------------------------------------------
RD, WR, CPL = 0, 1, 2
NAMES = ("rd", "wr", "cpl")
CLASS_OF = (0, 0, 1)
SLOTS = 8


class Source:
    """Packets of one source, the head presented while any is queued."""

    def __init__(self, index):
        self.index = index
        self.packets = []
        self.beat = 0
        self.count = 0

    def add(self, length, node):
        self.packets.append((length, node, self.count))
        self.count += 1

    @property
    def valid(self):
        return bool(self.packets)

    @property
    def length(self):
        return self.packets[0][0] if self.packets else 2

    def current(self):
        length, node, number = self.packets[0]
        data = (self.index << 200) | (number << 8) | self.beat
        return data, self.beat == length - 1, node

    def take(self):
        self.beat += 1
        if self.beat == self.packets[0][0]:
            self.packets.pop(0)
            self.beat = 0
            return True
        return False


class Rule:
    """Finalists per class and the round-robin choice between them."""

    def __init__(self):
        self.first = RD
        self.wr_turn = False
        self.locked = False
        self.owner = RD

    def offer(self, sources, space0, space1):
        if self.locked:
            return self.owner
        rd, wr, cpl = sources
        request = None
        if wr.valid and (not rd.valid or self.wr_turn):
            request = WR
        elif rd.valid:
            request = RD
        request_fits = request is not None and space0 >= sources[request].length
        response_fits = cpl.valid and space1 != 0
        if request_fits and response_fits:
            order = [(self.first + step) % 3 for step in range(3)]
            return request if order.index(request) < order.index(CPL) else CPL
        if request_fits:
            return request
        if response_fits:
            return CPL
        return None

    def step(self, offered, accepted, tail):
        if offered is None:
            return
        if accepted and tail:
            self.locked = False
            self.first = (offered + 1) % 3
            if offered == RD:
                self.wr_turn = True
            elif offered == WR:
                self.wr_turn = False
        else:
            self.locked = True
            self.owner = offered


# -----------------------------------------------------------------------------
# Cycle driver and checker
# -----------------------------------------------------------------------------
class Port:

    def __init__(self, dut, title):
        self.dut = dut
        self.sources = [Source(index) for index in range(3)]
        self.rule = Rule()
        self.check = Mismatches(dut._log, title)
        self.cycle = 0
        self.trace = []

    def drive_sources(self):
        for source in self.sources:
            name = NAMES[source.index]
            getattr(self.dut, name + "_valid_i").value = int(source.valid)
            getattr(self.dut, name + "_len_i").value = source.length
            data, last, node = source.current() if source.valid else (0, 0, 0)
            getattr(self.dut, name + "_data_i").value = data
            getattr(self.dut, name + "_last_i").value = int(last)
            getattr(self.dut, name + "_node_i").value = node

    async def cycle_with(self, space0, space1, tready):
        """Drive one cycle, check the port against the rule, advance both."""
        dut = self.dut
        await after_edge()
        self.drive_sources()
        dut.space0_i.value = space0
        dut.space1_i.value = space1
        dut.node_tx_tready_i.value = int(tready)
        await settle()

        expected = self.rule.offer(self.sources, space0, space1)
        tvalid = read_int(dut.node_tx_tvalid_o)
        self.check.check(tvalid == int(expected is not None),
                         "cycle %d: TVALID %d, expected offer %s (S0 %d, S1 %d)" %
                         (self.cycle, tvalid, NAMES[expected] if expected is not None else "none",
                          space0, space1))
        tail = False
        if expected is not None and tvalid:
            data, last, node = self.sources[expected].current()
            self.check.check(read_int(dut.node_tx_tdata_o) == data,
                             "cycle %d: TDATA of %s expected" % (self.cycle, NAMES[expected]))
            self.check.check(read_int(dut.node_tx_tlast_o) == int(last),
                             "cycle %d: TLAST" % self.cycle)
            self.check.check(read_int(dut.node_tx_tdest_o) == node,
                             "cycle %d: TDEST" % self.cycle)
            self.check.check(read_int(dut.node_tx_tuser_o) == CLASS_OF[expected],
                             "cycle %d: TUSER" % self.cycle)
            tail = last
        for source in self.sources:
            ready = read_int(getattr(dut, NAMES[source.index] + "_ready_o"))
            self.check.check(ready == int(expected == source.index and tready),
                             "cycle %d: ready of %s is %d" % (self.cycle, NAMES[source.index],
                                                              ready))
        self.trace.append(expected)

        accepted = expected is not None and tready
        if accepted:
            self.sources[expected].take()
        self.rule.step(expected, accepted, tail)
        self.cycle += 1
        await RisingEdge(dut.clk_i)
        return expected


async def start(dut, title):
    port = Port(dut, title)
    port.drive_sources()
    dut.space0_i.value = 0
    dut.space1_i.value = 0
    dut.node_tx_tready_i.value = 0
    await start_clock_and_reset(dut)
    return port


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_port_throttle_release(dut):
    """Both classes wait through a throttle, and the request does not fit at its release."""
    port = await start(dut, "throttle release")

    # Read request first, so the pointer and the turn go to the write requester
    port.sources[RD].add(2, 5)
    for _ in range(2):
        await port.cycle_with(SLOTS, SLOTS, True)
    port.check.check(port.rule.first == WR and port.rule.wr_turn, "setup: write requester first")

    # Throttle holds both spaces at zero with a write and a response waiting
    port.sources[WR].add(6, 9)
    port.sources[CPL].add(2, 3)
    for _ in range(3):
        offered = await port.cycle_with(0, 0, False)
        port.check.check(offered is None, "nothing offered under the throttle")

    # Release with room for the response only, then for the write
    offered = await port.cycle_with(4, 6, True)
    port.check.check(offered == CPL, "response offered in the release cycle")
    await port.cycle_with(4, 5, True)
    offered = await port.cycle_with(6, 5, True)
    port.check.check(offered == WR, "write offered once class 0 space covers it")
    for _ in range(5):
        await port.cycle_with(6, 5, True)
    port.check.finish()
    assert port.check.count == 0


@cocotb.test()
async def test_port_review_cases(dut):
    """A write stream beside a response held on zero class 1 space, and the turn after a response."""
    port = await start(dut, "review cases")

    # Write stream of 6-beat packets, response waiting with class 1 space at zero
    for _ in range(3):
        port.sources[WR].add(6, 9)
    port.sources[CPL].add(2, 3)
    starts = []
    space0 = [6, 5, 4, 3, 2, 1, 4, 5, 6, 5, 4, 3, 2, 1, 4, 5, 6, 5, 4, 3, 2, 1]
    for cycle, value in enumerate(space0):
        locked_before = port.rule.locked
        offered = await port.cycle_with(value, 0, True)
        if offered == WR and not locked_before:
            starts.append(cycle)
    port.check.check(starts == [0, 8, 16], "write heads in cycles %s, expected 0, 8, 16" % starts)

    # Response and write both waiting, the pointer at the completer after a write
    port.sources[WR].add(6, 9)
    offered = await port.cycle_with(8, 4, True)
    port.check.check(offered == CPL, "response first after the write stream")
    await port.cycle_with(8, 4, True)
    offered = await port.cycle_with(6, 4, True)
    port.check.check(offered == WR, "write starts in the cycle after the response")
    for _ in range(5):
        await port.cycle_with(6, 4, True)
    port.check.finish()
    assert port.check.count == 0


@cocotb.test()
async def test_port_lone_requester(dut):
    """A requester alone starts without the turn, from reset and after its own packet."""
    port = await start(dut, "lone requester")

    def heads_of(offers):
        return [step for step, (offered, locked) in enumerate(offers)
                if offered is not None and not locked]

    # Writes alone while the turn is at the read requester, as out of reset
    port.sources[WR].add(6, 9)
    port.sources[WR].add(3, 9)
    offers = []
    for _ in range(11):
        locked = port.rule.locked
        offers.append((await port.cycle_with(SLOTS, 0, True), locked))
    port.check.check(heads_of(offers) == [0, 6], "write heads in steps %s, expected 0 and 6"
                     % heads_of(offers))
    port.check.check(all(offered in (WR, None) for offered, _ in offers), "only writes offered")

    # Reads alone, the turn at the write requester after the first
    port.sources[RD].add(2, 5)
    port.sources[RD].add(2, 5)
    offers = []
    for _ in range(6):
        locked = port.rule.locked
        offers.append((await port.cycle_with(SLOTS, 0, True), locked))
    port.check.check(heads_of(offers) == [0, 2], "read heads in steps %s, expected 0 and 2"
                     % heads_of(offers))
    port.check.finish()
    assert port.check.count == 0


@cocotb.test()
async def test_port_random(dut):
    """Random packets, space and throttle stretches, every cycle against the rule."""
    port = await start(dut, "random")
    rng = make_rng("test_port_random")
    throttle = 0
    offers = [0, 0, 0]
    for _ in range(6000):
        for source in port.sources:
            if len(source.packets) < 3 and rng.random() < 0.15:
                source.add(rng.randint(2, 8), rng.randrange(256))
        if throttle == 0 and rng.random() < 0.03:
            throttle = rng.randint(1, 6)
        if throttle:
            throttle -= 1
            space0, space1 = 0, 0
        else:
            space0 = rng.choice([0, rng.randint(0, SLOTS), SLOTS, rng.randint(2, 8)])
            space1 = rng.choice([0, rng.randint(1, SLOTS)])
        # The node gives space only with TREADY high and keeps TREADY high
        # through a packet it has admitted
        tready = port.rule.locked or space0 != 0 or space1 != 0 or rng.random() < 0.5
        offered = await port.cycle_with(space0, space1, tready)
        if offered is not None:
            offers[offered] += 1
    dut._log.info("beats offered: rd %d, wr %d, cpl %d", *offers)
    port.check.check(min(offers) > 500, "every source offered beats: %s" % offers)
    port.check.finish()
    assert port.check.count == 0

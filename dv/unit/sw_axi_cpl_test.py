# =============================================================================
# sw_axi_cpl_test.py : unit tests of the AXI5 network interface completer
# =============================================================================

import collections

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from unit_common import Mismatches, make_rng, read_int, run_params, start_clock_and_reset

# -----------------------------------------------------------------------------
# Packet formats of the block datasheet
# -----------------------------------------------------------------------------
KIND_RD_REQ = 0
KIND_WR_REQ = 1
KIND_RD_RSP = 2
KIND_WR_RSP = 3

RD_PART_BEATS = 7
WR_PART_BEATS = 5
STRB_W = 32
DATA_MASK = (1 << 256) - 1

# Completer sizes stated in its datasheet
STAGE_BEATS = 16
READY_PACKETS = 2

# Zero-load cycle counts stated in the completer datasheet
TAIL_TO_ADDRESS = 1
RESPONSE_TO_HEAD = 2


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


class Request:
    """One request packet as the node egress delivers it."""

    def __init__(self, rng, node, tag, write, length=None, size=None):
        self.node = node
        self.tag = tag
        self.write = write
        limit = WR_PART_BEATS if write else RD_PART_BEATS
        self.len = rng.randrange(limit) if length is None else length
        self.addr = rng.getrandbits(48)
        self.size = rng.randrange(6) if size is None else size
        self.burst = rng.choice([0, 1, 2])
        self.cache = rng.getrandbits(4)
        self.prot = rng.getrandbits(3)
        self.qos = rng.getrandbits(4)
        self.region = rng.getrandbits(4)
        self.trace = rng.getrandbits(1)
        if write:
            self.data = [rng.getrandbits(256) for _ in range(self.len + 1)]
            self.strb = [rng.getrandbits(STRB_W) for _ in range(self.len + 1)]
            self.wtrace = [rng.getrandbits(1) for _ in range(self.len + 1)]
        else:
            self.data = []
            self.strb = []
            self.wtrace = []

    def header(self):
        word = (KIND_WR_REQ if self.write else KIND_RD_REQ) | (self.tag << 2) | (self.addr << 7)
        word |= (self.len << 55) | (self.size << 58) | (self.burst << 61) | (self.cache << 63)
        word |= (self.prot << 67) | (self.qos << 70) | (self.region << 74) | (self.trace << 78)
        for beat, bit in enumerate(self.wtrace):
            word |= bit << (79 + beat)
        for beat, strb in enumerate(self.strb):
            word |= strb << (84 + STRB_W * beat)
        return word

    def beats(self):
        body = self.data if self.write else [0]
        return [self.header()] + body

    def address_fields(self):
        return (self.addr, self.len, self.size, self.burst, self.cache, self.prot, self.qos,
                self.region, self.trace)

    def key(self):
        return (self.write, self.node, self.tag)

    def stage_beats(self):
        return self.len + 1 if self.write else 0


# -----------------------------------------------------------------------------
# Node egress: the pick rule of the node's interface specification
# -----------------------------------------------------------------------------
class Egress:
    """Picks a packet only in a cycle in which it is not streaming and class
    ready is high, presents its head in the next cycle, and may drop TVALID
    inside a packet. The earliest pick after a packet is the cycle in which
    its tail is taken."""

    def __init__(self, dut, rng, bubble=0.0, gap=0.0):
        self.dut = dut
        self.rng = rng
        self.bubble = bubble
        self.gap = gap
        self.queue = collections.deque()
        self.beats = []
        self.packet = None
        self.head_next = False
        self.presented = []

    def reset(self):
        self.queue.clear()
        self.beats = []
        self.packet = None
        self.head_next = False
        self.drive_idle()

    def drive_idle(self):
        self.dut.req_valid_i.value = 0
        self.dut.req_last_i.value = 0

    def idle(self):
        return not self.queue and not self.beats

    def step(self, ready, events):
        """Drives the beat of this cycle; returns nothing. Every presented
        beat is taken, because the completer has no ready."""
        streaming_after = False
        if self.beats:
            at_head = self.head_next
            if not at_head and self.rng.random() < self.bubble:
                self.drive_idle()
                streaming_after = True
            else:
                beat = self.beats.pop(0)
                last = not self.beats
                self.dut.req_valid_i.value = 1
                self.dut.req_data_i.value = beat
                self.dut.req_last_i.value = int(last)
                self.dut.req_node_i.value = self.packet.node
                if at_head:
                    events["head"] = self.packet
                if last:
                    events["tail"] = self.packet
                self.head_next = False
                streaming_after = not last
        else:
            self.drive_idle()

        # Pick for the next cycle
        if not streaming_after and self.queue and ready and self.rng.random() >= self.gap:
            self.packet = self.queue.popleft()
            self.beats = self.packet.beats()
            self.head_next = True


# -----------------------------------------------------------------------------
# Tile memory with out-of-order and interleaved responses
# -----------------------------------------------------------------------------
class Memory:
    """AXI subordinate that checks the completer's requests against the
    arrival order of request packets and answers in random order."""

    def __init__(self, dut, rng, check, ready=1.0, r_gap=0.0, b_gap=0.0, r_switch=0.5):
        self.dut = dut
        self.rng = rng
        self.check = check
        self.ready = ready
        self.r_gap = r_gap
        self.b_gap = b_gap
        self.r_switch = r_switch
        self.stall = False
        self.reset()

    def reset(self):
        self.reads_expected = collections.deque()
        self.writes_expected = collections.deque()
        self.w_expected = collections.deque()
        self.w_beat = 0
        self.reads = {}
        self.writes = {}
        self.w_done = collections.Counter()
        self.b_ready = []
        self.new_reads = {}
        self.new_b = []
        self.r_current = None
        self.r_beat = None
        self.b_current = None
        self.completed = {}
        self.handshakes = collections.Counter()
        dut = self.dut
        dut.m_axi_arready.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_ridunq.value = 1
        dut.m_axi_bidunq.value = 1
        dut.m_axi_rid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        dut.m_axi_rtrace.value = 0
        dut.m_axi_bid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_btrace.value = 0

    def expect(self, request):
        if request.write:
            self.writes_expected.append(request)
            self.w_expected.append(request)
        else:
            self.reads_expected.append(request)

    def sample(self, out):
        """Reads the manager port outputs of this cycle."""
        dut = self.dut
        out["arvalid"] = read_int(dut.m_axi_arvalid)
        out["awvalid"] = read_int(dut.m_axi_awvalid)
        out["wvalid"] = read_int(dut.m_axi_wvalid)
        out["rready"] = read_int(dut.m_axi_rready)
        out["bready"] = read_int(dut.m_axi_bready)
        out["awakeup"] = read_int(dut.m_axi_awakeup)

    def address(self, prefix):
        dut = self.dut
        names = ["addr", "len", "size", "burst", "cache", "prot", "qos", "region", "trace"]
        return tuple(read_int(getattr(dut, "m_axi_%s%s" % (prefix, name))) for name in names)

    def step(self, out, events):
        dut = self.dut
        check = self.check
        go = (lambda: (not self.stall) and self.rng.random() < self.ready)

        # Transactions whose address or last W beat was taken at the last
        # edge may be answered from this cycle on
        self.reads.update(self.new_reads)
        self.new_reads = {}
        self.b_ready.extend(self.new_b)
        self.new_b = []

        # AR
        arready = go()
        if out["arvalid"] and arready:
            ident = read_int(dut.m_axi_arid)
            check.check(bool(self.reads_expected), "AR with no read request waiting")
            if self.reads_expected:
                request = self.reads_expected.popleft()
                check.check(self.address("ar") == request.address_fields(),
                            "AR fields %s, expected %s" % (self.address("ar"),
                                                           request.address_fields()))
                check.check(ident not in self.reads and ident not in self.writes and
                            ident not in self.new_reads, "AR ID %d already outstanding" % ident)
                check.check(read_int(dut.m_axi_arlock) == 0 and read_int(dut.m_axi_aridunq) == 1,
                            "ARLOCK or ARIDUNQ")
                check.check(out["awakeup"] == 1, "AWAKEUP low at ARVALID")
                beats = [(self.rng.getrandbits(256), self.rng.getrandbits(2),
                          self.rng.getrandbits(1)) for _ in range(request.len + 1)]
                self.new_reads[ident] = [request, beats, 0]
            events["ar"] = True
            self.handshakes["ar"] += 1
        dut.m_axi_arready.value = int(arready)

        # AW
        awready = go()
        if out["awvalid"] and awready:
            ident = read_int(dut.m_axi_awid)
            check.check(bool(self.writes_expected), "AW with no write request waiting")
            if self.writes_expected:
                request = self.writes_expected.popleft()
                check.check(self.address("aw") == request.address_fields(),
                            "AW fields %s, expected %s" % (self.address("aw"),
                                                           request.address_fields()))
                check.check(ident not in self.reads and ident not in self.writes and
                            ident not in self.new_reads, "AW ID %d already outstanding" % ident)
                check.check(read_int(dut.m_axi_awlock) == 0 and read_int(dut.m_axi_awidunq) == 1,
                            "AWLOCK or AWIDUNQ")
                check.check(out["awakeup"] == 1, "AWAKEUP low at AWVALID")
                self.writes[ident] = request
                self.try_b(ident)
            events["aw"] = True
            self.handshakes["aw"] += 1
        dut.m_axi_awready.value = int(awready)

        # W, in the arrival order of write packets
        wready = go()
        if out["wvalid"] and wready:
            check.check(bool(self.w_expected), "W beat with no write request waiting")
            if self.w_expected:
                request = self.w_expected[0]
                beat = self.w_beat
                got = (read_int(dut.m_axi_wdata), read_int(dut.m_axi_wstrb),
                       read_int(dut.m_axi_wtrace), read_int(dut.m_axi_wlast))
                want = (request.data[beat], request.strb[beat], request.wtrace[beat],
                        int(beat == request.len))
                check.check(got[1:] == want[1:] and got[0] == want[0],
                            "W beat %d of tag %d: strb/trace/last %s, expected %s%s" %
                            (beat, request.tag, got[1:], want[1:],
                             "" if got[0] == want[0] else ", data differs"))
                self.w_beat += 1
                if self.w_beat > request.len:
                    self.w_beat = 0
                    self.w_expected.popleft()
                    self.w_done[id(request)] += 1
                    for ident, pending in self.writes.items():
                        if pending is request:
                            self.try_b(ident)
            events["w"] = True
            self.handshakes["w"] += 1
        dut.m_axi_wready.value = int(wready)

        # R: interleaved across IDs, in any order. A beat driven in this
        # cycle is taken at the next edge if RREADY is high now.
        if self.r_current is None:
            candidates = [ident for ident, entry in self.reads.items() if entry[2] < len(entry[1])]
            if candidates and self.rng.random() >= self.r_gap:
                ident = self.rng.choice(candidates)
                entry = self.reads[ident]
                data, resp, trace = entry[1][entry[2]]
                self.r_current = ident
                dut.m_axi_rvalid.value = 1
                dut.m_axi_rid.value = ident
                dut.m_axi_rdata.value = data
                dut.m_axi_rresp.value = resp
                dut.m_axi_rtrace.value = trace
                dut.m_axi_rlast.value = int(entry[2] == len(entry[1]) - 1)
            else:
                dut.m_axi_rvalid.value = 0
        if self.r_current is not None and out["rready"]:
            ident = self.r_current
            entry = self.reads[ident]
            entry[2] += 1
            if entry[2] == len(entry[1]):
                del self.reads[ident]
                self.completed[entry[0].key()] = entry
                events["r_last"] = True
            self.r_current = None
            self.handshakes["r"] += 1

        # B, in any order
        if self.b_current is None:
            if self.b_ready and self.rng.random() >= self.b_gap:
                ident = self.b_ready.pop(self.rng.randrange(len(self.b_ready)))
                response = (self.rng.getrandbits(2), self.rng.getrandbits(1))
                self.b_current = (ident, response)
                dut.m_axi_bvalid.value = 1
                dut.m_axi_bid.value = ident
                dut.m_axi_bresp.value = response[0]
                dut.m_axi_btrace.value = response[1]
            else:
                dut.m_axi_bvalid.value = 0
        if self.b_current is not None and out["bready"]:
            ident, response = self.b_current
            request = self.writes.pop(ident)
            self.completed[request.key()] = response
            self.b_current = None
            events["b"] = True
            self.handshakes["b"] += 1

    def try_b(self, ident):
        request = self.writes[ident]
        if self.w_done[id(request)] and ident not in self.b_ready and ident not in self.new_b:
            self.w_done[id(request)] -= 1
            self.new_b.append(ident)


# -----------------------------------------------------------------------------
# Response packets
# -----------------------------------------------------------------------------
class Responses:
    """Takes response packets with random back-pressure and checks each one
    against what the memory returned for its request."""

    def __init__(self, dut, rng, check, memory, ready=1.0):
        self.dut = dut
        self.rng = rng
        self.check = check
        self.memory = memory
        self.ready = ready
        self.reset()

    def reset(self):
        self.packet = []
        self.length = None
        self.count = 0
        self.dut.rsp_ready_i.value = 0

    def sample(self, out):
        out["rsp_valid"] = read_int(self.dut.rsp_valid_o)

    def step(self, out, events):
        dut = self.dut
        check = self.check
        if self.packet:
            check.check(out["rsp_valid"] == 1, "bubble inside a response packet")
        ready = self.rng.random() < self.ready
        if out["rsp_valid"] and ready:
            data = read_int(dut.rsp_data_o)
            last = read_int(dut.rsp_last_o)
            length = read_int(dut.rsp_len_o)
            check.check(read_int(dut.rsp_class_o) == 1, "response class")
            if not self.packet:
                self.length = length
                self.node = read_int(dut.rsp_node_o)
                events["rsp_head"] = True
            check.check(length == self.length, "rsp_len changed inside a packet")
            self.packet.append(data)
            if last:
                self.finish()
                events["rsp_last"] = True
        dut.rsp_ready_i.value = int(ready)

    def finish(self):
        check = self.check
        header = self.packet[0]
        kind = field(header, 0, 2)
        tag = field(header, 2, 5)
        length = field(header, 7, 3)
        check.check(len(self.packet) == self.length, "packet of %d beats with rsp_len %d" %
                    (len(self.packet), self.length))
        check.check(field(header, 31, 225) == 0, "reserved header bits set")
        write = kind == KIND_WR_RSP
        check.check(kind in (KIND_RD_RSP, KIND_WR_RSP), "response kind %d" % kind)
        key = (write, self.node, tag)
        expected = self.memory.completed.pop(key, None)
        check.check(expected is not None, "response %s matches no completed request" % (key,))
        if expected is not None:
            if write:
                resp, trace = expected
                check.check(length == 0 and len(self.packet) == 2, "write response length")
                check.check(field(header, 10, 2) == resp and field(header, 24, 1) == trace,
                            "BRESP or BTRACE of tag %d" % tag)
                check.check(field(header, 12, 12) == 0 and field(header, 25, 6) == 0,
                            "unused response fields of a write")
                check.check(self.packet[1] == 0, "write response data beat not zero")
            else:
                request, beats, _ = expected
                check.check(length == request.len and len(self.packet) == request.len + 2,
                            "read response length %d for len %d" % (length, request.len))
                for beat, (data, resp, trace) in enumerate(beats):
                    check.check(field(header, 10 + 2 * beat, 2) == resp,
                                "RRESP of beat %d of tag %d" % (beat, tag))
                    check.check(field(header, 24 + beat, 1) == trace,
                                "RTRACE of beat %d of tag %d" % (beat, tag))
                    if beat + 1 < len(self.packet):
                        check.check(self.packet[beat + 1] == data,
                                    "data beat %d of tag %d" % (beat, tag))
                for beat in range(len(beats), RD_PART_BEATS):
                    check.check(field(header, 10 + 2 * beat, 2) == 0 and
                                field(header, 24 + beat, 1) == 0,
                                "response field of beat %d beyond the length" % beat)
        self.count += 1
        self.packet = []


# -----------------------------------------------------------------------------
# Class 0 ready: the completer datasheet's rule, cycle by cycle
# -----------------------------------------------------------------------------
class ReadyRule:
    """Entries in use count from the head beat to the last response beat,
    staging beats from the head beat of a write to each W handshake. Class 0
    ready in cycle t must equal the rule over everything before t."""

    def __init__(self, entries, check):
        self.entries = entries
        self.check = check
        self.reset()

    def reset(self):
        self.used = 0
        self.staged = 0
        self.low = collections.Counter()

    def expected(self):
        return int(self.entries - self.used >= READY_PACKETS and
                   STAGE_BEATS - self.staged >= READY_PACKETS * WR_PART_BEATS)

    def step(self, ready, out, events):
        self.check.check(out["awakeup"] == int(self.used > 0),
                         "AWAKEUP %d with %d entries in use" % (out["awakeup"], self.used))
        self.check.check(out["entries_used"] == self.used,
                         "entries_used_o %d, expected %d" % (out["entries_used"], self.used))
        self.check.check(ready == self.expected(),
                         "class 0 ready %d, expected %d (entries used %d, staged beats %d)" %
                         (ready, self.expected(), self.used, self.staged))
        if self.entries - self.used < READY_PACKETS:
            self.low["entries"] += 1
        if STAGE_BEATS - self.staged < READY_PACKETS * WR_PART_BEATS:
            self.low["staging"] += 1
        if "head" in events:
            self.used += 1
            self.staged += events["head"].stage_beats()
        if "rsp_last" in events:
            self.used -= 1
        if "w" in events:
            self.staged -= 1
        self.check.check(self.used <= self.entries, "more packets than entries delivered")
        self.check.check(self.staged <= STAGE_BEATS, "more write beats than staging delivered")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:

    def __init__(self, dut, name, entries, egress=None, memory=None, responses=None):
        self.dut = dut
        self.rng = make_rng(name)
        self.log = dut._log
        self.check = Mismatches(self.log, name)
        self.entries = entries
        self.egress = Egress(dut, self.rng, **(egress or {}))
        self.memory = Memory(dut, self.rng, self.check, **(memory or {}))
        self.responses = Responses(dut, self.rng, self.check, self.memory, **(responses or {}))
        self.rule = ReadyRule(entries, self.check)
        self.cycle = 0
        self.trace = collections.defaultdict(list)
        self.sent = 0
        self.in_reset = False
        self.tags = {}

    def new_request(self, write, length=None, size=None):
        while True:
            node = self.rng.getrandbits(8)
            tag = self.rng.getrandbits(5)
            if (write, node, tag) not in self.tags:
                break
        request = Request(self.rng, node, tag, write, length, size)
        self.tags[request.key()] = request
        return request

    def send(self, request):
        self.egress.queue.append(request)
        self.sent += 1

    def reset_models(self):
        self.egress.reset()
        self.memory.reset()
        self.responses.reset()
        self.rule.reset()
        self.tags = {}

    async def start(self):
        self.reset_models()
        self.dut.req_data_i.value = 0
        self.dut.req_node_i.value = 0
        await start_clock_and_reset(self.dut)
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            reset_at_edge = not read_int(dut.rst_ni)
            await FallingEdge(dut.clk_i)
            if reset_at_edge:
                self.in_reset = True
                self.check_reset_outputs()
                self.reset_models()
                self.cycle += 1
                continue
            self.in_reset = False
            out = {}
            self.memory.sample(out)
            self.responses.sample(out)
            ready = read_int(dut.class0_ready_o)
            events = {}
            self.egress.step(ready, events)
            if "head" in events:
                self.memory.expect(events["head"])
            self.memory.step(out, events)
            self.responses.step(out, events)
            out["entries_used"] = read_int(dut.entries_used_o)
            self.rule.step(ready, out, events)
            for name in ("tail", "head", "r_last", "b", "rsp_head", "rsp_last"):
                if name in events:
                    self.trace[name].append(self.cycle)
            for name in ("arvalid", "awvalid", "rsp_valid", "awakeup"):
                if out[name]:
                    self.trace[name].append(self.cycle)
            self.cycle += 1

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("class0_ready_o", "rsp_valid_o", "m_axi_arvalid", "m_axi_awvalid",
                     "m_axi_wvalid", "m_axi_rready", "m_axi_bready", "m_axi_awakeup"):
            self.check.check(read_int(getattr(dut, name)) == 0, "%s high in reset" % name)

    def done(self):
        return (self.egress.idle() and self.responses.count == self.expected_responses and
                not self.responses.packet)

    async def drain(self, limit):
        self.expected_responses = self.sent
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.done():
                break
        await FallingEdge(self.dut.clk_i)
        self.check.check(self.done(), "watchdog: %d of %d responses after %d cycles" %
                         (self.responses.count, self.sent, limit))
        self.check.check(not self.memory.completed, "responses never sent: %s" %
                         list(self.memory.completed)[:4])
        self.check.check(read_int(self.dut.entries_used_o) == 0, "entries left in use")


def entries_of_run():
    return run_params().get("CPL_ENTRIES", 16)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_zero_load(dut):
    """Exact cycle counts of one read and one write on an idle completer."""
    bench = Bench(dut, "zero_load", entries_of_run())
    await bench.start()
    check = bench.check
    for write in (False, True):
        for length in (0, 4):
            bench.trace.clear()
            bench.send(bench.new_request(write, length))
            await bench.drain(200)
            tail = bench.trace["tail"][0]
            head = bench.trace["head"][0]
            address = bench.trace["awvalid" if write else "arvalid"][0]
            check.check(address - tail == TAIL_TO_ADDRESS,
                        "tail to %s: %d cycles, expected %d" %
                        ("AWVALID" if write else "ARVALID", address - tail, TAIL_TO_ADDRESS))
            check.check(bench.trace["awakeup"][0] == head + 1,
                        "AWAKEUP rose %d cycles after the head" %
                        (bench.trace["awakeup"][0] - head))
            done = bench.trace["b" if write else "r_last"][0]
            response = bench.trace["rsp_valid"][0]
            check.check(response - done == RESPONSE_TO_HEAD,
                        "%s to response head valid: %d cycles, expected %d" %
                        ("B" if write else "last R", response - done, RESPONSE_TO_HEAD))
            dut._log.info("%s len %d: tail to address %d, completion to head %d",
                          "write" if write else "read", length, address - tail, response - done)
    check.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_every_length(dut):
    """Reads of 1 to 7 beats and writes of 1 to 5 beats at every size."""
    bench = Bench(dut, "every_length", entries_of_run(),
                  memory={"ready": 0.7, "r_gap": 0.2, "b_gap": 0.2},
                  responses={"ready": 0.7})
    await bench.start()
    for size in range(6):
        for length in range(RD_PART_BEATS):
            bench.send(bench.new_request(False, length, size))
        for length in range(WR_PART_BEATS):
            bench.send(bench.new_request(True, length, size))
    await bench.drain(20000)
    bench.check.finish()


async def random_traffic(dut, name, packets, egress, memory, responses):
    bench = Bench(dut, name, entries_of_run(), egress, memory, responses)
    await bench.start()
    for _ in range(packets):
        bench.send(bench.new_request(bench.rng.random() < 0.5))
    await bench.drain(packets * 60)
    dut._log.info("%s: %d packets, handshakes %s, cycles of ready low by limit %s", name,
                  bench.sent, dict(bench.memory.handshakes), dict(bench.rule.low))
    bench.check.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_random_fast(dut):
    """Random mix against a fast memory: back-to-back packets, ready held low by a full tracker."""
    await random_traffic(dut, "random_fast", 600, {}, {"r_switch": 0.9}, {})


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_random_backpressure(dut):
    """Random mix with back-pressure on every channel, interleaved and out-of-order R."""
    await random_traffic(dut, "random_backpressure", 600, {"bubble": 0.2, "gap": 0.2},
                         {"ready": 0.5, "r_gap": 0.3, "b_gap": 0.3}, {"ready": 0.5})


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_slow_memory(dut):
    """A slow memory keeps the tracker and staging full, so class 0 ready toggles at the limit."""
    await random_traffic(dut, "slow_memory", 300, {}, {"ready": 0.1, "r_gap": 0.8, "b_gap": 0.8},
                         {"ready": 0.8})


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_stall_and_release(dut):
    """Memory stalled: reads fill the tracker and writes fill the staging, class 0 ready
    falls at the limit, and everything drains on release."""
    entries = entries_of_run()
    bench = Bench(dut, "stall_and_release", entries)
    await bench.start()
    check = bench.check

    # Reads alone: the tracker fills up to one entry short of full
    bench.memory.stall = True
    for _ in range(entries + 8):
        bench.send(bench.new_request(False))
    await ClockCycles(dut.clk_i, 200)
    await FallingEdge(dut.clk_i)
    used = read_int(dut.entries_used_o)
    check.check(read_int(dut.class0_ready_o) == 0, "class 0 ready high with the tracker full")
    check.check(used == entries - READY_PACKETS + 1,
                "reads stalled with %d entries in use, expected %d" %
                (used, entries - READY_PACKETS + 1))
    dut._log.info("reads stalled: %d entries in use", used)
    bench.memory.stall = False
    await bench.drain(5000)

    # Five-beat writes alone: the staging fills up
    bench.memory.stall = True
    for _ in range(8):
        bench.send(bench.new_request(True, WR_PART_BEATS - 1))
    await ClockCycles(dut.clk_i, 200)
    await FallingEdge(dut.clk_i)
    check.check(read_int(dut.class0_ready_o) == 0, "class 0 ready high with the staging full")
    check.check(bench.rule.staged > STAGE_BEATS - READY_PACKETS * WR_PART_BEATS,
                "writes stalled with %d staged beats" % bench.rule.staged)
    dut._log.info("writes stalled: %d entries in use, %d staged beats",
                  read_int(dut.entries_used_o), bench.rule.staged)
    bench.memory.stall = False
    await bench.drain(5000)
    check.finish()


READIES = ("class0_ready_o", "m_axi_rready", "m_axi_bready")


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cpl_reset_mid_traffic(dut):
    """Reset in mid-traffic, then a packet presented at the first chance after reset."""
    bench = Bench(dut, "reset_mid_traffic", entries_of_run(),
                  memory={"ready": 0.6, "r_gap": 0.3, "b_gap": 0.3}, responses={"ready": 0.6})
    await bench.start()
    for _ in range(60):
        bench.send(bench.new_request(bench.rng.random() < 0.5))
    await ClockCycles(dut.clk_i, 150)
    bench.check.check(read_int(dut.entries_used_o) > 0, "no traffic in flight at the reset")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 5)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    # Every ready is low in the first cycle out of reset and high in the
    # second. The egress model offers a packet from the first cycle on.
    await Timer(1, unit="ns")
    first = [read_int(getattr(dut, name)) for name in READIES]
    bench.check.check(first == [0, 0, 0], "%s = %s in the first cycle out of reset"
                      % (READIES, first))
    bench.sent = 0
    bench.responses.count = 0
    for _ in range(40):
        bench.send(bench.new_request(bench.rng.random() < 0.5))
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    second = [read_int(getattr(dut, name)) for name in READIES]
    bench.check.check(second == [1, 1, 1], "%s = %s in the second cycle out of reset"
                      % (READIES, second))
    await bench.drain(5000)
    bench.check.finish()

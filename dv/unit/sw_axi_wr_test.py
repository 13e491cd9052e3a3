# =============================================================================
# sw_axi_wr_test.py : unit tests of the AXI5 NI write path
# =============================================================================

import collections

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from unit_common import CLOCK_NS, Mismatches, make_rng, run_params

PART_BEATS = 5
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP = 0, 1, 2
KIND_WR_REQ, KIND_RD_RSP, KIND_WR_RSP = 1, 2, 3
SEVERITY = {OKAY: 0, EXOKAY: 0, SLVERR: 1, DECERR: 2}
WATCHDOG_CYCLES = 200000


# -----------------------------------------------------------------------------
# Reference cutting, written from the datasheet's cutting rules
# -----------------------------------------------------------------------------
def beat_addresses(addr, length, size, burst):
    """Address of every beat of a burst, as the AXI rules give them."""
    count = length + 1
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == FIXED:
        return [addr] * count
    if burst == WRAP:
        container = count * step
        base = addr & ~(container - 1)
        return [base + ((addr - base + i * step) % container) for i in range(count)]
    return [addr] + [aligned + i * step for i in range(1, count)]


def reference_parts(addr, length, size, burst):
    """Parts (address, beats, burst, first beat index) of a modifiable write."""
    count = length + 1
    if count <= PART_BEATS:
        return [(addr, count, burst, 0)]
    beats = beat_addresses(addr, length, size, burst)
    parts = []
    start = 0
    while start < count:
        end = start
        while end < count and end - start < PART_BEATS:
            end += 1
            if burst == WRAP and end < count and beats[end] < beats[end - 1]:
                break
        part_burst = INCR if burst == WRAP else burst
        parts.append((beats[start], end - start, part_burst, start))
        start = end
    return parts


def worst(responses):
    result = OKAY
    for resp in responses:
        if SEVERITY[resp] > SEVERITY[result]:
            result = resp
    return result


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Transactions
# -----------------------------------------------------------------------------
class Write:
    counter = 0

    def __init__(self, env, awid, addr, length, size, burst, cache=0x2, trace=0, idunq=0):
        Write.counter += 1
        self.number = Write.counter
        self.awid = awid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.prot = env.rng.randrange(8)
        self.qos = env.rng.randrange(16)
        self.region = env.rng.randrange(16)
        self.trace = trace
        self.idunq = idunq
        self.node = (addr >> env.node_lsb) & 0xFF
        self.page = addr >> 12
        self.modifiable = bool(cache & 0x2)
        x, y, z = self.node & 7, (self.node >> 3) & 7, self.node >> 6
        if not (x < env.mx and y < env.my and z < env.mz):
            self.local = DECERR
        elif not self.modifiable and length + 1 > PART_BEATS:
            self.local = SLVERR
        else:
            self.local = None
        self.beats = []
        for _ in range(length + 1):
            data = env.rng.getrandbits(256)
            strb = env.rng.getrandbits(32)
            wtrace = env.rng.randrange(2)
            self.beats.append((data, strb, wtrace))
        self.parts = [] if self.local is not None else reference_parts(addr, length, size, burst)
        self.part_resps = []
        self.part_traces = []
        self.accepted = None
        self.parts_sent = 0
        self.responses_in = 0
        self.last_response_cycle = None
        self.response_cycles = {}
        self.done = False
        self.b_cycle = None

    def expected_b(self):
        if self.local is not None:
            return self.local, self.trace
        return worst(self.part_resps), int(any(self.part_traces))

    def settled(self):
        return self.local is not None or (
            self.parts_sent == len(self.parts) and self.responses_in == len(self.parts))


class Part:
    def __init__(self, write, index, tag, cycle):
        self.write = write
        self.index = index
        self.tag = tag
        self.cycle = cycle


# -----------------------------------------------------------------------------
# Environment, stepped once per falling edge
# -----------------------------------------------------------------------------
class WriteEnv:
    def __init__(self, dut, name, aw_gap=0.2, w_gap=0.2, b_stall=0.2, req_stall=0.2,
                 reorder=4, rsp_delay=(0, 30), resp_mix=(90, 5, 5), admission=False,
                 rsp_take=0.8):
        self.dut = dut
        self.log = dut._log
        self.rng = make_rng(name)
        params = run_params()
        self.mx = params.get("MX", 2)
        self.my = params.get("MY", 2)
        self.mz = params.get("MZ", 2)
        self.node_lsb = params.get("NODE_LSB", 40)
        self.records = params.get("WR_RECORDS", 16)
        self.tags = params.get("WR_TAGS", 32)
        self.aw_gap = aw_gap
        self.w_gap = w_gap
        self.b_stall = b_stall
        self.req_stall = req_stall
        self.reorder = reorder
        self.rsp_delay = rsp_delay
        self.resp_mix = resp_mix
        self.admission = admission
        self.rsp_take = rsp_take
        self.checks = Mismatches(self.log, name)
        self.cycle = 0
        self.aw_todo = collections.deque()
        self.w_todo = collections.deque()
        self.aw_cur = None
        self.w_cur = None
        self.accepted = []
        self.part_order = collections.deque()
        self.outstanding_tags = {}
        self.pending_rsp = []
        self.rsp_cur = []
        self.rsp_extra = collections.deque()
        self.packet = []
        self.b_by_id = collections.defaultdict(collections.deque)
        self.b_count = 0
        self.err_req = []
        self.err_rsp = []
        self.hazard_waits = 0
        self.fixed_waits = 0
        self.w_beats = 0
        self.first_w_cycle = None
        self.last_w_cycle = None
        self.space = 8
        self.credit_returns = collections.deque()
        self.in_packet = False
        self.wlast_cycles = []
        self.head_cycles = []
        self.rsp_head_cycles = []
        self.bvalid_cycles = []
        self.prev_bvalid = 0
        self.prev_req_valid = 0
        self.accepted_index = 0
        self.alloc_meets_done = 0

    # ---------------------------------------------------------------- inputs
    def idle_inputs(self):
        d = self.dut
        for name in ("s_axi_awvalid_i", "s_axi_wvalid_i", "s_axi_bready_i", "req_ready_i",
                     "rsp_valid_i", "s_axi_awid_i", "s_axi_awaddr_i", "s_axi_awlen_i",
                     "s_axi_awsize_i", "s_axi_awburst_i", "s_axi_awlock_i",
                     "s_axi_awcache_i", "s_axi_awprot_i", "s_axi_awqos_i",
                     "s_axi_awregion_i", "s_axi_awtrace_i", "s_axi_awidunq_i",
                     "s_axi_wdata_i", "s_axi_wstrb_i", "s_axi_wlast_i", "s_axi_wtrace_i",
                     "rsp_data_i", "rsp_last_i", "rsp_node_i"):
            getattr(d, name).value = 0

    def add(self, write):
        self.aw_todo.append(write)
        for index, beat in enumerate(write.beats):
            self.w_todo.append((write, index, beat))

    def busy(self):
        return (self.aw_todo or self.w_todo or self.aw_cur or self.w_cur or self.part_order
                or self.pending_rsp or self.rsp_cur or any(self.b_by_id.values()))

    # ------------------------------------------------------------------ step
    def step(self):
        """Reads the registered outputs and drives the inputs of the next edge."""
        d = self.dut
        self.cycle += 1
        self.step_aw(d)
        self.step_w(d)
        self.step_req(d)
        self.step_rsp(d)
        self.step_b(d)
        self.step_err(d)
        # Coverage only: an allocation in the cycle of a B handshake
        if int(d.u_dut.alloc_valid.value) and int(d.u_dut.done_valid.value):
            self.alloc_meets_done += 1

    def step_aw(self, d):
        if self.aw_cur is None:
            if self.aw_todo and self.rng.random() >= self.aw_gap:
                w = self.aw_todo.popleft()
                self.aw_cur = w
                d.s_axi_awvalid_i.value = 1
                d.s_axi_awid_i.value = w.awid
                d.s_axi_awaddr_i.value = w.addr
                d.s_axi_awlen_i.value = w.length
                d.s_axi_awsize_i.value = w.size
                d.s_axi_awburst_i.value = w.burst
                d.s_axi_awlock_i.value = self.rng.randrange(2)
                d.s_axi_awcache_i.value = w.cache
                d.s_axi_awprot_i.value = w.prot
                d.s_axi_awqos_i.value = w.qos
                d.s_axi_awregion_i.value = w.region
                d.s_axi_awtrace_i.value = w.trace
                d.s_axi_awidunq_i.value = w.idunq
            else:
                d.s_axi_awvalid_i.value = 0
        if self.aw_cur is not None and int(d.s_axi_awready_o.value):
            self.aw_cur.accepted = self.cycle
            self.accepted.append(self.aw_cur)
            self.b_by_id[self.aw_cur.awid].append(self.aw_cur)
            self.aw_cur = None

    def step_w(self, d):
        if self.w_cur is None and self.w_todo and self.rng.random() >= self.w_gap:
            self.w_cur = self.w_todo.popleft()
            write, index, (data, strb, wtrace) = self.w_cur
            d.s_axi_wvalid_i.value = 1
            d.s_axi_wdata_i.value = data
            d.s_axi_wstrb_i.value = strb
            d.s_axi_wtrace_i.value = wtrace
            d.s_axi_wlast_i.value = int(index == write.length)
        if self.w_cur is not None:
            if int(d.s_axi_wready_o.value):
                write, index, _ = self.w_cur
                self.w_beats += 1
                if self.first_w_cycle is None:
                    self.first_w_cycle = self.cycle
                self.last_w_cycle = self.cycle
                if index == write.length:
                    self.wlast_cycles.append(self.cycle)
                self.w_cur = None
        else:
            d.s_axi_wvalid_i.value = 0

    def step_req(self, d):
        valid = int(d.req_valid_o.value)
        if valid and not self.prev_req_valid and not self.in_packet:
            self.head_cycles.append(self.cycle)
        self.prev_req_valid = valid
        while self.credit_returns and self.credit_returns[0] <= self.cycle:
            self.credit_returns.popleft()
            self.space += 1
        if self.admission:
            length = int(d.req_len_o.value) if valid else 0
            ready = 1 if (self.in_packet or (valid and self.space >= length)) else 0
        else:
            ready = int(self.rng.random() >= self.req_stall)
        d.req_ready_i.value = ready
        if not (valid and ready):
            return
        beat = (int(d.req_data_o.value), int(d.req_last_o.value), int(d.req_node_o.value),
                int(d.req_class_o.value), int(d.req_len_o.value))
        if self.admission:
            self.space -= 1
            self.credit_returns.append(self.cycle + 5)
        self.packet.append(beat)
        self.in_packet = not beat[1]
        if beat[1]:
            self.check_packet(self.packet)
            self.packet = []

    def check_packet(self, packet):
        c = self.checks
        head, _, node, msg_class, length = packet[0]
        c.check(msg_class == 0, "request class %d" % msg_class)
        c.check(len(packet) == length, "packet of %d beats with length %d" % (len(packet), length))
        c.check(all(b[4] == length and b[2] == node for b in packet), "length or node moved")
        c.check(all(not b[1] for b in packet[:-1]), "last before the end")
        if not self.part_order:
            c.check(False, "request packet with no part expected")
            return
        write, index = self.part_order.popleft()
        addr, beats, burst, first = write.parts[index]
        tag = field(head, 2, 5)
        checks = [
            ("kind", field(head, 0, 2), KIND_WR_REQ),
            ("addr", field(head, 7, 48), addr),
            ("len", field(head, 55, 3), beats - 1),
            ("size", field(head, 58, 3), write.size),
            ("burst", field(head, 61, 2), burst),
            ("cache", field(head, 63, 4), write.cache),
            ("prot", field(head, 67, 3), write.prot),
            ("qos", field(head, 70, 4), write.qos),
            ("region", field(head, 74, 4), write.region),
            ("trace", field(head, 78, 1), write.trace),
            ("reserved", field(head, 244, 12), 0),
            ("node", node, write.node),
            ("length", length, beats + 1),
        ]
        for b in range(PART_BEATS):
            if b < beats:
                data, strb, wtrace = write.beats[first + b]
            else:
                data, strb, wtrace = None, 0, 0
            checks.append(("strb%d" % b, field(head, 84 + 32 * b, 32), strb))
            checks.append(("wtrace%d" % b, field(head, 79 + b, 1), wtrace))
            if b < beats and b + 1 < len(packet):
                checks.append(("data%d" % b, packet[b + 1][0], data))
        for name, got, want in checks:
            c.check(got == want, "write %d part %d %s %#x, expected %#x"
                    % (write.number, index, name, got, want))
        c.check(tag < self.tags and tag not in self.outstanding_tags,
                "tag %d reused while outstanding" % tag)
        head_cycle = self.cycle - len(packet) + 1
        self.check_wait_rules(write, index, head_cycle)
        write.parts_sent += 1
        part = Part(write, index, tag, self.cycle)
        self.outstanding_tags[tag] = part
        low, high = self.rsp_delay
        self.pending_rsp.append((self.cycle + self.rng.randint(low, high), part))

    def check_wait_rules(self, write, index, head_cycle):
        c = self.checks
        if index == 0:
            for older in self.accepted:
                if older is write:
                    break
                if older.local is not None or older.awid != write.awid:
                    continue
                if older.node != write.node:
                    continue
                if older.modifiable and write.modifiable and older.page != write.page:
                    continue
                settled_cycle = older.last_response_cycle
                ok = older.settled() and settled_cycle is not None and settled_cycle < head_cycle
                c.check(ok, "write %d left before the responses of same-ID write %d"
                        % (write.number, older.number))
                # The older write was still open when this one's AW was taken
                if ok and write.accepted is not None and write.accepted < settled_cycle:
                    self.hazard_waits += 1
        elif write.burst == FIXED:
            previous = write.response_cycles.get(index - 1)
            c.check(previous is not None and previous < head_cycle,
                    "FIXED write %d part %d left before the response of part %d"
                    % (write.number, index, index - 1))
            if previous is not None and previous > write.accepted:
                self.fixed_waits += 1

    # -------------------------------------------------------------- responses
    def step_rsp(self, d):
        if not self.rsp_cur:
            if self.rsp_extra:
                self.rsp_cur = list(self.rsp_extra.popleft())
            else:
                ready = [item for item in self.pending_rsp if item[0] <= self.cycle]
                # A take of 1.0 draws nothing, so that a sweep keeps exact timing
                if ready and (self.rsp_take >= 1.0 or self.rng.random() < self.rsp_take):
                    window = ready[:self.reorder]
                    item = self.rng.choice(window)
                    self.pending_rsp.remove(item)
                    self.rsp_cur = self.response_packet(item[1])
        if self.rsp_cur:
            data, last, node = self.rsp_cur.pop(0)
            d.rsp_valid_i.value = 1
            d.rsp_data_i.value = data
            d.rsp_last_i.value = last
            d.rsp_node_i.value = node
        else:
            d.rsp_valid_i.value = 0

    def response_packet(self, part):
        write = part.write
        okay, slverr, decerr = self.resp_mix
        resp = self.rng.choices([OKAY, SLVERR, DECERR, EXOKAY], [okay, slverr, decerr, 1])[0]
        trace = int(self.rng.random() < 0.3)
        write.part_resps.append(resp)
        write.part_traces.append(trace)
        write.responses_in += 1
        write.last_response_cycle = self.cycle
        write.response_cycles[part.index] = self.cycle
        del self.outstanding_tags[part.tag]
        self.rsp_head_cycles.append(self.cycle)
        head = KIND_WR_RSP | (part.tag << 2) | (resp << 10) | (trace << 24)
        # Unused response fields carry noise, as a read response would
        head |= self.rng.getrandbits(2) << 12
        return [(head, 0, write.node), (0, 1, write.node)]

    # ---------------------------------------------------------------------- B
    def step_b(self, d):
        valid = int(d.s_axi_bvalid_o.value)
        if valid and not self.prev_bvalid:
            self.bvalid_cycles.append(self.cycle)
        ready = int(self.rng.random() >= self.b_stall)
        d.s_axi_bready_i.value = ready
        self.prev_bvalid = valid and not ready
        if not (valid and ready):
            return
        c = self.checks
        bid = int(d.s_axi_bid_o.value)
        queue = self.b_by_id.get(bid)
        if not queue:
            c.check(False, "B for ID %#x with none outstanding" % bid)
            return
        write = queue.popleft()
        c.check(write.settled(), "B of write %d before all its responses" % write.number)
        resp, trace = write.expected_b()
        c.check(int(d.s_axi_bresp_o.value) == resp, "write %d BRESP %d, expected %d"
                % (write.number, int(d.s_axi_bresp_o.value), resp))
        c.check(int(d.s_axi_btrace_o.value) == trace, "write %d BTRACE %d, expected %d"
                % (write.number, int(d.s_axi_btrace_o.value), trace))
        c.check(int(d.s_axi_bidunq_o.value) == write.idunq, "write %d BIDUNQ" % write.number)
        write.done = True
        write.b_cycle = self.cycle
        self.b_count += 1

    def step_err(self, d):
        if int(d.err_req_valid_o.value):
            self.err_req.append((int(d.err_req_kind_o.value), int(d.err_req_write_o.value),
                                 int(d.err_req_id_o.value), int(d.err_req_addr_o.value)))
        if int(d.err_rsp_valid_o.value):
            self.err_rsp.append((int(d.err_rsp_kind_o.value), int(d.err_rsp_write_o.value),
                                 int(d.err_rsp_id_o.value), int(d.err_rsp_addr_o.value)))

    def on_accept_parts(self):
        """Parts leave in AW order, so the expected order follows acceptance."""
        while self.accepted_index < len(self.accepted):
            write = self.accepted[self.accepted_index]
            for index in range(len(write.parts)):
                self.part_order.append((write, index))
            self.accepted_index += 1

    async def run(self, limit=WATCHDOG_CYCLES):
        start = self.cycle
        while self.busy():
            await FallingEdge(self.dut.clk_i)
            self.step()
            self.on_accept_parts()
            assert self.cycle - start < limit, "watchdog: write path stuck after %d cycles" % limit
        for _ in range(8):
            await FallingEdge(self.dut.clk_i)
            self.step()

    def finish(self):
        c = self.checks
        c.check(not self.packet, "a request packet was left open")
        c.check(not self.outstanding_tags, "tags left outstanding")
        c.check(int(self.dut.records_used_o.value) == 0, "records left in use")
        c.check(int(self.dut.tags_used_o.value) == 0, "tags left in use")
        c.check(all(w.done for w in self.accepted), "a write never got its B")


async def start(dut, cycles=4):
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def node_addr(env, node, offset):
    x, y, z = node
    return ((z << 6 | y << 3 | x) << env.node_lsb) | offset


async def prepared(dut, name, **options):
    env = WriteEnv(dut, name, **options)
    env.idle_inputs()
    await start(dut)
    return env


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_cutting(dut):
    """INCR, WRAP and FIXED cutting with narrow sizes and responses out of order."""
    env = await prepared(dut, "cutting", reorder=6, rsp_delay=(0, 40))
    cases = [
        (0x000, 0, 5, INCR), (0x020, 4, 5, INCR), (0x040, 5, 5, INCR), (0x100, 15, 5, INCR),
        (0x003, 15, 2, INCR), (0x005, 6, 0, INCR), (0x011, 10, 3, INCR), (0x000, 255, 2, INCR),
        (0x400, 255, 3, INCR), (0x7E0, 63, 5, INCR),
        (0x008, 1, 3, WRAP), (0x01C, 3, 2, WRAP), (0x004, 3, 2, WRAP),
        (0x018, 7, 2, WRAP), (0x000, 7, 2, WRAP), (0x010, 7, 2, WRAP), (0x01C, 7, 2, WRAP),
        (0x1C0, 15, 5, WRAP), (0x034, 15, 2, WRAP), (0x00C, 15, 2, WRAP), (0x006, 15, 1, WRAP),
        (0x003, 15, 0, WRAP), (0x120, 7, 5, WRAP),
        (0x040, 0, 5, FIXED), (0x044, 4, 2, FIXED), (0x048, 5, 2, FIXED), (0x04C, 15, 2, FIXED),
        (0x080, 10, 5, FIXED),
    ]
    for number, (offset, length, size, burst) in enumerate(cases):
        node = (number % 2, (number // 2) % 2, (number // 4) % 2)
        addr = node_addr(env, node, 0x5000 + offset)
        env.add(Write(env, awid=number % 4, addr=addr, length=length, size=size, burst=burst,
                      cache=env.rng.choice([0x2, 0x3, 0xF]), trace=number % 2,
                      idunq=env.rng.randrange(2)))
    # Non-modifiable writes that fit one part are sent unchanged
    for length, burst in ((4, INCR), (3, WRAP), (2, FIXED)):
        env.add(Write(env, awid=7, addr=node_addr(env, (1, 1, 1), 0x9040), length=length,
                      size=5, burst=burst, cache=0x0))
    await env.run()
    env.finish()
    parts = sum(len(w.parts) for w in env.accepted)
    env.log.info("cutting: %d writes, %d parts, %d B", len(env.accepted), parts, env.b_count)
    env.checks.check(env.b_count == len(cases) + 3, "B count %d" % env.b_count)
    env.checks.check(env.fixed_waits > 0, "no FIXED part waited on its predecessor")
    env.checks.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_errors(dut):
    """DECERR and SLVERR answered locally, in order with the same ID."""
    env = await prepared(dut, "errors", rsp_delay=(10, 40))
    outside = node_addr(env, (env.mx % 8, 0, 0), 0x100) if env.mx < 8 else None
    assert outside is not None, "the errors test needs a mesh narrower than 8 in x"
    writes = [
        Write(env, awid=3, addr=node_addr(env, (1, 0, 0), 0x000), length=15, size=5, burst=INCR),
        Write(env, awid=3, addr=outside, length=3, size=5, burst=INCR, trace=1),
        Write(env, awid=3, addr=node_addr(env, (0, 1, 0), 0x040), length=5, size=5, burst=INCR,
              cache=0x0),
        Write(env, awid=3, addr=outside, length=5, size=5, burst=INCR, cache=0x1),
        Write(env, awid=3, addr=node_addr(env, (0, 1, 0), 0x080), length=4, size=5,
              burst=INCR, cache=0x0, trace=1),
        Write(env, awid=4, addr=outside + 0x1000, length=255, size=0, burst=INCR),
        Write(env, awid=3, addr=node_addr(env, (1, 1, 0), 0x000), length=0, size=5, burst=INCR),
    ]
    for write in writes:
        env.add(write)
    await env.run()
    env.finish()
    c = env.checks
    expected = [(1 if w.local == DECERR else 2, 1, w.awid, w.addr) for w in writes
                if w.local is not None]
    c.check(env.err_req == expected, "error reports %s, expected %s" % (env.err_req, expected))
    c.check([w.local for w in writes] == [None, DECERR, SLVERR, DECERR, None, DECERR, None],
            "local answers of the test list")
    c.check(not env.err_rsp, "unexpected UNMATCHED report")
    c.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_hazard(dut):
    """Same-ID writes to one node wait for the earlier write's responses."""
    env = await prepared(dut, "hazard", rsp_delay=(20, 60), aw_gap=0.0)
    node = (1, 1, 0)
    other = (0, 1, 1)
    plan = [
        (5, node, 0x0000, 0x2), (5, node, 0x0100, 0x2),  # same page
        (5, node, 0x1000, 0x2),  # other page, no wait
        (5, node, 0x2000, 0x0), (5, node, 0x3000, 0x2),  # non-modifiable
        (5, other, 0x0000, 0x2), (6, node, 0x0000, 0x2),  # other node, other ID
        (5, node, 0x0200, 0x2),
    ]
    for awid, where, offset, cache in plan:
        env.add(Write(env, awid=awid, addr=node_addr(env, where, 0x10000 + offset), length=3,
                      size=5, burst=INCR, cache=cache))
    await env.run()
    env.finish()
    # With two records an AW is taken only once a record is left for it, so
    # the third conflicting pair is never in flight together
    needed = 3 if env.records > 2 else 2
    env.log.info("hazard: %d waits seen", env.hazard_waits)
    env.checks.check(env.hazard_waits >= needed, "only %d hazard waits seen" % env.hazard_waits)
    env.checks.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_random(dut):
    """Random writes on few IDs, pools exhausted, every channel stalled."""
    env = await prepared(dut, "random", aw_gap=0.1, w_gap=0.15, b_stall=0.3, req_stall=0.3,
                         reorder=8, rsp_delay=(0, 80))
    rng = env.rng
    for _ in range(300):
        burst = rng.choice([INCR, INCR, WRAP, FIXED])
        size = rng.randrange(6)
        if burst == WRAP:
            length = rng.choice([1, 3, 7, 15])
        elif burst == FIXED:
            length = rng.randrange(16)
        else:
            length = rng.choice([0, 1, 4, 5, 9, 15, rng.randrange(64)])
        bytes_total = (length + 1) << size
        if burst == WRAP:
            offset = rng.randrange(0, 4096, 1 << size)
        elif burst == INCR:
            offset = rng.randrange(0, 4096 - bytes_total + 1)
        else:
            offset = rng.randrange(0, 4096 - (1 << size) + 1, 1 << size)
        node = (rng.randrange(env.mx + 1) % 8, rng.randrange(env.my), rng.randrange(env.mz))
        page = rng.randrange(3) << 12
        env.add(Write(env, awid=rng.randrange(3), addr=node_addr(env, node, page + offset),
                      length=length, size=size, burst=burst,
                      cache=rng.choice([0x0, 0x2, 0x2, 0x3, 0xF]), trace=rng.randrange(2),
                      idunq=rng.randrange(2)))
    await env.run()
    env.finish()
    env.log.info("random: %d writes, %d B, %d hazard waits, %d FIXED waits", len(env.accepted),
                 env.b_count, env.hazard_waits, env.fixed_waits)
    env.checks.check(env.b_count == 300, "B count %d" % env.b_count)
    env.checks.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_chain(dut):
    """Same-ID writes allocated around the cycle of the previous write's B."""
    env = await prepared(dut, "chain", aw_gap=0.0, w_gap=0.0, b_stall=0.0, req_stall=0.0,
                         rsp_delay=(6, 6), reorder=1, rsp_take=1.0)
    # The second write goes to another node, so no hazard holds it, and its AW
    # is swept over the cycles around the first write's B handshake
    firsts = []
    for delay in range(24):
        first = Write(env, awid=1, addr=node_addr(env, (1, 0, 0), 0x100), length=0, size=5,
                      burst=INCR)
        firsts.append(first)
        env.add(first)
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
            env.step()
            env.on_accept_parts()
        env.add(Write(env, awid=1, addr=node_addr(env, (0, 1, 0), 0x200), length=6, size=5,
                      burst=INCR))
        await env.run()
    env.finish()
    env.checks.check(env.b_count == 48, "B count %d" % env.b_count)
    env.log.info("chain: %d allocations in the cycle of a B handshake", env.alloc_meets_done)
    env.checks.check(env.alloc_meets_done > 0, "no allocation met a B handshake")
    # The first write's B keeps its distance from its AW wherever the second AW falls
    spans = sorted(set(w.b_cycle - w.accepted for w in firsts))
    env.checks.check(len(spans) == 1, "first B at %s cycles after its AW" % spans)
    env.checks.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_latency(dut):
    """Zero-load cycle counts of the datasheet."""
    env = await prepared(dut, "latency", aw_gap=0.0, w_gap=0.0, b_stall=0.0, req_stall=0.0,
                         rsp_delay=(10, 10))
    # AW well ahead of W
    write = Write(env, awid=1, addr=node_addr(env, (1, 0, 0), 0x40), length=0, size=5,
                  burst=INCR)
    env.aw_todo.append(write)
    for _ in range(10):
        await FallingEdge(dut.clk_i)
        env.step()
        env.on_accept_parts()
    env.w_todo.append((write, 0, write.beats[0]))
    await env.run()
    env.finish()
    c = env.checks
    head = env.head_cycles[0] - env.wlast_cycles[0]
    b = env.bvalid_cycles[0] - env.rsp_head_cycles[0]
    env.log.info("latency: WLAST to request head %d cycles, response head to BVALID %d cycles",
                 head, b)
    c.check(head == 3, "WLAST handshake to request head valid: %d cycles" % head)
    c.check(b == 3, "response head to BVALID: %d cycles" % b)
    c.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrperf_rate(dut):
    """16-beat writes through whole-packet admission on eight slots."""
    env = await prepared(dut, "rate", aw_gap=0.0, w_gap=0.0, b_stall=0.0, reorder=1,
                         rsp_delay=(12, 12), admission=True)
    for number in range(64):
        env.add(Write(env, awid=number % 4, addr=node_addr(env, (1, 1, 1), number * 0x200),
                      length=15, size=5, burst=INCR))
    await env.run()
    env.finish()
    span = env.last_w_cycle - env.first_w_cycle + 1
    rate = env.w_beats / span
    env.log.info("rate: %d W beats in %d cycles, %.3f beats per cycle", env.w_beats, span, rate)
    env.checks.check(rate >= 0.6, "W rate %.3f below 0.6" % rate)
    env.checks.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wr_reset(dut):
    """Reset in mid-traffic, then a write offered in the first cycle out of reset."""
    env = await prepared(dut, "reset_first", rsp_delay=(5, 30))
    for number in range(30):
        env.add(Write(env, awid=number % 3, addr=node_addr(env, (number % 2, 1, 0),
                                                          number * 0x100),
                      length=env.rng.randrange(20), size=4, burst=INCR))
    for _ in range(150):
        await FallingEdge(dut.clk_i)
        env.step()
        env.on_accept_parts()
    c = env.checks
    c.check(env.b_count > 0 and env.b_count < 30, "reset did not fall in mid-traffic")
    env.idle_inputs()
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        c.check(int(dut.s_axi_awready_o.value) == 0 and int(dut.s_axi_wready_o.value) == 0,
                "ready high in reset")
        c.check(int(dut.s_axi_bvalid_o.value) == 0 and int(dut.req_valid_o.value) == 0,
                "valid high in reset")
    c.finish()

    # A fresh environment after reset. AW and the first W beat are offered in
    # the first cycle out of reset, in which both readies are still low, and
    # are taken in the second.
    after = WriteEnv(dut, "reset_after", aw_gap=0.0, w_gap=0.0)
    after.idle_inputs()
    write = Write(after, awid=2, addr=node_addr(after, (1, 0, 1), 0x80), length=6, size=5,
                  burst=INCR)
    after.add(write)
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")
    after.step_aw(dut)
    after.step_w(dut)
    first_ready = (int(dut.s_axi_awready_o.value), int(dut.s_axi_wready_o.value))
    await after.run()
    after.finish()
    a = after.checks
    a.check(first_ready == (0, 0), "AWREADY, WREADY %s in the first cycle out of reset"
            % (first_ready,))
    # Cycle 0 of the environment is the first cycle out of reset
    a.check(write.accepted == 1, "AW taken in cycle %s, expected 1" % write.accepted)
    a.check(after.first_w_cycle == 1, "first W taken in cycle %s, expected 1"
            % after.first_w_cycle)
    a.check(int(dut.records_used_o.value) == 0, "records counted after reset")
    a.finish()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrdrop_unmatched(dut):
    """Responses with a free tag, a read kind, a length or no data beat are dropped."""
    params = run_params()
    if not params.get("UNMATCHED_TEST", 0):
        raise AssertionError("run with UNMATCHED_TEST=1, which turns off the drop assertion")
    env = await prepared(dut, "unmatched", rsp_delay=(30, 30), reorder=1, resp_mix=(100, 0, 0))
    write = Write(env, awid=9, addr=node_addr(env, (1, 1, 1), 0x0), length=9, size=5,
                  burst=INCR)
    env.add(write)
    while not env.outstanding_tags:
        await FallingEdge(dut.clk_i)
        env.step()
        env.on_accept_parts()
    live = next(iter(env.outstanding_tags))
    free = (live + 3) % env.tags
    bogus = [
        (KIND_WR_RSP | (free << 2), free),  # tag not outstanding
        (KIND_RD_RSP | (live << 2), live),  # read response kind
        (KIND_WR_RSP | (live << 2) | (2 << 7), live),  # length of a read
        (KIND_WR_RSP | (31 << 2), 31),  # tag beyond the pool
    ]
    for head, _ in bogus:
        env.rsp_extra.append([(head, 0, 0x2A), (0, 1, 0x2A)])
    # A DECERR of the live tag without its data beat must leave the tag
    # outstanding for the real response, which would otherwise be reported too
    runt = KIND_WR_RSP | (live << 2) | (DECERR << 10)
    env.rsp_extra.append([(runt, 1, 0x2A)])
    bogus.append((runt, live))
    await env.run()
    env.finish()
    c = env.checks
    expected = [(3, 1, tag, 0x2A) for _, tag in bogus]
    c.check(env.err_rsp == expected, "UNMATCHED reports %s, expected %s" % (env.err_rsp, expected))
    c.check(env.b_count == 1, "B count %d" % env.b_count)
    c.finish()

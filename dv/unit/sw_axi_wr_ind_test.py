# =============================================================================
# sw_axi_wr_ind_test.py : write path unit tests from the datasheet
# =============================================================================

import collections

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from unit_common import CLOCK_NS, Mismatches, make_rng, read_int, run_params

# -----------------------------------------------------------------------------
# Sizes and encodings
# -----------------------------------------------------------------------------
PARAMS = run_params()
MX = PARAMS.get("MX", 8)
MY = PARAMS.get("MY", 8)
MZ = PARAMS.get("MZ", 4)
NODE_LSB = PARAMS.get("NODE_LSB", 40)
RECORDS = PARAMS.get("WR_RECORDS", 16)
TAGS = PARAMS.get("WR_TAGS", 32)

PART_BEATS = 5
STAGING_PARTS = 3
DATA_W = 256
STRB_W = 32
ADDR_W = 48
PAGE_BYTES = 4096

KIND_RD_REQ, KIND_WR_REQ, KIND_RD_RSP, KIND_WR_RSP = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP = 0, 1, 2
CLASS_REQ, CLASS_RSP = 0, 1
ERR_DECODE, ERR_UNSUPPORTED, ERR_UNMATCHED = 1, 2, 3

WATCHDOG_CYCLES = 20000

# Ready and valid outputs that must be low in reset
RESET_LOW = ("s_axi_awready_o", "s_axi_wready_o", "s_axi_bvalid_o", "req_valid_o")

# Request header fields: name, lowest bit, width
REQ_FIELDS = (
    ("kind", 0, 2),
    ("tag", 2, 5),
    ("addr", 7, 48),
    ("len", 55, 3),
    ("size", 58, 3),
    ("burst", 61, 2),
    ("cache", 63, 4),
    ("prot", 67, 3),
    ("qos", 70, 4),
    ("region", 74, 4),
    ("trace", 78, 1),
    ("wtrace", 79, 5),
    ("strb", 84, 160),
    ("reserved", 244, 12),
)


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def coord(x, y, z):
    return (z << 6) | (y << 3) | x


def in_mesh(node):
    return (node & 7) < MX and (node >> 3 & 7) < MY and (node >> 6) < MZ


def worst(responses):
    if DECERR in responses:
        return DECERR
    if SLVERR in responses:
        return SLVERR
    return OKAY


# -----------------------------------------------------------------------------
# Writes and their parts
# -----------------------------------------------------------------------------
def beat_addresses(addr, count, size, burst):
    step = 1 << size
    if burst == FIXED:
        return [addr] * count
    if burst == WRAP:
        container = count * step
        base = addr & ~(container - 1)
        return [base + (addr - base + i * step) % container for i in range(count)]
    aligned = addr & ~(step - 1)
    return [addr] + [aligned + i * step for i in range(1, count)]


def active_lanes(address, size):
    step = 1 << size
    low = address % STRB_W
    high = (address & ~(step - 1)) % STRB_W + step
    return range(low, high)


class Part:
    def __init__(self, write, index, beats, addr, burst):
        self.write = write
        self.index = index
        self.beats = beats
        self.addr = addr
        self.burst = burst
        self.tag = None
        self.first_offer = None
        self.head = None
        self.tail = None
        self.resp = None
        self.trace = None
        self.rsp_head = None
        self.rsp_tail = None

    def header(self, tag):
        write = self.write
        word = (KIND_WR_REQ | tag << 2 | self.addr << 7 | (len(self.beats) - 1) << 55
                | write.size << 58 | self.burst << 61 | write.cache << 63 | write.prot << 67
                | write.qos << 70 | write.region << 74 | write.trace << 78)
        for slot, beat in enumerate(self.beats):
            word |= write.wtrace[beat] << (79 + slot)
            word |= write.strb[beat] << (84 + STRB_W * slot)
        return word

    def __repr__(self):
        return "%r part %d" % (self.write, self.index)


class Write:
    count = 0

    def __init__(self, wid, addr, length, size, burst, cache, prot=0, qos=0, region=0, trace=0,
                 idunq=0, lock=0):
        Write.count += 1
        self.number = Write.count
        self.wid = wid
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.region = region
        self.trace = trace
        self.idunq = idunq
        self.lock = lock
        self.data = []
        self.strb = []
        self.wtrace = []
        self.wlast = None
        self.w_mode = "lead"
        self.w_delay = 0
        self.aw_after = 0

        # Observed cycles
        self.aw_cycle = None
        self.w_cycles = []
        self.err_cycle = None
        self.bvalid_cycle = None
        self.b_cycle = None
        self.blockers = []

        # Expected outcome
        self.node = (addr >> NODE_LSB) & 0xFF
        self.beats = length + 1
        self.modifiable = bool(cache & 2)
        if not in_mesh(self.node):
            self.local = DECERR
        elif not self.modifiable and self.beats > PART_BEATS:
            self.local = SLVERR
        else:
            self.local = None
        self.parts = [] if self.local is not None else self.cut()

    @property
    def page(self):
        return self.addr >> 12

    def cut(self):
        count = self.beats
        addresses = beat_addresses(self.addr, count, self.size, self.burst)
        if count <= PART_BEATS:
            return [Part(self, 0, list(range(count)), self.addr, self.burst)]
        step = 1 << self.size
        groups = []
        current = []
        for beat in range(count):
            current.append(beat)
            top = False
            if self.burst == WRAP:
                container = count * step
                base = self.addr & ~(container - 1)
                top = addresses[beat] == base + container - step
            if len(current) == PART_BEATS or top or beat == count - 1:
                groups.append(current)
                current = []
        if self.burst == FIXED:
            return [Part(self, index, beats, self.addr, FIXED) for index, beats in enumerate(groups)]
        return [Part(self, index, beats, addresses[beats[0]], INCR)
                for index, beats in enumerate(groups)]

    def expected_b(self):
        if self.local is not None:
            return self.local, self.trace
        resp = worst([part.resp for part in self.parts])
        trace = 0
        for part in self.parts:
            trace |= part.trace
        return resp, trace

    def conflicts_with(self, later):
        """Hazard of the datasheet: same ID, same node, non-modifiable or same page."""
        if later.wid != self.wid or later.node != self.node:
            return False
        return not self.modifiable or not later.modifiable or later.page == self.page

    def __repr__(self):
        return "write %d (id %d addr 0x%x len %d size %d burst %d cache %x)" % (
            self.number, self.wid, self.addr, self.length, self.size, self.burst, self.cache)


def pick_node(rng, outside=False):
    if outside:
        choices = []
        for node in range(256):
            if not in_mesh(node):
                choices.append(node)
        return rng.choice(choices) if choices else None
    return coord(rng.randrange(MX), rng.randrange(MY), rng.randrange(MZ))


def address_of(node, page_bits, offset):
    addr = (page_bits << 12 | offset) & ~(0xFF << NODE_LSB)
    return (addr | node << NODE_LSB) & ((1 << ADDR_W) - 1)


def legal_bursts(beats):
    bursts = [INCR]
    if beats <= 16:
        bursts.append(FIXED)
    if beats in (2, 4, 8, 16):
        bursts.append(WRAP)
    return bursts


def make_write(rng, wid=None, length=None, size=None, burst=None, node=None, page_bits=None,
               modifiable=None, unaligned=None, offset=None, outside=False):
    if size is None:
        size = rng.randrange(6)
    step = 1 << size
    if length is None:
        if rng.random() < 0.6:
            length = rng.randrange(PART_BEATS)
        else:
            length = rng.randrange(min(40, PAGE_BYTES // step))
    beats = length + 1
    if burst is None:
        burst = rng.choice(legal_bursts(beats))
    if modifiable is None:
        modifiable = rng.random() < 0.85
    if unaligned is None:
        unaligned = rng.random() < 0.3
    if node is None:
        node = pick_node(rng, outside)
    if page_bits is None:
        page_bits = rng.getrandbits(36)
    if wid is None:
        wid = rng.randrange(256)

    # Start within one 4 KB page
    if offset is None:
        if burst == INCR:
            offset = rng.randrange((PAGE_BYTES - beats * step) // step + 1) * step
        else:
            offset = rng.randrange(PAGE_BYTES // step) * step
        if unaligned and burst != WRAP and step > 1:
            offset += rng.randrange(1, step)
    cache = rng.randrange(16)
    cache = (cache | 2) if modifiable else (cache & ~2)
    write = Write(wid, address_of(node, page_bits, offset), length, size, burst, cache,
                  prot=rng.randrange(8), qos=rng.randrange(16), region=rng.randrange(16),
                  trace=rng.randrange(2), idunq=rng.randrange(2), lock=rng.randrange(2))

    addresses = beat_addresses(write.addr, beats, size, burst)
    for beat in range(beats):
        lanes = 0
        for lane in active_lanes(addresses[beat], size):
            lanes |= 1 << lane
        if rng.random() < 0.4:
            lanes &= rng.getrandbits(STRB_W)
        write.strb.append(lanes)
        write.wtrace.append(rng.randrange(2))
        write.data.append(rng.getrandbits(DATA_W))
    return write


# -----------------------------------------------------------------------------
# Response packets from the fabric stand-in
# -----------------------------------------------------------------------------
class Response:
    def __init__(self, head, node, ready_at, part=None, report=None):
        self.head = head
        self.node = node
        self.ready_at = ready_at
        self.part = part
        self.report = report
        self.tail = 0


def response_head(tag, resp, trace, junk=0, length=0, kind=KIND_WR_RSP):
    word = kind | tag << 2 | length << 7 | resp << 10 | trace << 24
    # Beats 1 to 6 of the resp and trace fields carry nothing for a write
    word |= (junk & 0xFFF) << 12
    word |= ((junk >> 12) & 0x3F) << 25
    return word


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
DEFAULTS = {
    "aw_rate": 0.8,       # AW offered when one is due
    "w_rate": 0.8,        # W beat offered when one is due
    "bready": 0.8,
    "inject": 0.8,        # injection grants a packet that fits
    "space_max": 12,      # class 0 ingress space drawn up to this
    "rsp_latency": (0, 20),
    "rsp_gap": 0.1,       # cycles between head and tail of a response
    "rsp_error": 0.1,
    "rsp_junk": 0.3,
    "w_modes": ("lead", "with", "after"),
    "w_delay": (0, 6),
    "aw_gap": (0, 3),
    "bad_wlast": False,
}

ZERO_LOAD = {
    "aw_rate": 1.0,
    "w_rate": 1.0,
    "bready": 1.0,
    "inject": 1.0,
    "space_max": 0,
    "rsp_latency": (4, 4),
    "rsp_gap": 0.0,
    "rsp_error": 0.0,
    "aw_gap": (0, 0),
}


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.rng = make_rng(name)
        self.log = dut._log
        self.check = Mismatches(self.log, name)
        self.cfg = dict(DEFAULTS)
        self.cycle = 0
        self.stats = collections.Counter()
        self.cache = {}
        self.handles = {}
        self.hold = None
        self.writes = []
        self.in_reset = False
        self.first_cycles = []
        self.clear()

    # -------------------------------------------------------------------------
    # Model state
    # -------------------------------------------------------------------------
    def clear(self):
        # Manager side
        self.aw_queue = collections.deque()
        self.w_queue = collections.deque()
        self.aw_now = None
        self.w_now = None
        self.bready = 0
        self.b_seen = None
        self.b_queues = collections.defaultdict(collections.deque)
        self.b_seen = None
        self.accepted = []

        # Injection side
        self.expected_parts = collections.deque()
        self.offered = None
        self.packet = None
        self.packet_index = 0
        self.req_ready = 0
        self.tags = {}
        self.unanswered = collections.defaultdict(list)

        # Fabric stand-in
        self.responses = []
        self.rsp_now = None
        self.rsp_valid = 0

        # Reports and counts
        self.local_queue = collections.deque()
        self.report_queue = collections.deque()
        self.offered_total = 0
        self.matched_total = 0
        self.matched_at = collections.Counter()
        self.aw_total = 0
        self.b_total = 0
        self.b_prev = 0
        self.known_taken = 0
        self.records_prev = 0
        self.aw_before = 0
        self.b_before = 0
        self.b_before2 = 0

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def set(self, name, value):
        if self.cache.get(name) != value:
            self.handle(name).value = value
            self.cache[name] = value

    def get(self, name):
        return read_int(self.handle(name))

    def add(self, write):
        if self.cfg["w_modes"]:
            write.w_mode = self.rng.choice(self.cfg["w_modes"])
        write.w_delay = self.rng.randint(*self.cfg["w_delay"])
        write.aw_after = self.rng.randint(*self.cfg["aw_gap"])
        if self.cfg["bad_wlast"]:
            write.wlast = [self.rng.randrange(2) for _ in range(write.beats)]
        self.writes.append(write)
        self.aw_queue.append(write)
        for beat in range(write.beats):
            self.w_queue.append((write, beat))
        return write

    def outstanding(self):
        return sum(len(queue) for queue in self.b_queues.values())

    def idle(self):
        return (not self.aw_queue and not self.w_queue and self.aw_now is None
                and self.w_now is None and self.outstanding() == 0 and not self.responses
                and self.rsp_now is None and self.packet is None and not self.report_queue)

    # -------------------------------------------------------------------------
    # Clock and reset
    # -------------------------------------------------------------------------
    def quiet_inputs(self):
        for name in ("s_axi_awvalid_i", "s_axi_wvalid_i", "s_axi_bready_i", "req_ready_i",
                     "rsp_valid_i"):
            self.set(name, 0)
        for name in ("s_axi_awid_i", "s_axi_awaddr_i", "s_axi_awlen_i", "s_axi_awsize_i",
                     "s_axi_awburst_i", "s_axi_awlock_i", "s_axi_awcache_i", "s_axi_awprot_i",
                     "s_axi_awqos_i", "s_axi_awregion_i", "s_axi_awtrace_i", "s_axi_awidunq_i",
                     "s_axi_wdata_i", "s_axi_wstrb_i", "s_axi_wlast_i", "s_axi_wtrace_i",
                     "rsp_data_i", "rsp_last_i", "rsp_node_i", "rsp_class_i"):
            self.set(name, 0)

    async def start(self):
        self.quiet_inputs()
        self.set("rst_ni", 0)
        self.in_reset = True
        await Timer(1, unit="ns")
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
        await self.release()

    def check_reset_outputs(self):
        for name in RESET_LOW:
            self.check.check(self.get(name) == 0, "cycle %d: %s high in reset" % (self.cycle, name))

    async def release(self):
        """First cycle out of reset, rst_ni rising just after its rising edge."""
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await Timer(1, unit="ns")
        self.check_reset_outputs()
        self.quiet_inputs()
        self.set("rst_ni", 1)
        self.in_reset = False
        self.release_cycle = self.cycle

        # AWREADY and WREADY of this cycle are checked by test_wrind_reset
        self.drive()
        await Timer(CLOCK_NS - 2, unit="ns")
        self.first_cycles.append((self.cycle, self.get("s_axi_awready_o"),
                                  self.get("s_axi_wready_o")))
        self.sample()

    async def reset(self, cycles=3, offers=()):
        """Reset asserted in the middle of a cycle, with junk on every input.
        The offers are queued with W beside AW, so that both are driven from
        the first cycle out of reset."""
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await Timer(CLOCK_NS // 2, unit="ns")
        self.set("rst_ni", 0)
        self.in_reset = True
        self.stats["resets"] += 1
        self.stats["reset_records_in_use"] += self.outstanding()
        self.stats["reset_mid_packet"] += int(self.packet is not None)
        self.stats["reset_tags_in_use"] += len(self.tags)

        # Writes cut off by the reset get no B
        for write in self.writes:
            if write.b_cycle is None:
                write.b_cycle = -1
        self.writes = []
        self.clear()
        await Timer(CLOCK_NS // 2 - 1, unit="ns")
        self.check_reset_outputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            await Timer(1, unit="ns")
            junk = make_write(self.rng, length=0)
            self.set("s_axi_awvalid_i", 1)
            self.set("s_axi_awaddr_i", junk.addr)
            self.set("s_axi_wvalid_i", 1)
            self.set("s_axi_wdata_i", junk.data[0])
            self.set("s_axi_bready_i", 1)
            self.set("req_ready_i", 1)
            self.set("rsp_valid_i", 1)
            self.set("rsp_data_i", response_head(self.rng.randrange(32), 0, 0))
            self.set("rsp_class_i", CLASS_RSP)
            await Timer(CLOCK_NS - 2, unit="ns")
            self.check_reset_outputs()
        for write in offers:
            self.add(write)
            write.w_mode = "with"
            write.aw_after = 0
        await self.release()

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await Timer(1, unit="ns")
        self.drive()
        await Timer(CLOCK_NS - 2, unit="ns")
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, done, limit=WATCHDOG_CYCLES, what="drain"):
        for _ in range(limit):
            if done():
                return
            await self.step()
        self.check.check(False, "%s not reached within %d cycles" % (what, limit))
        raise AssertionError("watchdog: %s not reached within %d cycles" % (what, limit))

    async def drain(self, limit=WATCHDOG_CYCLES):
        await self.run_until(self.idle, limit)

    def chance(self, key):
        return self.rng.random() < self.cfg[key]

    # -------------------------------------------------------------------------
    # Inputs of one cycle
    # -------------------------------------------------------------------------
    def drive(self):
        self.drive_aw()
        self.drive_w()
        self.bready = int(self.chance("bready"))
        self.set("s_axi_bready_i", self.bready)
        self.drive_injection()
        self.drive_responses()

    def drive_aw(self):
        if self.aw_now is None and self.aw_queue:
            write = self.aw_queue[0]
            previous = self.accepted[-1].aw_cycle if self.accepted else -100
            if self.cycle >= previous + 1 + write.aw_after and self.chance("aw_rate"):
                self.aw_now = self.aw_queue.popleft()
                write = self.aw_now
                self.set("s_axi_awid_i", write.wid)
                self.set("s_axi_awaddr_i", write.addr)
                self.set("s_axi_awlen_i", write.length)
                self.set("s_axi_awsize_i", write.size)
                self.set("s_axi_awburst_i", write.burst)
                self.set("s_axi_awlock_i", write.lock)
                self.set("s_axi_awcache_i", write.cache)
                self.set("s_axi_awprot_i", write.prot)
                self.set("s_axi_awqos_i", write.qos)
                self.set("s_axi_awregion_i", write.region)
                self.set("s_axi_awtrace_i", write.trace)
                self.set("s_axi_awidunq_i", write.idunq)
        self.set("s_axi_awvalid_i", int(self.aw_now is not None))

    def w_allowed(self, write):
        if write.w_mode == "lead":
            return True
        if write.w_mode == "with":
            return write.aw_cycle is not None or self.aw_now is write
        return write.aw_cycle is not None and self.cycle >= write.aw_cycle + write.w_delay

    def drive_w(self):
        if self.w_now is None and self.w_queue:
            write, beat = self.w_queue[0]
            if self.w_allowed(write) and self.chance("w_rate"):
                self.w_now = self.w_queue.popleft()
                self.set("s_axi_wdata_i", write.data[beat])
                self.set("s_axi_wstrb_i", write.strb[beat])
                self.set("s_axi_wtrace_i", write.wtrace[beat])
                last = write.wlast[beat] if write.wlast else int(beat == write.beats - 1)
                self.set("s_axi_wlast_i", last)
        self.set("s_axi_wvalid_i", int(self.w_now is not None))

    def drive_injection(self):
        # Beats of a started packet follow without a gap
        if self.packet is not None:
            self.req_ready = 1
        elif self.get("req_valid_o"):
            space = 15 if self.cfg["space_max"] == 0 else self.rng.randint(0, self.cfg["space_max"])
            fits = space >= self.get("req_len_o")
            self.req_ready = int(fits and self.chance("inject"))
        else:
            self.req_ready = 0
        self.set("req_ready_i", self.req_ready)

    def drive_responses(self):
        if self.rsp_now is None:
            ready = [rsp for rsp in self.responses
                     if rsp.ready_at <= self.cycle and not (self.hold and rsp.part
                                                            and self.hold(rsp.part))]
            if ready:
                self.rsp_now = self.rng.choice(ready)
                self.responses.remove(self.rsp_now)
                self.rsp_now.tail = 0
                self.set("rsp_valid_i", 1)
                self.set("rsp_data_i", self.rsp_now.head)
                self.set("rsp_last_i", 0)
                self.set("rsp_node_i", self.rsp_now.node)
                self.set("rsp_class_i", CLASS_RSP)
                self.rsp_valid = 1
                return
        elif self.rsp_now.tail == 0 and self.rng.random() < self.cfg["rsp_gap"]:
            self.set("rsp_valid_i", 0)
            self.rsp_valid = 0
            return
        elif self.rsp_now is not None:
            self.rsp_now.tail = 1
            self.set("rsp_valid_i", 1)
            self.set("rsp_data_i", self.rng.getrandbits(DATA_W) if self.cfg["rsp_junk"] else 0)
            self.set("rsp_last_i", 1)
            self.rsp_valid = 1
            return
        self.set("rsp_valid_i", 0)
        self.rsp_valid = 0

    # -------------------------------------------------------------------------
    # Outputs of one cycle
    # -------------------------------------------------------------------------
    def sample(self):
        cycle = self.cycle
        self.sample_aw(cycle)
        self.sample_w(cycle)
        self.sample_b(cycle)
        self.sample_packet(cycle)
        self.sample_response(cycle)
        self.sample_reports(cycle)
        self.sample_counts(cycle)

    def sample_aw(self, cycle):
        if self.aw_now is None or not self.get("s_axi_awready_o"):
            return
        write = self.aw_now
        self.aw_now = None
        write.aw_cycle = cycle
        self.accepted.append(write)
        self.aw_total += 1
        self.b_queues[write.wid].append(write)
        self.stats["max_open"] = max(self.stats["max_open"], self.outstanding())
        if write.local is not None:
            self.local_queue.append(write)
            self.stats["local_%s" % ("decerr" if write.local == DECERR else "slverr")] += 1
        else:
            self.expected_parts.extend(write.parts)
            self.stats["parts"] += len(write.parts)
            write.blockers = [earlier for earlier in self.unanswered[write.wid]
                              if earlier.conflicts_with(write)]
            self.stats["hazard_pairs"] += len(write.blockers)
            self.unanswered[write.wid].append(write)
        self.stats["writes"] += 1
        self.stats["w_before_aw"] += int(len(write.w_cycles) > 0)

    def sample_w(self, cycle):
        if self.w_now is None or not self.get("s_axi_wready_o"):
            return
        write, beat = self.w_now
        self.w_now = None
        write.w_cycles.append(cycle)
        self.stats["w_beats"] += 1

    def sample_b(self, cycle):
        if not self.get("s_axi_bvalid_o"):
            self.check.check(self.b_seen is None, "cycle %d: BVALID fell before its handshake"
                             % cycle)
            self.b_seen = None
            return
        fields = (self.get("s_axi_bid_o"), self.get("s_axi_bresp_o"), self.get("s_axi_btrace_o"),
                  self.get("s_axi_bidunq_o"))
        if self.b_seen is not None:
            write, held = self.b_seen
            self.check.check(held == fields, "cycle %d: B fields changed while held, %s to %s" % (
                cycle, held, fields))
        else:
            queue = self.b_queues.get(fields[0])
            if not queue:
                self.check.check(False, "cycle %d: B with ID %d and no open write of that ID" % (
                    cycle, fields[0]))
                write = None
            else:
                write = queue[0]
                write.bvalid_cycle = cycle
                self.check_b(write, fields, cycle)
            self.b_seen = (write, fields)
        if self.bready:
            write = self.b_seen[0]
            self.b_seen = None
            self.b_total += 1
            if write is not None:
                self.b_queues[write.wid].popleft()
                write.b_cycle = cycle
                self.stats["b"] += 1

    def check_b(self, write, fields, cycle):
        bid, bresp, btrace, bidunq = fields
        if write.aw_cycle is None or len(write.w_cycles) < write.beats:
            self.check.check(False, "cycle %d: B for %r before all its W beats" % (cycle, write))
            return
        self.check.check(write.w_cycles[-1] < cycle,
                         "cycle %d: B for %r in the cycle of its last W beat" % (cycle, write))
        for part in write.parts:
            if part.rsp_head is None or part.rsp_head >= cycle:
                self.check.check(False, "cycle %d: B for %r before the response of part %d" % (
                    cycle, write, part.index))
                return
        resp, trace = write.expected_b()
        self.check.check((bresp, btrace, bidunq) == (resp, trace, write.idunq),
                         "cycle %d: B for %r is resp %d trace %d idunq %d, expected %d %d %d" % (
                             cycle, write, bresp, btrace, bidunq, resp, trace, write.idunq))
        if write.local is not None:
            self.check.check(write.err_cycle is not None and write.err_cycle < cycle,
                             "cycle %d: B for %r before its error report" % (cycle, write))
        self.stats["b_%d" % bresp] += 1
        if len(self.b_queues[write.wid]) > 1:
            self.stats["b_with_later_same_id"] += 1

    def sample_packet(self, cycle):
        valid = self.get("req_valid_o")
        if self.packet is not None:
            # Beats after the head follow without a gap
            if not valid:
                self.check.check(False, "cycle %d: gap in the packet of %r" % (cycle, self.packet))
                return
            self.check_data_beat(cycle)
            return
        if not valid:
            self.check.check(self.offered is None, "cycle %d: head withdrawn" % cycle)
            self.offered = None
            return
        beat = (self.get("req_data_o"), self.get("req_last_o"), self.get("req_node_o"),
                self.get("req_class_o"), self.get("req_len_o"))
        if self.offered is not None:
            self.check.check(self.offered[1] == beat, "cycle %d: head changed while waiting" % cycle)
        else:
            self.first_offer(beat, cycle)
        if self.req_ready and self.offered is not None:
            part = self.offered[0]
            self.offered = None
            if part is not None:
                self.take_head(part, beat, cycle)

    def first_offer(self, beat, cycle):
        if not self.expected_parts:
            self.check.check(False, "cycle %d: request packet with no part due, header 0x%x" % (
                cycle, beat[0]))
            self.offered = (None, beat)
            return
        part = self.expected_parts[0]
        write = part.write
        part.first_offer = cycle
        self.offered = (part, beat)
        self.offered_total += 1

        # Every beat of the part is staged before its head leaves
        for index in part.beats:
            staged = index < len(write.w_cycles) and write.w_cycles[index] < cycle
            if not staged:
                self.check.check(False, "cycle %d: %r offered before W beat %d was taken" % (
                    cycle, part, index))
                break

        # A later FIXED part only after the previous part's response
        if part.index > 0 and write.burst == FIXED:
            previous = write.parts[part.index - 1]
            self.check.check(previous.rsp_head is not None and previous.rsp_head < cycle,
                             "cycle %d: %r offered before the response of the part before" % (
                                 cycle, part))
            self.stats["fixed_later_parts"] += 1

        # Hazard wait on conflicting same-ID writes open at its AW, up to the
        # last beat of their last response
        if part.index == 0:
            for earlier in write.blockers:
                done = all(p.rsp_tail is not None and p.rsp_tail < cycle for p in earlier.parts)
                self.check.check(done, "cycle %d: %r left before %r was answered" % (
                    cycle, write, earlier))
            self.known_taken += 1

        # Tag free and within the pool
        tag = field(beat[0], 2, 5)
        part.tag = tag
        self.check.check(tag < TAGS, "cycle %d: tag %d beyond the pool of %d" % (cycle, tag, TAGS))
        self.check.check(tag not in self.tags, "cycle %d: tag %d of %r still held by %r" % (
            cycle, tag, part, self.tags.get(tag)))
        self.tags[tag] = part
        self.stats["max_tags"] = max(self.stats["max_tags"], len(self.tags))

    def take_head(self, part, beat, cycle):
        self.expected_parts.popleft()
        part.head = cycle
        data, last, node, msg_class, length = beat
        expected = part.header(part.tag)
        if data != expected:
            names = [name for name, low, width in REQ_FIELDS
                     if field(data, low, width) != field(expected, low, width)]
            for name, low, width in REQ_FIELDS:
                if name in names:
                    self.check.check(False, "cycle %d: %r header %s is 0x%x, expected 0x%x" % (
                        cycle, part, name, field(data, low, width), field(expected, low, width)))
        else:
            self.check.check(True, "header")
        self.check.check((last, node, msg_class, length) ==
                         (0, part.write.node, CLASS_REQ, len(part.beats) + 1),
                         "cycle %d: %r head last %d node 0x%x class %d length %d" % (
                             cycle, part, last, node, msg_class, length))
        self.packet = part
        self.packet_index = 0
        self.stats["packets"] += 1

    def check_data_beat(self, cycle):
        part = self.packet
        index = self.packet_index
        beat = part.beats[index]
        data = self.get("req_data_o")
        last = self.get("req_last_o")
        node = self.get("req_node_o")
        msg_class = self.get("req_class_o")
        length = self.get("req_len_o")
        final = index == len(part.beats) - 1
        self.check.check(data == part.write.data[beat],
                         "cycle %d: %r data beat %d differs" % (cycle, part, index))
        self.check.check((last, node, msg_class, length) ==
                         (int(final), part.write.node, CLASS_REQ, len(part.beats) + 1),
                         "cycle %d: %r beat %d last %d node 0x%x class %d length %d" % (
                             cycle, part, index, last, node, msg_class, length))
        self.packet_index += 1
        if final:
            part.tail = cycle
            self.packet = None
            self.schedule_response(part, cycle)

    def schedule_response(self, part, cycle):
        low, high = self.cfg["rsp_latency"]
        ready_at = cycle + 1 + self.rng.randint(low, high)
        roll = self.rng.random()
        if roll < self.cfg["rsp_error"]:
            resp = self.rng.choice((SLVERR, DECERR, EXOKAY))
        else:
            resp = OKAY
        part.resp = resp
        part.trace = self.rng.randrange(2)
        junk = self.rng.getrandbits(18) if self.rng.random() < self.cfg["rsp_junk"] else 0
        head = response_head(part.tag, resp, part.trace, junk)
        self.responses.append(Response(head, part.write.node, ready_at, part=part))

    def sample_response(self, cycle):
        rsp = self.rsp_now
        if rsp is None or not self.rsp_valid:
            return
        if rsp.tail == 0:
            if rsp.part is not None:
                part = rsp.part
                part.rsp_head = cycle
                self.tags.pop(part.tag, None)
                self.matched_at[cycle + 2] += 1
            if rsp.report is not None:
                self.report_queue.append((rsp.report, cycle))
            return
        if rsp.part is not None:
            part = rsp.part
            part.rsp_tail = cycle
            write = part.write
            if all(p.rsp_tail is not None for p in write.parts):
                self.unanswered[write.wid].remove(write)
        self.rsp_now = None

    def sample_reports(self, cycle):
        if self.get("err_req_valid_o"):
            fields = (self.get("err_req_kind_o"), self.get("err_req_write_o"),
                      self.get("err_req_id_o"), self.get("err_req_addr_o"))
            if not self.local_queue:
                self.check.check(False, "cycle %d: request error report %s with no local write" % (
                    cycle, fields))
            else:
                write = self.local_queue.popleft()
                write.err_cycle = cycle
                kind = ERR_DECODE if write.local == DECERR else ERR_UNSUPPORTED
                self.check.check(fields == (kind, 1, write.wid, write.addr),
                                 "cycle %d: report %s for %r, expected kind %d" % (
                                     cycle, fields, write, kind))
                self.known_taken += 1
                self.stats["err_req"] += 1
        if self.get("err_rsp_valid_o"):
            fields = (self.get("err_rsp_kind_o"), self.get("err_rsp_write_o"),
                      self.get("err_rsp_id_o"), self.get("err_rsp_addr_o") & 0xFF)
            if not self.report_queue:
                self.check.check(False, "cycle %d: response error report %s not expected" % (
                    cycle, fields))
            else:
                (tag, node), head = self.report_queue.popleft()
                self.check.check(fields == (ERR_UNMATCHED, 1, tag, node),
                                 "cycle %d: unmatched report %s, expected tag %d node 0x%x" % (
                                     cycle, fields, tag, node))
                self.check.check(cycle == head + 2,
                                 "cycle %d: unmatched report of the head of cycle %d" % (
                                     cycle, head))
                self.stats["err_rsp"] += 1

    def sample_counts(self, cycle):
        self.matched_total += self.matched_at.pop(cycle, 0)
        tags = self.get("tags_used_o")
        expected = self.offered_total - self.matched_total
        self.check.check(tags == expected, "cycle %d: tags_used_o %d, expected %d" % (
            cycle, tags, expected))

        # Records: taken between the AW handshake and the first head or report,
        # released by the B handshake, each counted from the next cycle
        records = self.get("records_used_o")
        low = self.known_taken - self.b_before
        high = min(self.aw_before - self.b_before, RECORDS)
        self.check.check(low <= records <= high, "cycle %d: records_used_o %d outside %d to %d" % (
            cycle, records, low, high))
        delta = records - self.records_prev + self.b_before - self.b_before2
        if self.get("err_req_valid_o"):
            self.check.check(delta == 1, "cycle %d: error report without a record taken" % cycle)
        self.check.check(delta in (0, 1), "cycle %d: records_used_o moved by %d" % (cycle, delta))
        self.records_prev = records
        self.aw_before = self.aw_total
        self.b_before2 = self.b_before
        self.b_before = self.b_total
        self.stats["max_records"] = max(self.stats["max_records"], records)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
async def start(dut, name, **settings):
    Write.count = 0
    bench = Bench(dut, name)
    bench.cfg.update(settings)
    await bench.start()
    return bench


def finish(bench, needs=()):
    bench.log.info("cycles %d, %s", bench.cycle, dict(sorted(bench.stats.items())))
    for key in needs:
        bench.check.check(bench.stats[key] > 0, "nothing counted for %s" % key)
    bench.check.finish()


def other_page(rng, page_bits):
    while True:
        bits = rng.getrandbits(36)
        if bits != page_bits:
            return bits


def two_nodes(rng):
    first = pick_node(rng)
    while True:
        second = pick_node(rng)
        if second != first or MX * MY * MZ == 1:
            return first, second


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_wrind_zero_load(dut):
    """Zero-load cycle counts of the write request and write return legs."""
    bench = await start(dut, "test_wrind_zero_load", **ZERO_LOAD)
    cases = (
        ("AW 1 cycle before W, one beat", 0, "after", 1, 3),
        ("AW 2 cycles before W, one beat", 0, "after", 2, 3),
        ("AW 6 cycles before W, one beat", 0, "after", 6, 3),
        ("AW 2 cycles before W, five beats", 4, "after", 2, 3),
        ("AW with the first W, one beat", 0, "with", 0, 4),
    )
    await zero_load_cases(bench, cases)
    finish(bench)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_wrind_zero_load_w_with_aw(dut):
    """Zero load, W beats of a longer part starting in the cycle of their AW."""
    bench = await start(dut, "test_wrind_zero_load_w_with_aw", **ZERO_LOAD)
    cases = (
        ("AW with the first W, five beats", 4, "with", 0, 4),
        ("AW with the first W, two parts", 9, "with", 0, 4),
    )
    await zero_load_cases(bench, cases)
    finish(bench)


async def zero_load_cases(bench, cases):
    table = []
    for label, length, mode, delay, want in cases:
        write = make_write(bench.rng, length=length, size=5, burst=INCR, modifiable=True,
                           unaligned=False)
        bench.add(write)
        write.w_mode = mode
        write.w_delay = delay
        write.aw_after = 0
        await bench.drain(limit=300)
        await bench.run(4)

        if mode == "with":
            bench.check.check(write.w_cycles[0] == write.aw_cycle,
                              "%s: first W beat in cycle %d, AW in %d" % (
                                  label, write.w_cycles[0], write.aw_cycle))
        else:
            bench.check.check(write.w_cycles[0] == write.aw_cycle + delay,
                              "%s: W not at its planned cycle" % label)
        bench.check.check(all(b - a == 1 for a, b in zip(write.w_cycles, write.w_cycles[1:])),
                          "%s: W beats with a gap, AW %d, W %s, head %s" % (
                              label, write.aw_cycle, write.w_cycles, write.parts[0].head))
        if want is not None:
            seen = write.parts[0].head - write.w_cycles[write.parts[0].beats[-1]]
            table.append("%-36s WLAST to head %d (datasheet %d)" % (label, seen, want))
            bench.check.check(seen == want, "%s: head %d cycles after WLAST, datasheet %d" % (
                label, seen, want))
        seen = write.bvalid_cycle - max(part.rsp_head for part in write.parts)
        table.append("%-36s response head to BVALID %d (datasheet 3)" % (label, seen))
        bench.check.check(seen == 3, "%s: BVALID %d cycles after the last response head" % (
            label, seen))
    for line in table:
        bench.log.info(line)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_bursts(dut):
    """Every burst type, size and length up to several parts, aligned and unaligned."""
    bench = await start(dut, "test_wrind_bursts")
    rng = bench.rng
    for length in range(13):
        for size in range(6):
            bench.add(make_write(rng, length=length, size=size, burst=INCR, modifiable=True,
                                 unaligned=size > 0 and rng.random() < 0.5))
    for beats in (2, 4, 8, 16):
        for size in range(6):
            container = beats << size
            start_beat = rng.randrange(beats)
            offset = rng.randrange(PAGE_BYTES // container) * container + (start_beat << size)
            bench.add(make_write(rng, length=beats - 1, size=size, burst=WRAP, modifiable=True,
                                 offset=offset))
    for beats in (8, 16):
        for start_beat in range(beats):
            size = rng.randrange(6)
            container = beats << size
            offset = rng.randrange(PAGE_BYTES // container) * container + (start_beat << size)
            bench.add(make_write(rng, length=beats - 1, size=size, burst=WRAP, modifiable=True,
                                 offset=offset))
    for length in range(16):
        bench.add(make_write(rng, length=length, burst=FIXED, modifiable=True))
    for length in range(PART_BEATS):
        for burst in legal_bursts(length + 1):
            bench.add(make_write(rng, length=length, burst=burst, modifiable=False))
    bench.log.info("%d writes", len(bench.aw_queue))
    await bench.drain()
    finish(bench, needs=("packets", "fixed_later_parts", "b_0"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_long(dut):
    """4 KB and 256-beat writes, with more parts than tags, and a 256-beat SLVERR."""
    bench = await start(dut, "test_wrind_long", rsp_latency=(0, 12))
    rng = bench.rng
    node = pick_node(rng)
    bench.add(make_write(rng, wid=9, length=127, size=5, burst=INCR, node=node,
                         modifiable=True, offset=0))
    bench.add(make_write(rng, wid=9, length=255, size=4, burst=INCR, node=node,
                         modifiable=True, offset=0))
    bench.add(make_write(rng, wid=9, length=255, size=0, burst=INCR, modifiable=False,
                         offset=rng.randrange(PAGE_BYTES - 256)))
    bench.add(make_write(rng, wid=9, length=255, size=2, burst=INCR, modifiable=True,
                         offset=rng.randrange(PAGE_BYTES // 4 - 256) * 4 + 3))
    bench.add(make_write(rng, wid=4, length=200, size=3, burst=INCR, modifiable=True,
                         offset=rng.randrange(PAGE_BYTES // 8 - 201) * 8 + 5))
    await bench.drain()
    bench.check.check(bench.stats["parts"] > TAGS, "no write had more parts than tags")
    finish(bench, needs=("local_slverr",))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_fixed(dut):
    """FIXED writes send one part at a time, each after the previous response."""
    bench = await start(dut, "test_wrind_fixed", rsp_latency=(0, 30))
    rng = bench.rng
    for length in range(5, 16):
        bench.add(make_write(rng, wid=rng.randrange(3), length=length, burst=FIXED,
                             modifiable=True))
        if rng.random() < 0.5:
            bench.add(make_write(rng, wid=rng.randrange(3)))
    await bench.drain()
    finish(bench, needs=("fixed_later_parts",))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_w_before_aw(dut):
    """W offered well before its AW, with AW and W alternating in the lead."""
    bench = await start(dut, "test_wrind_w_before_aw", w_rate=1.0, w_modes=("lead",),
                        aw_gap=(10, 30))
    for _ in range(12):
        bench.add(make_write(bench.rng, length=bench.rng.randrange(12)))
    await bench.drain()
    bench.cfg.update(w_modes=("lead", "with", "after"), aw_gap=(0, 12), w_rate=0.7)
    for _ in range(30):
        bench.add(make_write(bench.rng))
    await bench.drain()
    finish(bench, needs=("w_before_aw",))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_staging(dut):
    """Injection stalled: W fills the three staging slots, then everything drains."""
    bench = await start(dut, "test_wrind_staging", inject=0.0, w_rate=1.0, aw_rate=1.0,
                        w_modes=("lead",))
    rng = bench.rng
    write = bench.add(make_write(rng, length=24, size=5, burst=INCR, modifiable=True,
                                 unaligned=False))
    await bench.run(80)
    taken = len(write.w_cycles)
    bench.log.info("W beats taken with injection stalled: %d of %d", taken, write.beats)
    bench.check.check(taken >= STAGING_PARTS * PART_BEATS,
                      "only %d W beats taken with three slots free" % taken)
    bench.check.check(taken < write.beats, "all %d W beats taken with injection stalled" % taken)
    bench.check.check(write.parts[0].head is None, "packet sent with injection stalled")
    bench.cfg.update(inject=0.8)
    await bench.drain()

    # Short last parts of 16-beat writes, with injection slow
    bench.cfg.update(inject=0.3, w_rate=1.0)
    for _ in range(6):
        bench.add(make_write(rng, length=15, size=5, burst=INCR, modifiable=True))
    await bench.drain()
    finish(bench)


async def hazard_case(bench, label, first, second, waits, hold_b=False):
    bench.add(first)
    bench.add(second)
    for write in (first, second):
        write.w_mode = "lead"
        write.aw_after = 0
    if waits:
        # Hold the first write's responses well past the point where the
        # second could leave, so that a missing wait shows
        bench.hold = lambda part: part.write is first and not (
            len(second.w_cycles) == second.beats
            and bench.cycle > second.w_cycles[-1] + 20)
    else:
        # Only the last part is held, so that a small tag pool still has a tag
        bench.hold = lambda part: part is first.parts[-1] and second.parts[0].first_offer is None
    if hold_b:
        bench.cfg["bready"] = 0.0
    await bench.run_until(lambda: second.parts[0].first_offer is not None, limit=400,
                          what="%s: second write sent" % label)
    if hold_b:
        bench.check.check(first.b_cycle is None, "%s: B of the first write was taken" % label)
        bench.cfg["bready"] = DEFAULTS["bready"]
    if waits:
        tails = [part.rsp_tail for part in first.parts]
        if None in tails:
            bench.check.check(False, "%s: second write left before the first's last response "
                              "beat" % label)
        else:
            bench.check.check(second.w_cycles[-1] < max(tails),
                              "%s: second write was not ready before the first was answered"
                              % label)
        bench.stats["hazard_waits"] += 1
    else:
        bench.check.check(first.parts[-1].rsp_head is None,
                          "%s: second write left only after the first was answered" % label)
        bench.stats["hazard_free"] += 1
    bench.hold = None
    await bench.drain()


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_hazard(dut):
    """Same-ID hazards by node, page and modifiable bit, and the ones that do not wait."""
    bench = await start(dut, "test_wrind_hazard")
    rng = bench.rng
    node, far = two_nodes(rng)
    for length in (0, 7):
        page = rng.getrandbits(36)
        cases = (
            ("same page", dict(node=node, page_bits=page), dict(node=node, page_bits=page),
             True),
            ("other page", dict(node=node, page_bits=page),
             dict(node=node, page_bits=other_page(rng, page)), False),
            ("first non-modifiable", dict(node=node, page_bits=page, modifiable=False),
             dict(node=node, page_bits=other_page(rng, page)), True),
            ("second non-modifiable", dict(node=node, page_bits=page),
             dict(node=node, page_bits=other_page(rng, page), modifiable=False), True),
            ("other node, non-modifiable", dict(node=node, page_bits=page, modifiable=False),
             dict(node=far, page_bits=page, modifiable=False), node == far),
        )
        for label, first_args, second_args, waits in cases:
            first_args.setdefault("modifiable", True)
            second_args.setdefault("modifiable", True)
            first = make_write(rng, wid=5, length=length if first_args["modifiable"] else 0,
                               burst=INCR, size=2, **first_args)
            second = make_write(rng, wid=5, length=0, burst=INCR, size=2, **second_args)
            await hazard_case(bench, "%s, %d beats" % (label, length + 1), first, second, waits)

        # Another ID on the same page
        first = make_write(rng, wid=5, length=length, burst=INCR, size=2, node=node,
                           page_bits=page, modifiable=True)
        second = make_write(rng, wid=6, length=0, burst=INCR, size=2, node=node, page_bits=page,
                            modifiable=True)
        await hazard_case(bench, "other ID", first, second, False)

        # The wait ends on the response, with the B still held
        first = make_write(rng, wid=5, length=length, burst=INCR, size=2, node=node,
                           page_bits=page, modifiable=True)
        second = make_write(rng, wid=5, length=0, burst=INCR, size=2, node=node, page_bits=page,
                            modifiable=True)
        await hazard_case(bench, "B held", first, second, True, hold_b=True)

    # Parts of one INCR or WRAP write leave without waiting on each other
    for burst, length in ((INCR, 9), (INCR, 23), (WRAP, 15), (WRAP, 7)):
        write = make_write(rng, wid=5, length=length, burst=burst, size=3, node=node,
                           modifiable=True)
        bench.add(write)
        later = write.parts[1]
        bench.hold = lambda part, write=write, later=later: (part is write.parts[0]
                                                             and later.first_offer is None)
        await bench.run_until(lambda: later.first_offer is not None, limit=400,
                              what="second part sent before the first part's response")
        bench.hold = None
        await bench.drain()
        bench.stats["parts_free"] += 1
    finish(bench, needs=("hazard_waits", "hazard_free", "hazard_pairs", "parts_free"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_hazard_late_tail(dut):
    """Same-ID hazards whose response tail beat trails its head by several cycles."""
    bench = await start(dut, "test_wrind_hazard_late_tail", rsp_gap=0.9)
    rng = bench.rng
    node = pick_node(rng)
    for index in range(6):
        page = rng.getrandbits(36)
        modifiable = bool(index % 2)
        first = make_write(rng, wid=4, length=0, size=2, node=node, page_bits=page,
                           modifiable=modifiable)
        second = make_write(rng, wid=4, length=0, size=2, node=node,
                            page_bits=page if modifiable else other_page(rng, page),
                            modifiable=True)
        await hazard_case(bench, "late tail %d" % index, first, second, True)
    finish(bench, needs=("hazard_waits",))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_hazard_back_to_back(dut):
    """Conflicting same-ID writes on consecutive cycles, the first answered late."""
    bench = await start(dut, "test_wrind_hazard_back_to_back", w_rate=1.0, aw_rate=1.0)
    rng = bench.rng
    node = pick_node(rng)
    for gap in range(5):
        for modifiable in (True, False):
            page = rng.getrandbits(36)
            first = make_write(rng, wid=2, length=0, size=3, node=node, page_bits=page,
                               modifiable=modifiable)
            second = make_write(rng, wid=2, length=rng.randrange(3), size=3, node=node,
                                page_bits=page if modifiable else other_page(rng, page))
            bench.add(first)
            bench.add(second)
            first.w_mode = second.w_mode = "lead"
            first.aw_after = 0
            second.aw_after = gap
            bench.hold = lambda part, first=first: (part.write is first
                                                    and bench.cycle < part.tail + 25)
            await bench.drain()
            bench.hold = None
    finish(bench, needs=("hazard_pairs",))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_chain(dut):
    """A same-ID write taken around the B handshake of the one before."""
    bench = await start(dut, "test_wrind_chain", w_rate=1.0, aw_rate=1.0, rsp_latency=(0, 2))
    rng = bench.rng
    node, far = two_nodes(rng)
    for offset in range(-4, 6):
        first = make_write(rng, wid=7, length=0, node=node, modifiable=True)
        bench.cfg["bready"] = 0.0
        bench.add(first)
        first.aw_after = 0
        await bench.run_until(lambda: first.bvalid_cycle is not None, limit=200,
                              what="first B valid")
        await bench.run(3)
        second = make_write(rng, wid=7, length=0, node=far, modifiable=True)
        if offset < 0:
            bench.cfg["bready"] = 1.0
            await bench.run(-offset)
            bench.add(second)
        else:
            bench.add(second)
            await bench.run(offset)
            bench.cfg["bready"] = 1.0
        second.aw_after = 0
        await bench.drain()
        bench.check.check(first.b_cycle < second.b_cycle, "offset %d: B out of order" % offset)
    finish(bench)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_same_id_nodes(dut):
    """One ID streaming to several nodes, answered far out of order."""
    bench = await start(dut, "test_wrind_same_id_nodes", rsp_latency=(0, 60), rsp_error=0.3)
    rng = bench.rng
    nodes = [pick_node(rng) for _ in range(4)]
    most_open = 0
    for _ in range(30):
        bench.add(make_write(rng, wid=3, node=rng.choice(nodes), modifiable=True,
                             length=rng.randrange(12)))
    while not bench.idle():
        await bench.step()
        sent = [w for w in bench.unanswered[3] if w.parts[0].head is not None]
        most_open = max(most_open, len(sent))
        if bench.cycle > 40000:
            raise AssertionError("watchdog: same-ID stream did not drain")
    bench.log.info("most same-ID writes in flight at once: %d", most_open)
    bench.check.check(most_open > 1 or RECORDS < 2, "same-ID writes never in flight together")
    finish(bench, needs=("b_2", "b_3"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_errors(dut):
    """DECERR and SLVERR answered locally, in order with sent writes of their ID."""
    bench = await start(dut, "test_wrind_errors")
    rng = bench.rng
    outside = pick_node(rng, outside=True)
    bench.check.check(outside is not None, "mesh of the run leaves no node outside it")
    for index in range(40):
        kind = rng.randrange(5)
        wid = rng.randrange(2)
        if kind == 0 and outside is not None:
            write = make_write(rng, wid=wid, outside=True)
        elif kind == 1:
            write = make_write(rng, wid=wid, modifiable=False,
                               length=rng.choice((5, 6, 15, 63, rng.randrange(5, 256))), size=0)
        elif kind == 2 and outside is not None:
            write = make_write(rng, wid=wid, modifiable=False, outside=True,
                               length=rng.randrange(5, 40), size=0)
        else:
            write = make_write(rng, wid=wid)
        bench.add(write)
    bench.add(make_write(rng, wid=0, modifiable=False, length=255, size=3, burst=INCR, offset=0))
    await bench.drain()
    finish(bench, needs=("local_decerr", "local_slverr", "err_req"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_record_limit(dut):
    """AW is not accepted while every record is in use."""
    bench = await start(dut, "test_wrind_record_limit", aw_rate=1.0, w_rate=1.0)
    rng = bench.rng
    bench.hold = lambda part: True
    writes = []
    for index in range(RECORDS + 2):
        writes.append(bench.add(make_write(rng, wid=index, length=0, modifiable=True)))
    filled = writes[:RECORDS]
    await bench.run_until(lambda: all(w.parts[0].tail is not None for w in filled), limit=600,
                          what="every record sent")
    await bench.run(40)
    extra = sum(1 for w in writes[RECORDS:] if w.aw_cycle is not None)
    bench.log.info("AW taken with all %d records in use: %d", RECORDS, extra)
    bench.check.check(extra == 0, "%d AW taken while all %d records were in use" % (
        extra, RECORDS))
    bench.hold = None
    await bench.drain()
    finish(bench)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_wlast_ignored(dut):
    """W beats are counted against AWLEN, whatever WLAST says."""
    bench = await start(dut, "test_wrind_wlast_ignored", bad_wlast=True)
    for _ in range(30):
        bench.add(make_write(bench.rng))
    await bench.drain()
    finish(bench, needs=("packets",))


RANDOM_PHASES = (
    {},
    {"bready": 0.2, "inject": 0.3},
    {"aw_rate": 1.0, "w_rate": 1.0, "bready": 1.0, "inject": 1.0, "space_max": 0,
     "rsp_latency": (0, 2), "rsp_gap": 0.0},
    {"rsp_latency": (0, 80), "rsp_error": 0.3, "rsp_gap": 0.3, "w_rate": 0.4},
    {"space_max": 6, "w_modes": ("after",), "w_delay": (0, 20)},
    {"w_modes": ("lead",), "aw_gap": (0, 20), "w_rate": 1.0},
)


def random_writes(bench, count):
    rng = bench.rng
    nodes = [pick_node(rng) for _ in range(3)]
    pages = [rng.getrandbits(36) for _ in range(3)]
    for _ in range(count):
        roll = rng.random()
        outside = roll < 0.05 and pick_node(rng, outside=True) is not None
        bench.add(make_write(rng, wid=rng.randrange(4), node=None if outside else rng.choice(nodes),
                             page_bits=rng.choice(pages), outside=outside))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_wrind_random(dut):
    """Random writes on four IDs and three nodes, phase by phase."""
    bench = await start(dut, "test_wrind_random")
    for settings in RANDOM_PHASES:
        bench.cfg = dict(DEFAULTS)
        bench.cfg.update(settings)
        random_writes(bench, 80)
        await bench.drain()
    finish(bench, needs=("hazard_pairs", "w_before_aw", "local_slverr", "b_with_later_same_id"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrind_reset(dut):
    """Reset in mid-traffic, then AW and W offered in the first cycle after it."""
    bench = await start(dut, "test_wrind_reset")
    rng = bench.rng
    for round_index in range(6):
        random_writes(bench, 30)
        await bench.run(rng.randrange(40, 160))
        if round_index % 2:
            await bench.run_until(lambda: bench.packet is not None, limit=2000,
                                  what="a packet in flight")

        # AW and W offered from the first cycle out of reset, taken in the second
        first = make_write(rng, length=rng.randrange(3), modifiable=True)
        bench.cfg.update(aw_rate=1.0, w_rate=1.0)
        await bench.reset(cycles=rng.randrange(1, 4), offers=(first,))
        await bench.step()
        bench.cfg.update(aw_rate=DEFAULTS["aw_rate"], w_rate=DEFAULTS["w_rate"])
        bench.check.check(first.aw_cycle == bench.release_cycle + 1,
                          "AW offered in cycle %d, the first after reset, taken in cycle %s, "
                          "expected %d" % (bench.release_cycle, first.aw_cycle,
                                           bench.release_cycle + 1))
        bench.check.check(first.w_cycles[:1] == [bench.release_cycle + 1],
                          "W offered in cycle %d, the first after reset, taken in cycle %s, "
                          "expected %d" % (bench.release_cycle, (first.w_cycles or [None])[0],
                                           bench.release_cycle + 1))
        await bench.drain()
        bench.check.check(first.b_cycle is not None and first.b_cycle > 0,
                          "write offered in the first cycle after reset got no B")

    # AWREADY and WREADY are low in the first cycle after every reset
    for cycle, awready, wready in bench.first_cycles:
        bench.check.check(awready == 0 and wready == 0,
                          "cycle %d, the first after reset: AWREADY %d, WREADY %d, expected 0"
                          % (cycle, awready, wready))
    bench.check.check(len(bench.first_cycles) == 7, "%d reset releases seen, expected 7"
                      % len(bench.first_cycles))
    finish(bench, needs=("resets", "reset_records_in_use", "reset_tags_in_use",
                         "reset_mid_packet"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_wrindrop_unmatched(dut):
    """Responses with a free tag, a read kind, a length or a tag beyond the pool."""
    bench = await start(dut, "test_wrindrop_unmatched", rsp_junk=0.0)
    rng = bench.rng

    # Free tag with nothing outstanding
    node = pick_node(rng)
    bench.responses.append(Response(response_head(1, OKAY, 0), node, bench.cycle,
                                    report=(1, node)))
    await bench.drain(limit=100)

    # Rogue heads on the tags of held parts
    writes = [bench.add(make_write(rng, wid=1, length=rng.randrange(12), burst=INCR,
                                   modifiable=True)) for _ in range(2)]
    bench.hold = lambda part: True
    await bench.run_until(lambda: len(bench.tags) == min(TAGS, sum(len(w.parts) for w in writes)),
                          limit=400, what="tags in use")
    held = sorted(bench.tags)
    for tag in held:
        node = rng.randrange(256)
        kind_head = response_head(tag, OKAY, 0, kind=KIND_RD_RSP)
        length_head = response_head(tag, OKAY, 0, length=rng.randrange(1, 8))
        bench.responses.append(Response(kind_head, node, bench.cycle, report=(tag, node)))
        bench.responses.append(Response(length_head, node, bench.cycle, report=(tag, node)))
    if TAGS < 32:
        for tag in (TAGS, 31):
            node = rng.randrange(256)
            bench.responses.append(Response(response_head(tag, OKAY, 0), node, bench.cycle,
                                            report=(tag, node)))
    await bench.run_until(lambda: not any(r.report for r in bench.responses)
                          and bench.rsp_now is None and not bench.report_queue,
                          limit=400, what="rogue responses reported")
    bench.check.check(bench.get("tags_used_o") == len(held), "a rogue response freed a tag")
    bench.hold = None
    await bench.drain()
    finish(bench, needs=("err_rsp",))

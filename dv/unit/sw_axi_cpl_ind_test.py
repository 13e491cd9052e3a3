# =============================================================================
# sw_axi_cpl_ind_test.py : completer unit tests from its datasheet
# =============================================================================

import collections

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from unit_common import CLOCK_NS, Mismatches, make_rng, read_int, run_params

# -----------------------------------------------------------------------------
# Sizes and encodings
# -----------------------------------------------------------------------------
ENTRIES = run_params().get("CPL_ENTRIES", 16)
STAGING_BEATS = 16
READY_ENTRIES = 2
READY_BEATS = 10
RD_PART_BEATS = 7
WR_PART_BEATS = 5
DATA_W = 256
STRB_W = 32
PAGE_BYTES = 4096

KIND_RD_REQ, KIND_WR_REQ, KIND_RD_RSP, KIND_WR_RSP = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP = 0, 1, 2
CLASS_REQ, CLASS_RSP = 0, 1

WATCHDOG_CYCLES = 20000

# Outputs that must be low while rst_ni is low
RESET_LOW = (
    "class0_ready_o",
    "rsp_valid_o",
    "m_axi_arvalid_o",
    "m_axi_awvalid_o",
    "m_axi_wvalid_o",
    "m_axi_rready_o",
    "m_axi_bready_o",
    "m_axi_awakeup_o",
)

ADDRESS_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "region",
             "trace", "idunq")


# -----------------------------------------------------------------------------
# Request packets
# -----------------------------------------------------------------------------
def beat_addresses(addr, length, size, burst):
    count = length + 1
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


def lane_mask(lanes):
    mask = 0
    for lane in lanes:
        mask |= 1 << lane
    return mask


def coord(x, y, z):
    return (z << 6) | (y << 3) | x


class Request:
    """A class 0 packet as the requester of another tile sends it."""

    def __init__(self, kind, tag, addr, length, size, burst, node, cache=0x3, prot=0, qos=0,
                 region=0, trace=0, wtrace=None, strb=None, data=None, reserved=0):
        self.kind = kind
        self.tag = tag
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.node = node
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.region = region
        self.trace = trace
        self.wtrace = wtrace or [0] * WR_PART_BEATS
        self.strb = strb or [0] * WR_PART_BEATS
        self.data = data or []
        self.reserved = reserved
        self.entry = None
        self.times = {}

    @property
    def write(self):
        return self.kind == KIND_WR_REQ

    @property
    def beats(self):
        return self.length + 2 if self.write else 2

    def header(self):
        word = (self.kind | self.tag << 2 | self.addr << 7 | self.length << 55 | self.size << 58
                | self.burst << 61 | self.cache << 63 | self.prot << 67 | self.qos << 70
                | self.region << 74 | self.trace << 78 | self.reserved << 244)
        for beat in range(WR_PART_BEATS):
            word |= self.wtrace[beat] << (79 + beat)
            word |= self.strb[beat] << (84 + STRB_W * beat)
        return word

    def beat(self, index):
        if index == 0:
            return self.header()
        return self.data[index - 1] if self.write else 0

    def address_fields(self, entry):
        return {
            "id": entry,
            "addr": self.addr,
            "len": self.length,
            "size": self.size,
            "burst": self.burst,
            "lock": 0,
            "cache": self.cache,
            "prot": self.prot,
            "qos": self.qos,
            "region": self.region,
            "trace": self.trace,
            "idunq": 1,
        }

    def w_beats(self):
        return [(self.data[i], self.strb[i], self.wtrace[i], int(i == self.length))
                for i in range(self.length + 1)]

    def __repr__(self):
        return "%s tag %d addr 0x%x len %d size %d burst %d" % (
            "write" if self.write else "read", self.tag, self.addr, self.length, self.size,
            self.burst)


def legal_bursts(length):
    return [FIXED, INCR, WRAP] if length + 1 in (2, 4) else [FIXED, INCR]


def make_request(rng, kind=None, length=None, size=None, burst=None, unaligned=None,
                 addr=None):
    if kind is None:
        kind = KIND_RD_REQ if rng.random() < 0.5 else KIND_WR_REQ
    write = kind == KIND_WR_REQ
    if length is None:
        length = rng.randrange(WR_PART_BEATS if write else RD_PART_BEATS)
    if size is None:
        size = rng.randrange(6)
    if burst is None:
        burst = rng.choice(legal_bursts(length))
    if unaligned is None:
        unaligned = rng.random() < 0.3
    step = 1 << size
    count = length + 1

    # Address within one 4 KB page
    if addr is None:
        page = rng.getrandbits(36) << 12
        if burst == INCR:
            start = rng.randrange((PAGE_BYTES - count * step) // step + 1) * step
        else:
            start = rng.randrange(PAGE_BYTES // step) * step
        if unaligned and burst != WRAP and step > 1:
            start += rng.randrange(1, step)
        addr = page + start

    request = Request(
        kind=kind,
        tag=rng.randrange(32),
        addr=addr,
        length=length,
        size=size,
        burst=burst,
        node=coord(rng.randrange(8), rng.randrange(8), rng.randrange(4)),
        cache=rng.randrange(16),
        prot=rng.randrange(8),
        qos=rng.randrange(16),
        region=rng.randrange(16),
        trace=rng.randrange(2),
        reserved=rng.getrandbits(12) if rng.random() < 0.25 else 0,
    )
    if write:
        addresses = beat_addresses(addr, length, size, burst)
        for beat in range(count):
            lanes = lane_mask(active_lanes(addresses[beat], size))
            if rng.random() < 0.3:
                lanes &= rng.getrandbits(STRB_W)
            request.strb[beat] = lanes
            request.wtrace[beat] = rng.randrange(2)
            request.data.append(rng.getrandbits(DATA_W))
    return request


# -----------------------------------------------------------------------------
# Tile memory behind the manager port
# -----------------------------------------------------------------------------
class Memory:
    def __init__(self):
        self.bytes = {}

    def byte(self, address):
        return self.bytes.get(address, (address * 0x9E3779B1 >> 5) & 0xFF)

    def read_beat(self, rng, address, size):
        data = rng.getrandbits(DATA_W)
        base = address & ~(STRB_W - 1)
        for lane in active_lanes(address, size):
            data &= ~(0xFF << (8 * lane))
            data |= self.byte(base + lane) << (8 * lane)
        return data

    def write_beat(self, address, data, strb):
        base = address & ~(STRB_W - 1)
        for lane in range(STRB_W):
            if strb >> lane & 1:
                self.bytes[base + lane] = (data >> (8 * lane)) & 0xFF


# -----------------------------------------------------------------------------
# Expected response packets
# -----------------------------------------------------------------------------
class Completion:
    def __init__(self, entry, request, cycle, resps, traces, data):
        self.entry = entry
        self.request = request
        self.cycle = cycle
        if request.write:
            header = KIND_WR_RSP | request.tag << 2 | resps[0] << 10 | traces[0] << 24
            self.beats = [header, 0]
        else:
            header = KIND_RD_RSP | request.tag << 2 | request.length << 7
            for beat, resp in enumerate(resps):
                header |= resp << (10 + 2 * beat)
            for beat, trace in enumerate(traces):
                header |= trace << (24 + beat)
            self.beats = [header] + list(data)
        self.resps = resps


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
DEFAULTS = {
    "pick": 0.8,          # egress picks when it may
    "bubble": 0.1,        # TVALID low inside a request packet
    "early": False,       # egress samples class 0 ready one cycle early
    "arready": 0.8,
    "awready": 0.8,
    "wready": 0.8,
    "rsp_ready": 0.8,
    "r_rate": 0.8,        # R beat offered when one is due
    "b_rate": 0.8,
    "r_latency": (0, 12),
    "b_latency": (0, 12),
    "interleave": True,
    "error": 0.05,
}


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.rng = make_rng(name)
        self.log = dut._log
        self.check = Mismatches(self.log, name)
        self.cfg = dict(DEFAULTS)
        self.cycle = 0
        self.memory = Memory()
        self.pending = collections.deque()
        self.awakeup_rises = []
        self.first_cycles = []
        self.release_cycle = None
        self.stats = collections.Counter()
        self.cache = {}
        self.handles = {}
        self.clear()

    # -------------------------------------------------------------------------
    # State of the unit and of its neighbours
    # -------------------------------------------------------------------------
    def clear(self):
        self.used = [None] * ENTRIES
        self.used_count = 0
        self.staged = 0
        self.ready_next = False
        self.ready_seen = [False, False]
        self.awakeup_prev = False
        self.ar_queue = collections.deque()
        self.aw_queue = collections.deque()
        self.w_queue = collections.deque()
        self.completions = collections.deque()
        self.rsp_beat = 0
        self.rsp_last_taken = -100

        # Node egress
        self.egress = None
        self.egress_index = 0
        self.req_now = None

        # Memory side
        self.read_jobs = {}
        self.outstanding = set()
        self.r_job = None
        self.r_now = None
        self.writes = collections.defaultdict(dict)
        self.aw_count = 0
        self.w_write = 0
        self.b_jobs = []
        self.b_now = None

        # Handshakes driven in this cycle
        self.drive_ready = {}
        self.rready = 0
        self.bready = 0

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

    def add(self, request):
        self.pending.append(request)

    def idle(self):
        return (not self.pending and self.egress is None and self.used_count == 0
                and not self.completions)

    # -------------------------------------------------------------------------
    # Clock, reset and cycles
    # -------------------------------------------------------------------------
    async def start(self):
        self.quiet_inputs()
        self.set("rst_ni", 0)
        await Timer(1, unit="ns")
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start()
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
        await self.release()

    def quiet_inputs(self):
        for name in ("m_axi_awready_i", "m_axi_wready_i", "m_axi_arready_i", "m_axi_bvalid_i",
                     "m_axi_rvalid_i", "req_valid_i", "rsp_ready_i"):
            self.set(name, 0)
        for name in ("m_axi_bid_i", "m_axi_bresp_i", "m_axi_btrace_i", "m_axi_bidunq_i",
                     "m_axi_rid_i", "m_axi_rdata_i", "m_axi_rresp_i", "m_axi_rlast_i",
                     "m_axi_rtrace_i", "m_axi_ridunq_i", "req_data_i", "req_last_i",
                     "req_node_i", "req_class_i"):
            self.set(name, 0)

    def check_reset_outputs(self):
        for name in RESET_LOW:
            self.check.check(self.get(name) == 0, "cycle %d: %s high in reset" % (self.cycle, name))

    async def release(self):
        """First cycle out of reset, with rst_ni rising just after its rising edge."""
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await Timer(1, unit="ns")
        self.set("req_valid_i", 0)
        self.check_reset_outputs()
        self.set("rst_ni", 1)
        self.clear()
        self.release_cycle = self.cycle
        self.drive()
        await Timer(CLOCK_NS - 2, unit="ns")
        self.sample()

    async def reset(self, cycles=3, junk=True):
        """Reset asserted in the middle of a cycle, with traffic on every port."""
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        await Timer(1, unit="ns")
        self.set("rst_ni", 0)
        self.stats["resets"] += 1
        self.stats["reset_entries_in_use"] += self.used_count
        self.stats["reset_mid_request"] += int(self.egress is not None and self.egress_index > 0)
        self.stats["reset_mid_response"] += int(self.rsp_beat > 0)
        self.quiet_inputs()
        self.clear()
        await Timer(CLOCK_NS - 2, unit="ns")
        self.check_reset_outputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            await Timer(1, unit="ns")
            if junk:
                junk_request = make_request(self.rng)
                self.set("req_valid_i", 1)
                self.set("req_data_i", junk_request.header())
                self.set("req_last_i", self.rng.randrange(2))
                self.set("req_node_i", junk_request.node)
                self.set("req_class_i", CLASS_REQ)
                self.set("rsp_ready_i", 1)
            await Timer(CLOCK_NS - 2, unit="ns")
            self.check_reset_outputs()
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

    # -------------------------------------------------------------------------
    # Inputs of one cycle
    # -------------------------------------------------------------------------
    def chance(self, key):
        return self.rng.random() < self.cfg[key]

    def drive(self):
        self.drive_egress()
        for name, key in (("m_axi_arready_i", "arready"), ("m_axi_awready_i", "awready"),
                          ("m_axi_wready_i", "wready"), ("rsp_ready_i", "rsp_ready")):
            ready = int(self.chance(key))
            self.drive_ready[name] = ready
            self.set(name, ready)
        self.drive_r()
        self.drive_b()

    def drive_egress(self):
        self.req_now = None
        if self.egress is not None:
            if self.egress_index == 0 or not self.chance("bubble"):
                self.req_now = (self.egress, self.egress_index)
        if self.req_now is None:
            self.set("req_valid_i", 0)
            return
        request, index = self.req_now
        self.set("req_valid_i", 1)
        self.set("req_data_i", request.beat(index))
        self.set("req_last_i", int(index == request.beats - 1))
        self.set("req_node_i", request.node)
        self.set("req_class_i", CLASS_REQ)

    def drive_r(self):
        if self.r_now is None:
            candidates = [entry for entry, job in self.read_jobs.items()
                          if job["ready"] <= self.cycle and job["next"] < len(job["beats"])]
            if not self.cfg["interleave"] and self.r_job in candidates:
                candidates = [self.r_job]
            if candidates and self.chance("r_rate"):
                entry = self.rng.choice(sorted(candidates))
                job = self.read_jobs[entry]
                self.r_job = entry
                self.r_now = (entry, job["next"])
        if self.r_now is None:
            self.set("m_axi_rvalid_i", 0)
            return
        entry, index = self.r_now
        job = self.read_jobs[entry]
        data, resp, trace = job["beats"][index]
        self.set("m_axi_rvalid_i", 1)
        self.set("m_axi_rid_i", entry)
        self.set("m_axi_rdata_i", data)
        self.set("m_axi_rresp_i", resp)
        self.set("m_axi_rlast_i", int(index == len(job["beats"]) - 1))
        self.set("m_axi_rtrace_i", trace)
        self.set("m_axi_ridunq_i", 1)

    def drive_b(self):
        if self.b_now is None:
            candidates = [job for job in self.b_jobs if job["ready"] <= self.cycle]
            if candidates and self.chance("b_rate"):
                self.b_now = self.rng.choice(candidates)
                self.b_jobs.remove(self.b_now)
        if self.b_now is None:
            self.set("m_axi_bvalid_i", 0)
            return
        self.set("m_axi_bvalid_i", 1)
        self.set("m_axi_bid_i", self.b_now["entry"])
        self.set("m_axi_bresp_i", self.b_now["resp"])
        self.set("m_axi_btrace_i", self.b_now["trace"])
        self.set("m_axi_bidunq_i", 1)

    def memory_resp(self):
        if self.rng.random() < self.cfg["error"]:
            return self.rng.choice([SLVERR, DECERR])
        return OKAY

    # -------------------------------------------------------------------------
    # Outputs of one cycle, checks and model update
    # -------------------------------------------------------------------------
    def sample(self):
        t = self.cycle
        check = self.check.check

        # Registered state: class 0 ready, entry count, wakeup
        ready = self.get("class0_ready_o")
        self.rready = self.get("m_axi_rready_o")
        self.bready = self.get("m_axi_bready_o")
        first = t == self.release_cycle
        if first:
            self.first_cycles.append((t, ready, self.rready, self.bready))
        else:
            check(ready == int(self.ready_next),
                  "cycle %d: class0_ready_o %d, expected %d with %d entries and %d staging "
                  "beats used" % (t, ready, self.ready_next, self.used_count, self.staged))
        used = self.get("entries_used_o")
        check(used == self.used_count,
              "cycle %d: entries_used_o %d, expected %d" % (t, used, self.used_count))
        awakeup = self.get("m_axi_awakeup_o")
        check(awakeup == int(self.used_count > 0),
              "cycle %d: AWAKEUP %d with %d entries in use" % (t, awakeup, self.used_count))
        if not first:
            check(self.rready == 1, "cycle %d: RREADY low outside reset" % t)
            check(self.bready == 1, "cycle %d: BREADY low outside reset" % t)
        if awakeup and not self.awakeup_prev:
            self.awakeup_rises.append(t)
        self.stats["max_entries"] = max(self.stats["max_entries"], used)

        # Address and data channels, valid while a committed request waits
        arvalid = self.get("m_axi_arvalid_o")
        awvalid = self.get("m_axi_awvalid_o")
        wvalid = self.get("m_axi_wvalid_o")
        check(arvalid == int(bool(self.ar_queue)),
              "cycle %d: ARVALID %d with %d committed reads" % (t, arvalid, len(self.ar_queue)))
        check(awvalid == int(bool(self.aw_queue)),
              "cycle %d: AWVALID %d with %d committed writes" % (t, awvalid, len(self.aw_queue)))
        check(wvalid == int(bool(self.w_queue)),
              "cycle %d: WVALID %d with %d committed W beats" % (t, wvalid, len(self.w_queue)))
        if arvalid or awvalid:
            check(awakeup and self.awakeup_prev,
                  "cycle %d: AxVALID without AWAKEUP high in this and the previous cycle" % t)
        if arvalid and self.ar_queue:
            self.check_address("ar", self.ar_queue[0], t)
        if awvalid and self.aw_queue:
            self.check_address("aw", self.aw_queue[0], t)
        if wvalid and self.w_queue:
            self.check_w(self.w_queue[0], t)

        # Response output
        rsp_valid = self.get("rsp_valid_o")
        self.check_response(rsp_valid, t)

        # Handshakes of this cycle
        ar_done = arvalid and self.drive_ready["m_axi_arready_i"]
        aw_done = awvalid and self.drive_ready["m_axi_awready_i"]
        w_done = wvalid and self.drive_ready["m_axi_wready_i"]
        rsp_done = rsp_valid and self.drive_ready["rsp_ready_i"]
        if ar_done and self.ar_queue:
            self.take_ar(t)
        if aw_done and self.aw_queue:
            self.take_aw(t)
        if w_done and self.w_queue:
            self.take_w(t)
        completions = len(self.completions)
        self.take_r(t)
        self.take_b(t)
        if len(self.completions) - completions == 2:
            self.stats["r_and_b_together"] += 1
        freed = self.take_response(t) if rsp_done and self.completions else None
        self.take_request(t, freed)
        if freed is not None:
            self.used[freed] = None
            self.used_count -= 1

        # Class 0 ready of the next cycle, from the state after this one
        self.ready_next = (ENTRIES - self.used_count >= READY_ENTRIES
                           and STAGING_BEATS - self.staged >= READY_BEATS)
        self.ready_seen = [self.ready_seen[1], bool(ready)]
        self.awakeup_prev = bool(awakeup)
        self.stats["max_staged"] = max(self.stats["max_staged"], self.staged)
        self.pick()

    def check_address(self, channel, item, t):
        request, entry = item
        want = request.address_fields(entry)
        seen = {field: self.get("m_axi_%s%s_o" % (channel, field)) for field in ADDRESS_FIELDS}
        wrong = [field for field in ADDRESS_FIELDS if seen[field] != want[field]]
        check_text = ", ".join("%s %s expected %s" % (field, hex(seen[field]), hex(want[field]))
                               for field in wrong)
        self.check.check(not wrong, "cycle %d: %s of %r: %s" % (t, channel.upper(), request,
                                                                check_text))
        if "%s_first" % channel not in request.times:
            request.times["%s_first" % channel] = t

    def check_w(self, item, t):
        request, beat, want = item
        seen = (self.get("m_axi_wdata_o"), self.get("m_axi_wstrb_o"), self.get("m_axi_wtrace_o"),
                self.get("m_axi_wlast_o"))
        names = ("data", "strb", "trace", "last")
        wrong = ["%s %x expected %x" % (names[i], seen[i], want[i])
                 for i in range(4) if seen[i] != want[i]]
        self.check.check(not wrong, "cycle %d: W beat %d of %r: %s" % (t, beat, request,
                                                                      ", ".join(wrong)))
        if "w_first" not in request.times:
            request.times["w_first"] = t

    def check_response(self, rsp_valid, t):
        check = self.check.check
        if self.completions:
            head = self.completions[0]
            if self.rsp_beat == 0:
                due = max(head.cycle + 2, self.rsp_last_taken + 1)
                want = t >= due
            else:
                want = True
        else:
            head = None
            want = False
        check(rsp_valid == int(want),
              "cycle %d: rsp_valid_o %d, expected %d (%s)" % (
                  t, rsp_valid, want,
                  "no complete entry" if head is None else "entry %d completed in cycle %d, beat %d"
                  % (head.entry, head.cycle, self.rsp_beat)))
        if not rsp_valid or head is None:
            return
        if self.rsp_beat == 0 and "rsp_first" not in head.request.times:
            head.request.times["rsp_first"] = t
        data = self.get("rsp_data_o")
        last = self.get("rsp_last_o")
        node = self.get("rsp_node_o")
        msg_class = self.get("rsp_class_o")
        length = self.get("rsp_len_o")
        want_data = head.beats[self.rsp_beat]
        want_last = int(self.rsp_beat == len(head.beats) - 1)
        wrong = []
        if data != want_data:
            wrong.append("data %x expected %x" % (data, want_data))
        if last != want_last:
            wrong.append("last %d expected %d" % (last, want_last))
        if node != head.request.node:
            wrong.append("node %x expected %x" % (node, head.request.node))
        if msg_class != CLASS_RSP:
            wrong.append("class %d" % msg_class)
        if length != len(head.beats):
            wrong.append("rsp_len_o %d expected %d" % (length, len(head.beats)))
        check(not wrong, "cycle %d: response beat %d of entry %d (%r): %s" % (
            t, self.rsp_beat, head.entry, head.request, ", ".join(wrong)))

    # -------------------------------------------------------------------------
    # Model updates at the end of a cycle
    # -------------------------------------------------------------------------
    def take_ar(self, t):
        request, entry = self.ar_queue.popleft()
        self.stats["ar"] += 1
        self.issue(entry, t)
        addresses = beat_addresses(request.addr, request.length, request.size, request.burst)
        beats = [(self.memory.read_beat(self.rng, address, request.size), self.memory_resp(),
                  self.rng.randrange(2)) for address in addresses]
        latency = self.rng.randint(*self.cfg["r_latency"])
        self.read_jobs[entry] = {"beats": beats, "next": 0, "ready": t + 1 + latency,
                                 "request": request}

    def issue(self, entry, t):
        """AxIDUNQ is high, so an ID has one transaction outstanding in either direction."""
        self.check.check(entry not in self.outstanding,
                         "cycle %d: ID %d issued while outstanding" % (t, entry))
        self.outstanding.add(entry)

    def take_aw(self, t):
        request, entry = self.aw_queue.popleft()
        self.stats["aw"] += 1
        write = self.writes[self.aw_count]
        write["aw"] = (request, entry, t)
        self.issue(entry, t)
        if write.get("w_beats"):
            self.stats["w_before_aw"] += 1
        self.aw_count += 1
        self.finish_write(write, t)

    def take_w(self, t):
        request, beat, want = self.w_queue.popleft()
        self.staged -= 1
        self.stats["w"] += 1
        write = self.writes[self.w_write]
        write["w_beats"] = write.get("w_beats", 0) + 1
        write.setdefault("data", []).append(want)
        if want[3]:
            write["wlast"] = t
            self.w_write += 1
            self.finish_write(write, t)

    def finish_write(self, write, t):
        if "aw" not in write or "wlast" not in write:
            return
        request, entry, _ = write["aw"]
        addresses = beat_addresses(request.addr, request.length, request.size, request.burst)
        for address, (data, strb, _, _) in zip(addresses, write["data"]):
            self.memory.write_beat(address, data, strb)
        latency = self.rng.randint(*self.cfg["b_latency"])
        self.b_jobs.append({"entry": entry, "ready": t + 1 + latency, "resp": self.memory_resp(),
                            "trace": self.rng.randrange(2), "request": request})

    def take_r(self, t):
        if self.r_now is None or not self.rready:
            return
        entry, index = self.r_now
        self.r_now = None
        job = self.read_jobs[entry]
        job["next"] += 1
        if job["next"] < len(job["beats"]):
            return
        del self.read_jobs[entry]
        self.outstanding.discard(entry)
        if self.r_job == entry:
            self.r_job = None
        request = job["request"]
        request.times["complete"] = t
        resps = [beat[1] for beat in job["beats"]]
        self.completions.append(Completion(entry, request, t, resps,
                                           [beat[2] for beat in job["beats"]],
                                           [beat[0] for beat in job["beats"]]))
        self.stats["r_error_beats"] += sum(resp != OKAY for resp in resps)

    def take_b(self, t):
        if self.b_now is None or not self.bready:
            return
        job = self.b_now
        self.b_now = None
        self.outstanding.discard(job["entry"])
        request = job["request"]
        request.times["complete"] = t
        self.completions.append(Completion(job["entry"], request, t, [job["resp"]],
                                           [job["trace"]], []))
        self.stats["b_errors"] += int(job["resp"] != OKAY)

    def take_response(self, t):
        head = self.completions[0]
        self.rsp_beat += 1
        if self.rsp_beat < len(head.beats):
            return None
        self.completions.popleft()
        self.rsp_beat = 0
        self.rsp_last_taken = t
        self.stats["responses"] += 1
        head.request.times["rsp_last"] = t
        return head.entry

    def take_request(self, t, freed):
        if self.req_now is None:
            return
        request, index = self.req_now
        self.egress_index += 1
        if index == 0:
            request.times["head"] = t
            free = [entry for entry in range(ENTRIES) if self.used[entry] is None]
            self.check.check(bool(free), "cycle %d: head of %r finds no free entry" % (t, request))
            if request.write:
                self.staged += request.length + 1
                self.check.check(self.staged <= STAGING_BEATS,
                                 "cycle %d: head of %r overfills the staging" % (t, request))
            if free and freed is not None and freed < free[0]:
                self.stats["alloc_beside_free"] += 1
            if free:
                request.entry = free[0]
                self.used[free[0]] = request
                self.used_count += 1
        if index == request.beats - 1:
            request.times["tail"] = t
            self.egress = None
            self.egress_index = 0
            self.stats["write" if request.write else "read"] += 1
            if request.entry is None:
                return
            if request.write:
                self.aw_queue.append((request, request.entry))
                for beat, want in enumerate(request.w_beats()):
                    self.w_queue.append((request, beat, want))
            else:
                self.ar_queue.append((request, request.entry))

    def pick(self):
        """Node egress pick of this cycle (interface specification, section 6.6)."""
        if self.egress is not None or not self.pending:
            return
        ready = self.ready_seen[0] if self.cfg["early"] else self.ready_seen[1]
        if ready and self.chance("pick"):
            self.egress = self.pending.popleft()
            self.egress_index = 0
            self.stats["picks"] += 1
            self.egress.times["pick"] = self.cycle


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
async def start(dut, name, **settings):
    bench = Bench(dut, name)
    bench.cfg.update(settings)
    await bench.start()
    return bench


def finish(bench, needs=()):
    bench.log.info("cycles %d, %s", bench.cycle, dict(sorted(bench.stats.items())))
    for key in needs:
        bench.check.check(bench.stats[key] > 0, "nothing counted for %s" % key)
    bench.check.finish()


def random_traffic(bench, count, read_share=0.5):
    for _ in range(count):
        kind = KIND_RD_REQ if bench.rng.random() < read_share else KIND_WR_REQ
        bench.add(make_request(bench.rng, kind=kind))


ZERO_LOAD = {
    "pick": 1.0,
    "bubble": 0.0,
    "arready": 1.0,
    "awready": 1.0,
    "wready": 1.0,
    "rsp_ready": 1.0,
    "r_rate": 1.0,
    "b_rate": 1.0,
    "r_latency": (3, 3),
    "b_latency": (2, 2),
    "error": 0.0,
}


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_zero_load(dut):
    """Cycle counts of the completer legs, each with an empty tracker."""
    bench = await start(dut, "test_cplind_zero_load", **ZERO_LOAD)
    cases = [
        make_request(bench.rng, kind=KIND_RD_REQ, length=0, size=5, burst=INCR),
        make_request(bench.rng, kind=KIND_RD_REQ, length=6, size=5, burst=INCR),
        make_request(bench.rng, kind=KIND_WR_REQ, length=0, size=5, burst=INCR),
        make_request(bench.rng, kind=KIND_WR_REQ, length=4, size=5, burst=INCR),
        make_request(bench.rng, kind=KIND_WR_REQ, length=4, size=2, burst=FIXED),
    ]
    for request in cases:
        bench.add(request)
        await bench.drain(limit=200)
        await bench.run(3)
    awakeup_rise = bench.awakeup_rises

    # Counts are taken from the observed cycles, not from the model
    table = []
    for request, rise in zip(cases, awakeup_rise):
        times = request.times
        legs = [("wakeup", rise - times["head"], 1)]
        if request.write:
            legs.append(("AWVALID", times["aw_first"] - times["tail"], 1))
            legs.append(("WVALID", times["w_first"] - times["tail"], 1))
            legs.append(("B to response", times["rsp_first"] - times["complete"], 2))
        else:
            legs.append(("ARVALID", times["ar_first"] - times["tail"], 1))
            legs.append(("last R to response", times["rsp_first"] - times["complete"], 2))
        for leg, seen, want in legs:
            table.append("%-28r %-18s %d (datasheet %d)" % (request, leg, seen, want))
            bench.check.check(seen == want, "%r: %s took %d cycles, datasheet %d" % (
                request, leg, seen, want))
    bench.check.check(len(awakeup_rise) == len(cases), "AWAKEUP rose %d times for %d requests"
                      % (len(awakeup_rise), len(cases)))
    for line in table:
        bench.log.info(line)
    finish(bench)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_bursts_and_sizes(dut):
    """Every kind, length, size and burst type, aligned and unaligned."""
    bench = await start(dut, "test_cplind_bursts_and_sizes")
    for kind, lengths in ((KIND_RD_REQ, RD_PART_BEATS), (KIND_WR_REQ, WR_PART_BEATS)):
        for length in range(lengths):
            for size in range(6):
                for burst in legal_bursts(length):
                    for unaligned in ((False, True) if burst != WRAP and size else (False,)):
                        bench.add(make_request(bench.rng, kind=kind, length=length, size=size,
                                               burst=burst, unaligned=unaligned))
    bench.log.info("%d requests", len(bench.pending))
    await bench.drain()
    finish(bench, needs=("read", "write"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_fixed_write(dut):
    """FIXED writes land their beats in order, so the last beat stays."""
    bench = await start(dut, "test_cplind_fixed_write")
    for size, unaligned in ((5, False), (2, True), (0, False)):
        write = make_request(bench.rng, kind=KIND_WR_REQ, length=4, size=size, burst=FIXED,
                             unaligned=unaligned)
        lanes = lane_mask(active_lanes(write.addr, size))
        write.strb = [lanes] * WR_PART_BEATS
        bench.add(write)
        await bench.drain()
        read = make_request(bench.rng, kind=KIND_RD_REQ, length=0, size=size, burst=INCR,
                            addr=write.addr)
        bench.add(read)
        await bench.drain()

        # The memory takes W beats in handshake order, so the last beat of a
        # FIXED write is the one that stays
        for lane in active_lanes(write.addr, size):
            stored = bench.memory.byte((write.addr & ~(STRB_W - 1)) + lane)
            bench.check.check(stored == (write.data[-1] >> (8 * lane)) & 0xFF,
                              "FIXED write %r: lane %d holds %02x" % (write, lane, stored))
    finish(bench, needs=("write", "read"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_w_before_aw(dut):
    """W runs ahead of a stalled AW, and AW ahead of a stalled W."""
    bench = await start(dut, "test_cplind_w_before_aw", pick=1.0, bubble=0.0)
    # With AW held no entry is freed, and class 0 ready keeps one entry back,
    # so a small tracker takes fewer writes
    count = min(4, ENTRIES - 1)
    writes = [make_request(bench.rng, kind=KIND_WR_REQ, length=1) for _ in range(count)]

    # AW held, every W beat taken
    bench.cfg.update(awready=0.0, wready=1.0)
    for write in writes:
        bench.add(write)
    await bench.run_until(lambda: all("tail" in w.times for w in writes) and not bench.w_queue,
                          limit=200, what="W beats ahead of AW")
    bench.check.check(bench.stats["aw"] == 0, "AW taken while held")
    bench.cfg.update(awready=1.0)
    await bench.drain()
    bench.check.check(bench.stats["w_before_aw"] == len(writes),
                      "%d of %d writes had W before AW" % (bench.stats["w_before_aw"], len(writes)))

    # W held, every AW taken
    writes = [make_request(bench.rng, kind=KIND_WR_REQ, length=1) for _ in range(count)]
    bench.cfg.update(awready=1.0, wready=0.0)
    for write in writes:
        bench.add(write)
    await bench.run_until(lambda: all("tail" in w.times for w in writes) and not bench.aw_queue,
                          limit=200, what="AW ahead of W")
    bench.check.check(bench.stats["aw"] == 2 * len(writes), "AW waited for W")
    bench.cfg.update(wready=1.0)
    await bench.drain()
    finish(bench)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_tracker_full(dut):
    """Every entry in flight behind a stalled memory, then drained out of order."""
    bench = await start(dut, "test_cplind_tracker_full", early=True, pick=1.0, bubble=0.0,
                        arready=0.0, awready=0.0)
    for _ in range(ENTRIES + 4):
        bench.add(make_request(bench.rng, kind=KIND_RD_REQ))
    await bench.run_until(lambda: bench.used_count == ENTRIES, limit=400, what="tracker full")
    await bench.run(20)
    bench.check.check(bench.get("class0_ready_o") == 0, "class 0 ready high with the tracker full")
    bench.check.check(bench.get("entries_used_o") == ENTRIES, "tracker not full")
    bench.check.check(sorted(request.entry for request in bench.used) == list(range(ENTRIES)),
                      "entries in use are not every index")
    bench.cfg.update(arready=0.7, awready=0.7, r_latency=(0, 30))
    await bench.drain()

    # Writes with W held, up to the staging limit of class 0 ready
    bench.cfg.update(wready=0.0, awready=1.0)
    for _ in range(6):
        bench.add(make_request(bench.rng, kind=KIND_WR_REQ, length=4))
    await bench.run(120)
    bench.check.check(bench.get("class0_ready_o") == 0, "class 0 ready high with W held")
    bench.cfg.update(wready=0.8)
    await bench.drain()

    # Injection stalled until every entry has completed, then released
    bench.cfg.update(rsp_ready=0.0, arready=1.0, awready=1.0, wready=1.0, r_latency=(0, 4),
                     b_latency=(0, 4))
    random_traffic(bench, ENTRIES + 4, read_share=1.0)
    await bench.run_until(lambda: len(bench.completions) == ENTRIES, limit=600,
                          what="every entry complete")
    await bench.run(10)
    bench.check.check(bench.get("class0_ready_o") == 0, "class 0 ready high with injection held")
    bench.cfg.update(rsp_ready=0.8)
    await bench.drain()

    # Mixed traffic with a slow memory, ready at its limits
    bench.cfg.update(arready=0.3, awready=0.3, wready=0.3, r_latency=(5, 40), b_latency=(5, 40),
                     rsp_ready=0.8)
    random_traffic(bench, 120)
    await bench.drain()
    bench.check.check(bench.stats["max_entries"] == ENTRIES, "tracker never full")
    finish(bench)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_errors(dut):
    """SLVERR and DECERR from the memory, per beat and per B."""
    bench = await start(dut, "test_cplind_errors", error=0.4)
    random_traffic(bench, 150)
    await bench.drain()
    finish(bench, needs=("r_error_beats", "b_errors"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_random(dut):
    """Random traffic with back-pressure, reordering and interleaving everywhere."""
    bench = await start(dut, "test_cplind_random")
    phases = [
        {},
        {"rsp_ready": 0.3, "bubble": 0.4},
        {"arready": 1.0, "awready": 1.0, "wready": 1.0, "rsp_ready": 1.0, "pick": 1.0,
         "r_latency": (0, 2), "b_latency": (0, 2), "bubble": 0.0},
        {"interleave": False, "r_latency": (0, 40), "b_latency": (0, 40)},
        {"early": True, "pick": 1.0, "arready": 0.5, "wready": 0.5},
        {"rsp_ready": 0.15, "arready": 1.0, "awready": 1.0, "wready": 1.0, "r_rate": 1.0,
         "b_rate": 1.0, "r_latency": (0, 3), "b_latency": (0, 3)},
    ]
    for settings in phases:
        bench.cfg = dict(DEFAULTS)
        bench.cfg.update(settings)
        random_traffic(bench, 120)
        await bench.drain()
    finish(bench, needs=("w_before_aw", "r_error_beats", "r_and_b_together",
                         "alloc_beside_free"))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_cplind_reset_mid_traffic(dut):
    """Reset with entries in use, then a request waiting at the egress from the first
    cycle after it."""
    bench = await start(dut, "test_cplind_reset_mid_traffic")
    for round_index in range(4):
        random_traffic(bench, 40)
        await bench.run(bench.rng.randrange(30, 120))

        # The request at the head of the egress queue may be picked from the
        # first cycle out of reset. Class 0 ready is low in that cycle and high
        # in the second, so the pick falls in the second and the head in the third.
        bench.cfg["pick"] = 1.0
        first = make_request(bench.rng, kind=(KIND_RD_REQ, KIND_WR_REQ)[round_index % 2])
        bench.pending.appendleft(first)
        await bench.reset(cycles=bench.rng.randrange(1, 4), junk=True)
        await bench.step()
        bench.cfg["pick"] = DEFAULTS["pick"]
        await bench.drain()
        bench.check.check(first.times.get("pick") == bench.release_cycle + 1,
                          "egress pick after reset in cycle %s, expected %d (reset released "
                          "in cycle %d)" % (first.times.get("pick"), bench.release_cycle + 1,
                                            bench.release_cycle))
        bench.check.check(first.times.get("head") == bench.release_cycle + 2,
                          "head after reset in cycle %s, expected %d (reset released in "
                          "cycle %d)" % (first.times.get("head"), bench.release_cycle + 2,
                                         bench.release_cycle))
        bench.check.check("rsp_last" in first.times,
                          "request picked after reset got no complete response")

    # Class 0 ready, RREADY and BREADY are low in the first cycle after every reset
    for cycle, ready, rready, bready in bench.first_cycles:
        bench.check.check(ready == 0 and rready == 0 and bready == 0,
                          "cycle %d, the first after reset: class0_ready_o %d, RREADY %d, "
                          "BREADY %d, expected 0" % (cycle, ready, rready, bready))
    bench.check.check(len(bench.first_cycles) == 5, "%d reset releases seen, expected 5"
                      % len(bench.first_cycles))
    bench.check.check(bench.stats["reset_entries_in_use"] > 0, "no reset met an entry in use")
    finish(bench, needs=("resets",))

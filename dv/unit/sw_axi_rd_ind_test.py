# =============================================================================
# sw_axi_rd_ind_test.py : read path unit tests from its datasheet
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
RECORDS = PARAMS.get("RD_RECORDS", 16)
TAGS = PARAMS.get("RD_TAGS", 32)

PART_BEATS = 7
ADDR_W = 48
ADDR_MASK = (1 << ADDR_W) - 1
PAGE_BYTES = 4096
REQ_LEN = 2

FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
KIND_RD_REQ, KIND_WR_REQ, KIND_RD_RSP, KIND_WR_RSP = 0, 1, 2, 3
ERR_DECODE, ERR_UNSUPPORTED, ERR_UNMATCHED = 1, 2, 3

# Zero-load legs of the read path
AR_TO_REQUEST = 3
HEADER_TO_RVALID = 5

# Request header fields (offset, width)
REQ_FIELDS = {
    "kind": (0, 2),
    "tag": (2, 5),
    "addr": (7, 48),
    "len": (55, 3),
    "size": (58, 3),
    "burst": (61, 2),
    "cache": (63, 4),
    "prot": (67, 3),
    "qos": (70, 4),
    "region": (74, 4),
    "trace": (78, 1),
}
TAG_MASK = 0x1F << 2


def field(word, name):
    offset, width = REQ_FIELDS[name]
    return (word >> offset) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Model of a read transaction
# -----------------------------------------------------------------------------
def node_of(addr):
    return (addr >> NODE_LSB) & 0xFF


def in_mesh(node):
    return (node & 7) < MX and ((node >> 3) & 7) < MY and (node >> 6) < MZ


def make_addr(node, page, offset):
    """Address with the node field, a page number below it and an offset."""
    low_pages = 1 << (NODE_LSB - 12)
    high = page >> (NODE_LSB - 12)
    addr = (high << (NODE_LSB + 8)) | (node << NODE_LSB) | ((page % low_pages) << 12) | offset
    return addr & ADDR_MASK


def cut(txn):
    """Parts of a transaction as (address, beats less one, burst)."""
    beats = txn.len + 1
    step = 1 << txn.size
    if beats <= PART_BEATS:
        return [(txn.addr, txn.len, txn.burst)]

    parts = []
    if txn.burst == INCR:
        aligned = txn.addr & ~(step - 1)
        for first in range(0, beats, PART_BEATS):
            count = min(PART_BEATS, beats - first)
            addr = txn.addr if first == 0 else aligned + first * step
            parts.append((addr, count - 1, INCR))
    elif txn.burst == FIXED:
        for first in range(0, beats, PART_BEATS):
            parts.append((txn.addr, min(PART_BEATS, beats - first) - 1, FIXED))
    else:
        container = beats * step
        lower = txn.addr & ~(container - 1)
        upper = lower + container
        addr = txn.addr
        left = beats
        while left:
            count = min(PART_BEATS, (upper - addr) // step, left)
            parts.append((addr, count - 1, INCR))
            addr += count * step
            if addr == upper:
                addr = lower
            left -= count
    return parts


class Read:
    def __init__(self, ident, addr, length, size, burst, cache=0x3, lock=0, prot=0, qos=0,
                 region=0, trace=0, idunq=0):
        self.id = ident
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.cache = cache
        self.lock = lock
        self.prot = prot
        self.qos = qos
        self.region = region
        self.trace = trace
        self.idunq = idunq
        self.beats = length + 1
        self.node = node_of(addr)
        self.page = addr >> 12
        self.modifiable = bool(cache & 2)
        if not in_mesh(self.node):
            self.error = DECERR
        elif not self.modifiable and self.beats > PART_BEATS:
            self.error = SLVERR
        else:
            self.error = None
        self.cuts = [] if self.error is not None else cut(self)

        # Run state
        self.number = None
        self.accept_cycle = None
        self.parts = []
        self.beat_part = []
        self.arrived_parts = 0
        self.all_arrived = None
        self.first_request = None
        self.report_cycle = None
        self.r_beats = 0
        self.first_r = None
        self.done = None
        self.not_before = 0

    def __repr__(self):
        return "read(id=%d addr=%#x len=%d size=%d burst=%d cache=%#x)" % (
            self.id, self.addr, self.len, self.size, self.burst, self.cache)


class Part:
    def __init__(self, txn, index, tag, cycle):
        self.txn = txn
        self.index = index
        self.tag = tag
        self.addr, self.len, self.burst = txn.cuts[index]
        self.sent = cycle
        self.data = []
        self.resp = []
        self.trace = []
        self.arrival = []
        self.header_cycle = None
        self.all_arrived = None
        self.freed = None


def conflicts(earlier, later):
    """Hazard rule between two same-ID reads to one node."""
    if earlier.id != later.id or earlier.node != later.node:
        return False
    return not earlier.modifiable or not later.modifiable or earlier.page == later.page


def response_header(tag, length, resp, trace, kind=KIND_RD_RSP):
    word = kind | (tag << 2) | (length << 7)
    for beat in range(PART_BEATS):
        word |= resp[beat] << (10 + 2 * beat)
        word |= trace[beat] << (24 + beat)
    return word


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = make_rng(name)
        self.check = Mismatches(dut._log, name, limit=30)
        self.cycle = 0
        self.driven = {}

        # Knobs
        self.ar_rate = 1.0
        self.r_ready_rate = 1.0
        self.req_ready_rate = 1.0
        self.delay = (0, 0)
        self.gap_rate = 0.0
        self.hold = set()

        self.in_reset = 0
        self.dropped = 0
        self.first_cycles = []
        self.clear()

    def clear(self):
        self.ar_queue = collections.deque()
        self.ar_current = None
        self.last_ar = -10
        self.accepted = []
        self.by_id = collections.defaultdict(collections.deque)
        self.outstanding = 0
        self.expect_req = collections.deque()
        self.req_part = None
        self.req_prev = None
        self.r_prev = None
        self.r_current = None
        self.tag_busy = {}
        self.live_parts = []
        self.live_txns = []
        self.reports = collections.deque()
        self.unmatched = collections.deque()
        self.fabric = []
        self.stream = collections.deque()
        self.stream_part = None
        self.idle_cycles = 0

    # -------------------------------------------------------------------------
    # Signal access
    # -------------------------------------------------------------------------
    def put(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def get(self, name):
        return read_int(getattr(self.dut, name))

    async def start(self):
        dut = self.dut
        self.put("rst_ni", 0)
        for name in ("s_axi_arvalid_i", "s_axi_rready_i", "req_ready_i", "rsp_valid_i"):
            self.put(name, 0)
        self.drive_ar(Read(0, 0, 0, 0, 0, cache=0))
        self.drive_ar(None)
        self.drive_rsp((0, 0, 0, 0))
        self.drive_rsp(None)
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        self.in_reset = 4
        cocotb.start_soon(self.loop())

    async def loop(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            await Timer(1, unit="ns")
            self.drive()
            await Timer(CLOCK_NS - 2, unit="ns")
            self.sample()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk_i)
        self.check.check(condition(), "timed out after %d cycles waiting for %s" % (limit, what))
        return False

    def busy(self):
        return bool(self.ar_queue or self.ar_current or self.outstanding or self.fabric
                    or self.stream)

    async def drain(self, limit=20000):
        await self.wait_for(lambda: not self.busy(), limit, "all reads to complete")
        await self.cycles(4)

    def issue(self, txn, not_before=0):
        txn.not_before = not_before
        self.ar_queue.append(txn)
        return txn

    def reset(self, cycles):
        self.in_reset = cycles

    # -------------------------------------------------------------------------
    # Inputs of one cycle
    # -------------------------------------------------------------------------
    def drive_ar(self, txn):
        if txn is None:
            self.put("s_axi_arvalid_i", 0)
            return
        self.put("s_axi_arvalid_i", 1)
        self.put("s_axi_arid_i", txn.id)
        self.put("s_axi_araddr_i", txn.addr)
        self.put("s_axi_arlen_i", txn.len)
        self.put("s_axi_arsize_i", txn.size)
        self.put("s_axi_arburst_i", txn.burst)
        self.put("s_axi_arlock_i", txn.lock)
        self.put("s_axi_arcache_i", txn.cache)
        self.put("s_axi_arprot_i", txn.prot)
        self.put("s_axi_arqos_i", txn.qos)
        self.put("s_axi_arregion_i", txn.region)
        self.put("s_axi_artrace_i", txn.trace)
        self.put("s_axi_aridunq_i", txn.idunq)

    def drive_rsp(self, beat):
        if beat is None:
            self.put("rsp_valid_i", 0)
            return
        data, last, node, msg_class = beat
        self.put("rsp_valid_i", 1)
        self.put("rsp_data_i", data)
        self.put("rsp_last_i", last)
        self.put("rsp_node_i", node)
        self.put("rsp_class_i", msg_class)

    def drive(self):
        rng = self.rng
        if self.in_reset:
            self.put("rst_ni", 0)
            self.in_reset -= 1
            if self.in_reset == 0:
                self.reset_release = True
                self.release_cycle = self.cycle + 1
            self.clear()
            self.drive_ar(None)
            self.drive_rsp(None)
            self.put("s_axi_rready_i", 0)
            self.put("req_ready_i", 0)
            self.rst_low = True
            return
        self.put("rst_ni", 1)
        self.rst_low = False

        # AR, held until accepted
        if self.ar_current is None and self.ar_queue:
            head = self.ar_queue[0]
            if self.cycle >= head.not_before and rng.random() < self.ar_rate:
                self.ar_current = self.ar_queue.popleft()
                self.ar_current.offer_cycle = self.cycle
        self.drive_ar(self.ar_current)

        self.put("s_axi_rready_i", int(rng.random() < self.r_ready_rate))

        # The injection gives the rest of a started packet one beat per cycle
        if self.req_part is not None:
            self.put("req_ready_i", 1)
        else:
            self.put("req_ready_i", int(rng.random() < self.req_ready_rate))

        self.drive_rsp(self.next_rsp_beat())

    # -------------------------------------------------------------------------
    # Fabric stand-in
    # -------------------------------------------------------------------------
    def answer(self, part):
        rng = self.rng
        resp = [rng.choice((OKAY, OKAY, OKAY, EXOKAY, SLVERR, DECERR)) for _ in range(PART_BEATS)]
        trace = [rng.randrange(2) for _ in range(PART_BEATS)]
        part.data = [rng.getrandbits(256) for _ in range(part.len + 1)]
        part.resp = resp[: part.len + 1]
        part.trace = trace[: part.len + 1]
        part.arrival = [None] * (part.len + 1)
        node = part.txn.node
        beats = [(response_header(part.tag, part.len, resp, trace), 0, node, 1)]
        beats += [(word, int(index == part.len), node, 1) for index, word in enumerate(part.data)]
        ready = self.cycle + 1 + rng.randint(*self.delay)
        self.fabric.append([ready, part, beats])

    def inject(self, beats, expect=None, ready=None):
        """A packet of the testbench's own, with the error report it must give."""
        entry = [self.cycle if ready is None else ready, expect, beats]
        self.fabric.append(entry)
        return entry

    def delivered(self, entry):
        return all(other is not entry for other in self.fabric) and not self.stream

    def next_rsp_beat(self):
        if not self.stream:
            candidates = [entry for entry in self.fabric
                          if entry[0] <= self.cycle and not self.held(entry[1])]
            if not candidates:
                return None
            entry = self.rng.choice(candidates)
            self.fabric.remove(entry)
            self.stream_part = entry[1]
            self.stream = collections.deque(enumerate(entry[2]))
            if isinstance(entry[1], tuple):
                self.unmatched.append(entry[1])
        elif self.gap_rate and self.rng.random() < self.gap_rate:
            return None

        index, beat = self.stream.popleft()
        part = self.stream_part
        if isinstance(part, Part):
            if index == 0:
                part.header_cycle = self.cycle
            else:
                part.arrival[index - 1] = self.cycle
            if beat[1]:
                part.all_arrived = self.cycle
                txn = part.txn
                txn.arrived_parts += 1
                if txn.arrived_parts == len(txn.cuts):
                    txn.all_arrived = self.cycle
        return beat

    def held(self, part):
        return isinstance(part, Part) and part.txn in self.hold

    # -------------------------------------------------------------------------
    # Outputs of one cycle
    # -------------------------------------------------------------------------
    def sample(self):
        check = self.check
        if self.rst_low:
            for name in ("s_axi_arready_o", "s_axi_rvalid_o", "req_valid_o"):
                check.check(self.get(name) == 0, "%s high in reset, cycle %d" % (name, self.cycle))
            return
        if getattr(self, "reset_release", False):
            self.reset_release = False
            check.check(self.get("records_used_o") == 0 and self.get("tags_used_o") == 0,
                        "pools not free in the first cycle after reset")
            self.first_cycles.append((self.cycle, self.get("s_axi_arready_o")))

        # AR
        if self.ar_current is not None and self.get("s_axi_arready_o"):
            self.on_accept(self.ar_current)
            self.ar_current = None

        # Request beats
        if self.get("req_valid_o"):
            beat = (self.get("req_data_o"), self.get("req_last_o"), self.get("req_node_o"),
                    self.get("req_class_o"), self.get("req_len_o"))
            if self.req_prev is not None:
                check.check(beat == self.req_prev, "request beat changed before it was taken, "
                            "cycle %d" % self.cycle)
            if self.driven["req_ready_i"]:
                self.req_prev = None
                self.on_request(beat)
            else:
                self.req_prev = beat
        else:
            check.check(self.req_prev is None, "request valid dropped before it was taken")
            check.check(self.req_part is None, "gap inside a request packet, cycle %d" % self.cycle)

        # R beats
        if self.get("s_axi_rvalid_o"):
            beat = (self.get("s_axi_rid_o"), self.get("s_axi_rdata_o"),
                    self.get("s_axi_rresp_o"), self.get("s_axi_rlast_o"),
                    self.get("s_axi_rtrace_o"), self.get("s_axi_ridunq_o"))
            if self.r_prev is not None:
                check.check(beat == self.r_prev, "R beat changed before it was taken")
            self.note_first_rvalid(beat[0])
            if self.driven["s_axi_rready_i"]:
                self.r_prev = None
                self.on_r(*beat)
            else:
                self.r_prev = beat
        else:
            check.check(self.r_prev is None, "RVALID dropped before RREADY")

        # Error reports
        if self.get("err_req_valid_o"):
            self.on_err_req()
        if self.get("err_rsp_valid_o"):
            self.on_err_rsp()

        self.check_pools()

    # -------------------------------------------------------------------------
    # Model steps
    # -------------------------------------------------------------------------
    def on_accept(self, txn):
        check = self.check
        check.check(self.cycle - self.last_ar >= 2,
                    "AR accepted in cycles %d and %d" % (self.last_ar, self.cycle))
        self.last_ar = self.cycle
        txn.number = len(self.accepted)
        txn.accept_cycle = self.cycle

        # Later transactions wait at AR behind one held by a hazard
        for held in self.accepted:
            if held.error is not None or held.first_request is not None:
                continue
            for earlier in self.accepted[: held.number]:
                if earlier.error is None and conflicts(earlier, held):
                    check.check(earlier.all_arrived is not None
                                and earlier.all_arrived < self.cycle,
                                "%r accepted in cycle %d while %r waits on %r" %
                                (txn, self.cycle, held, earlier))

        self.accepted.append(txn)
        self.live_txns.append(txn)
        self.by_id[txn.id].append(txn)
        self.outstanding += 1
        check.check(self.outstanding <= RECORDS,
                    "%d reads outstanding with %d records" % (self.outstanding, RECORDS))
        if txn.error is None:
            for index in range(len(txn.cuts)):
                self.expect_req.append((txn, index))
        else:
            self.reports.append(txn)

    def on_request(self, beat):
        check = self.check
        data, last, node, msg_class, length = beat
        check.check(length == REQ_LEN, "request length %d" % length)
        check.check(msg_class == 0, "request in class %d" % msg_class)

        if self.req_part is not None:
            part = self.req_part
            self.req_part = None
            check.check(data == 0 and last == 1 and node == part.txn.node,
                        "second request beat data %#x last %d node %#x" % (data, last, node))
            self.answer(part)
            return

        check.check(last == 0, "request header with last set")
        if not self.expect_req:
            check.check(False, "request %#x with no read to send" % data)
            return
        txn, index = self.expect_req.popleft()
        tag = field(data, "tag")
        part = Part(txn, index, tag, self.cycle)
        expected = ((KIND_RD_REQ) | (part.addr << 7) | (part.len << 55) | (txn.size << 58)
                    | (part.burst << 61) | (txn.cache << 63) | (txn.prot << 67)
                    | (txn.qos << 70) | (txn.region << 74) | (txn.trace << 78))
        if (data & ~TAG_MASK) != expected:
            wrong = [name for name in REQ_FIELDS if name != "tag"
                     and field(data, name) != field(expected, name)]
            check.check(False, "%r part %d header fields %s: seen %#x expected %#x" %
                        (txn, index, wrong or ["reserved"], data & ~TAG_MASK, expected))
        else:
            check.check(True, "")
        check.check(node == txn.node, "%r sent to node %#x" % (txn, node))
        check.check(tag < TAGS and tag not in self.tag_busy,
                    "%r part %d takes tag %d, busy %s" % (txn, index, tag, sorted(self.tag_busy)))

        # Hazard wait of the first part
        if index == 0:
            txn.first_request = self.cycle
            for earlier in self.accepted[: txn.number]:
                if earlier.error is None and conflicts(earlier, txn):
                    check.check(earlier.all_arrived is not None
                                and earlier.all_arrived < self.cycle,
                                "%r left in cycle %d before the responses of %r arrived" %
                                (txn, self.cycle, earlier))

        self.tag_busy[tag] = part
        self.live_parts.append(part)
        txn.parts.append(part)
        for offset in range(part.len + 1):
            txn.beat_part.append((part, offset))
        self.req_part = part

    def note_first_rvalid(self, rid):
        if self.r_current is None:
            queue = self.by_id.get(rid)
            if queue and queue[0].first_r is None:
                queue[0].first_r = self.cycle

    def on_r(self, rid, data, resp, last, trace, idunq):
        check = self.check
        if self.r_current is None:
            queue = self.by_id.get(rid)
            if not queue:
                check.check(False, "R beat of ID %d with no read outstanding" % rid)
                return
            self.r_current = queue[0]
        txn = self.r_current
        if rid != txn.id:
            check.check(False, "R interleaves ID %d into %r" % (rid, txn))
            return

        beat = txn.r_beats
        if txn.error is not None:
            expected = (0, txn.error, txn.trace)
            check.check(txn.report_cycle is not None,
                        "%r on R before its error report" % txn)
        elif beat >= len(txn.beat_part):
            check.check(False, "%r R beat %d before its part was sent" % (txn, beat))
            return
        else:
            part, offset = txn.beat_part[beat]
            arrived = part.arrival[offset] if part.arrival else None
            check.check(arrived is not None and arrived < self.cycle,
                        "%r R beat %d before its data arrived" % (txn, beat))
            if not part.data:
                return
            expected = (part.data[offset], part.resp[offset], part.trace[offset])
        check.check((data, resp, trace) == expected,
                    "%r R beat %d data/resp/trace %#x/%d/%d expected %#x/%d/%d" %
                    ((txn, beat, data, resp, trace) + expected))
        check.check(last == int(beat == txn.beats - 1),
                    "%r R beat %d of %d with RLAST %d" % (txn, beat, txn.beats, last))
        check.check(idunq == txn.idunq, "%r RIDUNQ %d" % (txn, idunq))

        txn.r_beats += 1
        if txn.error is None and offset == part.len:
            part.freed = self.cycle
            self.tag_busy.pop(part.tag, None)
        if txn.r_beats == txn.beats or last:
            txn.done = self.cycle
            self.by_id[txn.id].popleft()
            self.outstanding -= 1
            self.r_current = None

    def on_err_req(self):
        check = self.check
        report = (self.get("err_req_kind_o"), self.get("err_req_write_o"),
                  self.get("err_req_id_o"), self.get("err_req_addr_o"))
        if not self.reports:
            check.check(False, "error report %s with no error read" % (report,))
            return
        txn = self.reports.popleft()
        txn.report_cycle = self.cycle
        kind = ERR_DECODE if txn.error == DECERR else ERR_UNSUPPORTED
        check.check(report == (kind, 0, txn.id, txn.addr),
                    "%r reported as %s" % (txn, report))
        check.check(txn.first_r is None or txn.first_r > self.cycle,
                    "%r on R in cycle %d before its report" % (txn, txn.first_r or 0))

    def on_err_rsp(self):
        check = self.check
        report = (self.get("err_rsp_kind_o"), self.get("err_rsp_write_o"),
                  self.get("err_rsp_id_o"), self.get("err_rsp_addr_o") & 0xFF)
        if not self.unmatched:
            check.check(False, "unmatched report %s for no dropped packet, cycle %d" %
                        (report, self.cycle))
            return
        tag, node = self.unmatched.popleft()
        self.dropped += 1
        check.check(report == (ERR_UNMATCHED, 0, tag, node),
                    "unmatched report %s, expected tag %d node %#x" % (report, tag, node))

    def check_pools(self):
        """In-use counts against the model, allowing one cycle either way."""
        check = self.check
        now = self.cycle
        records = self.get("records_used_o")
        tags = self.get("tags_used_o")
        check.check(records <= RECORDS and tags <= TAGS,
                    "pools over size: %d records, %d tags" % (records, tags))

        self.live_parts = [part for part in self.live_parts
                           if part.freed is None or part.freed >= now - 2]
        low = sum(1 for part in self.live_parts
                  if part.sent <= now - 1 and (part.freed is None or part.freed > now))
        high = 1 + sum(1 for part in self.live_parts
                       if part.freed is None or part.freed >= now - 1)
        check.check(low <= tags <= high, "tags in use %d, expected %d to %d, cycle %d" %
                    (tags, low, high, now))

        self.live_txns = [txn for txn in self.live_txns
                          if txn.done is None or txn.done >= now - 2]
        live = [txn for txn in self.live_txns if txn.done is None or txn.done >= now - 1]
        low = 0
        for txn in live:
            started = txn.first_request if txn.error is None else txn.report_cycle
            if started is not None and started <= now - 1 and (txn.done is None or txn.done > now):
                low += 1
        high = sum(1 for txn in live if txn.accept_cycle <= now - 1)
        check.check(low <= records <= high, "records in use %d, expected %d to %d, cycle %d" %
                    (records, low, high, now))

        if self.busy() or self.reports or self.unmatched:
            self.idle_cycles = 0
        else:
            self.idle_cycles += 1
            if self.idle_cycles == 3:
                check.check(records == 0 and tags == 0,
                            "idle with %d records and %d tags in use" % (records, tags))

    def finish(self):
        check = self.check
        check.check(not self.expect_req, "%d parts never sent" % len(self.expect_req))
        check.check(not self.reports, "%d error reads never reported" % len(self.reports))
        check.check(not self.unmatched, "%d dropped packets never reported" % len(self.unmatched))
        check.finish()


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def mesh_nodes():
    return [(z << 6) | (y << 3) | x for z in range(MZ) for y in range(MY) for x in range(MX)]


def outside_nodes():
    nodes = []
    if MX < 8:
        nodes.append(MX)
    if MY < 8:
        nodes.append(MY << 3)
    if MZ < 4:
        nodes.append(MZ << 6)
    return nodes


def random_read(rng, ident=None, node=None, page=None, burst=None, size=None, length=None,
                cache=None):
    """A legal read, within one 4 KB page."""
    if burst is None:
        bursts = [INCR, INCR, INCR]
        if length is None or length < 16:
            bursts.append(FIXED)
        if length is None or length in (1, 3, 7, 15):
            bursts.append(WRAP)
        burst = rng.choice(bursts)
    assert burst != WRAP or length in (None, 1, 3, 7, 15), "WRAP of %s beats" % length
    if size is None:
        size = rng.randrange(6)
    step = 1 << size
    if burst == WRAP:
        beats = rng.choice((2, 4, 8, 16)) if length is None else length + 1
        container = beats * step
        offset = rng.randrange(PAGE_BYTES // container) * container + rng.randrange(beats) * step
    elif burst == FIXED:
        beats = rng.randint(1, 16) if length is None else length + 1
        offset = rng.randrange(PAGE_BYTES)
        offset = offset - offset % step if rng.random() < 0.5 else min(offset, PAGE_BYTES - step)
    else:
        if length is None:
            most = PAGE_BYTES // step
            beats = rng.choice((rng.randint(1, 7), rng.randint(8, 40), rng.randint(1, min(most, 256))))
        else:
            beats = length + 1
        room = PAGE_BYTES - beats * step
        offset = rng.randrange(room + 1)
        if rng.random() < 0.7:
            offset -= offset % step
    if cache is None:
        cache = rng.choice((0x3, 0x2, 0xF, 0xB, 0x0)) if rng.random() < 0.3 else 0x3
    return Read(
        ident if ident is not None else rng.randrange(256),
        make_addr(node if node is not None else rng.choice(mesh_nodes()),
                  page if page is not None else rng.randrange(1 << 20), offset),
        beats - 1, size, burst, cache=cache, lock=rng.randrange(2),
        prot=rng.randrange(8), qos=rng.randrange(16), region=rng.randrange(16),
        trace=rng.randrange(2), idunq=rng.randrange(2))


async def setup(dut, name):
    bench = Bench(dut, name)
    await bench.start()
    await bench.cycles(8)
    return bench


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_rdind_zero_load(dut):
    bench = await setup(dut, "zero_load")
    rng = bench.rng
    for length, size, burst in ((0, 5, INCR), (6, 5, INCR), (3, 2, WRAP), (4, 0, FIXED)):
        txn = bench.issue(random_read(rng, burst=burst, size=size, length=length, cache=0x3))
        await bench.drain(200)
        part = txn.parts[0] if txn.parts else None
        bench.check.check(part is not None and txn.first_request - txn.accept_cycle == AR_TO_REQUEST,
                          "%r AR to request %s cycles, expected %d" %
                          (txn, part and txn.first_request - txn.accept_cycle, AR_TO_REQUEST))
        if part is None:
            continue
        bench.check.check(txn.first_r - part.header_cycle == HEADER_TO_RVALID,
                          "%r response header to RVALID %d cycles, expected %d" %
                          (txn, txn.first_r - part.header_cycle, HEADER_TO_RVALID))
        bench.log.info("%r: AR to request %d, header to RVALID %d", txn,
                       txn.first_request - txn.accept_cycle, txn.first_r - part.header_cycle)
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_rdind_bursts(dut):
    bench = await setup(dut, "bursts")
    rng = bench.rng
    bench.r_ready_rate = 0.7
    bench.req_ready_rate = 0.7
    bench.delay = (0, 12)
    bench.gap_rate = 0.1
    for size in range(6):
        step = 1 << size

        # WRAP at every start beat for three sizes, a few starts for the others
        for beats in (8, 16):
            starts = range(beats) if size in (0, 3, 5) else rng.sample(range(beats), 3)
            for start in starts:
                base = rng.randrange(PAGE_BYTES // (beats * step)) * beats * step
                bench.issue(Read(rng.randrange(4), make_addr(rng.choice(mesh_nodes()),
                                                             rng.randrange(64),
                                                             base + start * step),
                                 beats - 1, size, WRAP, trace=rng.randrange(2),
                                 idunq=rng.randrange(2)))
        for beats in (2, 4):
            bench.issue(random_read(rng, ident=rng.randrange(4), burst=WRAP, size=size,
                                    length=beats - 1))

        # FIXED and INCR around the part size, aligned or not
        for length in (0, 6, 7, 13, 14, 20):
            bench.issue(random_read(rng, ident=rng.randrange(4), burst=FIXED, size=size,
                                    length=min(length, 15), cache=0x3))
            bench.issue(random_read(rng, ident=rng.randrange(4), burst=INCR, size=size,
                                    length=length, cache=0x3))
        await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_rdind_long_bursts(dut):
    bench = await setup(dut, "long_bursts")
    rng = bench.rng
    bench.r_ready_rate = 0.8
    bench.delay = (0, 30)
    bench.gap_rate = 0.05
    for index in range(6):
        bench.issue(random_read(rng, ident=index % 2, burst=INCR, size=rng.randrange(5),
                                length=255, cache=0x3))
        bench.issue(random_read(rng, ident=index % 2, length=rng.randrange(7), burst=INCR,
                                cache=0x3))
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_rdind_id_order(dut):
    bench = await setup(dut, "id_order")
    rng = bench.rng
    bench.r_ready_rate = 0.6
    bench.req_ready_rate = 0.8
    bench.delay = (0, 60)
    bench.gap_rate = 0.1
    nodes = rng.sample(mesh_nodes(), min(4, len(mesh_nodes())))
    for _ in range(60):
        # Different pages of several nodes, all modifiable, so none waits
        bench.issue(random_read(rng, ident=rng.choice((5, 5, 5, 9)), node=rng.choice(nodes),
                                cache=0x3))
    await bench.drain()
    bench.finish()


async def hazard_case(bench, first, second, conflict, other=None):
    """Holds the first read's responses, then checks when the second leaves."""
    bench.hold = {first}
    bench.issue(first)
    bench.issue(second)
    if other is not None:
        bench.issue(other)
    await bench.wait_for(lambda: len(first.parts) == len(first.cuts), 500, "first read sent")
    if conflict:
        await bench.cycles(40)
        bench.check.check(second.first_request is None, "%r left while %r was held" %
                          (second, first))
        if other is not None:
            bench.check.check(other.accept_cycle is None,
                              "%r accepted behind a held hazard" % other)
    elif len(first.cuts) >= TAGS:
        # Every tag holds data of the held read, so the second waits for a tag
        await bench.cycles(40)
        bench.check.check(second.first_request is None, "%r took a tag while every tag "
                          "held data of %r" % (second, first))
    else:
        await bench.wait_for(lambda: second.first_request is not None, 60,
                             "%r to leave while %r is held" % (second, first))
    bench.hold = set()
    await bench.drain()
    if conflict:
        wait = second.first_request - first.all_arrived
        bench.log.info("%r left %d cycles after the last response of %r", second, wait, first)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rdind_hazard(dut):
    bench = await setup(dut, "hazard")
    rng = bench.rng

    # Gaps inside response packets put the last beat well after the header
    bench.gap_rate = 0.5
    node, other_node = rng.sample(mesh_nodes(), 2)
    cases = (
        # (first cache, second cache, same page, same node, same ID, conflict)
        (0x0, 0x3, False, True, True, True),
        (0x3, 0x0, False, True, True, True),
        (0x3, 0x3, True, True, True, True),
        (0x2, 0x2, True, True, True, True),
        (0x3, 0x3, False, True, True, False),
        (0x0, 0x0, True, False, True, False),
        (0x0, 0x0, True, True, False, False),
    )
    for first_cache, second_cache, same_page, same_node, same_id, conflict in cases:
        for burst in (INCR, WRAP, FIXED):
            page = rng.randrange(1 << 16)
            lengths = (1, 3) if burst == WRAP else (0, 3, 6)
            if first_cache & 2 and burst != WRAP:
                lengths += (13,)
            first = random_read(rng, ident=3, node=node, page=page, burst=burst,
                                length=rng.choice(lengths), cache=first_cache)
            second = random_read(rng, ident=3 if same_id else 4,
                                 node=node if same_node else other_node,
                                 page=page if same_page else page + 1,
                                 length=rng.choice((0, 3, 20)) if second_cache & 2 else 1,
                                 cache=second_cache)
            other = random_read(rng, ident=7, node=other_node, cache=0x3) if conflict else None
            await hazard_case(bench, first, second, conflict, other)

    # Conflicting reads on consecutive AR cycles, the first answered late
    bench.delay = (30, 40)
    for _ in range(6):
        page = rng.randrange(1 << 16)
        bench.issue(random_read(rng, ident=2, node=node, page=page, cache=0x3))
        bench.issue(random_read(rng, ident=2, node=node, page=page, cache=0x3))
        await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rdind_errors(dut):
    bench = await setup(dut, "errors")
    rng = bench.rng
    bench.r_ready_rate = 0.7
    bench.delay = (0, 25)
    outside = outside_nodes()
    assert outside, "the run's mesh leaves no node field outside it"
    sent_before = 0
    for round_index in range(12):
        ident = rng.randrange(3)
        for _ in range(6):
            choice = rng.randrange(5)
            if choice == 0:
                txn = random_read(rng, ident=ident, node=rng.choice(outside))
            elif choice == 1:
                txn = random_read(rng, ident=ident, cache=rng.choice((0x0, 0x1, 0x5, 0x9)),
                                  burst=rng.choice((INCR, FIXED, WRAP)),
                                  length=rng.choice((7, 15)))
            elif choice == 2:
                # DECERR is checked ahead of SLVERR
                txn = random_read(rng, ident=ident, node=rng.choice(outside), cache=0x0,
                                  burst=INCR, length=rng.randint(7, 60), size=0)
            else:
                txn = random_read(rng, ident=ident, cache=rng.choice((0x3, 0x0)),
                                  length=rng.randrange(7))
            bench.issue(txn)
        await bench.drain()
    # A same-ID read to the node and page of an SLVERR read must still complete
    bench.r_ready_rate = 1.0
    node = rng.choice(mesh_nodes())
    for length in (0, 6, 20):
        bench.issue(random_read(rng, ident=6, node=node, page=3, burst=INCR, length=15,
                                cache=0x0))
        after = bench.issue(random_read(rng, ident=6, node=node, page=3, burst=INCR,
                                        length=length, cache=0x3))
        await bench.drain(2000)
        bench.log.info("%r after an SLVERR read: accepted in cycle %d, first request in "
                       "cycle %s", after, after.accept_cycle, after.first_request)
    errors = [txn for txn in bench.accepted if txn.error is not None]
    bench.check.check(any(txn.error == DECERR for txn in errors)
                      and any(txn.error == SLVERR for txn in errors),
                      "the stimulus held no DECERR or no SLVERR read")
    bench.check.check(all(not txn.parts for txn in errors), "an error read was injected")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rdind_pools(dut):
    bench = await setup(dut, "pools")
    rng = bench.rng
    node = rng.choice(mesh_nodes())

    # Every record taken, with parts enough for exactly every tag
    parts = TAGS // RECORDS
    reads = [random_read(rng, ident=index % 3, node=node, page=1000 + index, burst=INCR,
                         length=rng.randint(PART_BEATS * (parts - 1), PART_BEATS * parts - 1),
                         cache=0x3) for index in range(RECORDS + 3)]
    bench.hold = set(reads)
    for txn in reads:
        bench.issue(txn)
    await bench.cycles(150)
    records = bench.get("records_used_o")
    tags = bench.get("tags_used_o")
    accepted = len(bench.accepted)
    bench.log.info("records held: %d accepted, %d records, %d tags", accepted, records, tags)
    bench.check.check(accepted == RECORDS, "%d reads accepted with %d records" % (accepted, RECORDS))
    bench.check.check(records == RECORDS, "records in use %d, expected %d" % (records, RECORDS))
    bench.check.check(tags == RECORDS * parts, "tags in use %d, expected %d" %
                      (tags, RECORDS * parts))
    bench.hold = set()
    await bench.drain()

    # Every tag taken by one long read
    long_read = random_read(rng, ident=1, node=node, burst=INCR, size=2, length=255, cache=0x3)
    bench.hold = {long_read}
    bench.issue(long_read)
    await bench.cycles(150)
    records = bench.get("records_used_o")
    tags = bench.get("tags_used_o")
    bench.log.info("tags held: %d parts sent, %d records, %d tags", len(long_read.parts),
                   records, tags)
    bench.check.check(len(long_read.parts) == TAGS, "%d parts sent with %d tags" %
                      (len(long_read.parts), TAGS))
    bench.check.check(records == 1 and tags == TAGS, "%d records and %d tags in use, expected 1 "
                      "and %d" % (records, tags, TAGS))
    bench.hold = set()
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_rdind_random(dut):
    bench = await setup(dut, "random")
    rng = bench.rng
    nodes = rng.sample(mesh_nodes(), min(3, len(mesh_nodes())))
    outside = outside_nodes()
    for phase in range(4):
        bench.ar_rate = rng.choice((1.0, 0.5, 0.2))
        bench.r_ready_rate = rng.choice((1.0, 0.7, 0.3))
        bench.req_ready_rate = rng.choice((1.0, 0.6, 0.3))
        bench.delay = rng.choice(((0, 4), (0, 40), (10, 80)))
        bench.gap_rate = rng.choice((0.0, 0.1, 0.3))
        for _ in range(40):
            node = rng.choice(outside) if outside and rng.random() < 0.05 else rng.choice(nodes)
            bench.issue(random_read(rng, ident=rng.randrange(6), node=node,
                                    page=rng.randrange(3)))
        await bench.drain(40000)
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_rdind_reset(dut):
    bench = await setup(dut, "reset")
    rng = bench.rng
    bench.r_ready_rate = 0.6
    bench.delay = (0, 20)
    for round_index in range(5):
        for _ in range(20):
            bench.issue(random_read(rng, ident=rng.randrange(4)))
        await bench.cycles(rng.randint(20, 200))
        bench.reset(rng.randint(1, 4))
        await bench.wait_for(lambda: bench.in_reset == 0, 10, "reset")

        # A read offered in the first cycle after reset, taken in the second
        first = bench.issue(random_read(rng, ident=rng.randrange(4), length=rng.randrange(7),
                                        cache=0x3))
        bench.ar_rate = 1.0
        for _ in range(8):
            bench.issue(random_read(rng, ident=rng.randrange(4)))
        await bench.drain()
        bench.check.check(first.done is not None, "%r after reset did not complete" % first)
        bench.check.check(getattr(first, "offer_cycle", None) == bench.release_cycle,
                          "round %d: %r offered in cycle %s, not in the first after reset (%d)"
                          % (round_index, first, getattr(first, "offer_cycle", None),
                             bench.release_cycle))
        bench.check.check(getattr(first, "accept_cycle", None) == bench.release_cycle + 1,
                          "round %d: %r offered in cycle %d, the first after reset, taken in "
                          "cycle %s, expected %d" % (round_index, first, bench.release_cycle,
                                                     getattr(first, "accept_cycle", None),
                                                     bench.release_cycle + 1))

    # ARREADY is low in the first cycle after every reset
    for cycle, arready in bench.first_cycles:
        bench.check.check(arready == 0, "cycle %d, the first after reset: ARREADY high" % cycle)
    bench.check.check(len(bench.first_cycles) == 6, "%d reset releases seen, expected 6"
                      % len(bench.first_cycles))
    bench.finish()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_rdind_model_cases(dut):
    bench = await setup(dut, "model_cases")
    rng = bench.rng
    node, other_node = rng.sample(mesh_nodes(), 2)

    # One ID mixing short and long reads to two nodes, records reused
    bench.delay = (0, 30)
    for index in range(24):
        bench.issue(random_read(rng, ident=1, node=(node, other_node)[index % 2],
                                page=index, burst=INCR,
                                length=rng.choice((0, 3, 9, 13, 30)), cache=0x3))
    await bench.drain()

    # A short read answered late, then long reads of one ID and of two IDs
    for idents in ((1, 1, 1), (1, 2, 1)):
        first = bench.issue(random_read(rng, ident=1, node=node, page=7, burst=INCR, length=0,
                                        cache=0x0))
        bench.hold = {first}
        for ident in idents:
            bench.issue(random_read(rng, ident=ident, node=other_node, page=rng.randrange(64),
                                    burst=INCR, length=rng.randint(20, 60), cache=0x3))
        await bench.cycles(80)
        bench.hold = set()
        await bench.drain()

    # A same-ID read offered at each cycle around the previous one's RLAST
    bench.delay = (0, 0)
    for same_page in (False, True):
        for offset in range(6, 22):
            first = bench.issue(random_read(rng, ident=4, node=node, page=20, burst=INCR,
                                            length=2, cache=0x3))
            second = bench.issue(random_read(rng, ident=4, node=node,
                                             page=20 if same_page else 21, burst=INCR,
                                             length=1, cache=0x3),
                                 not_before=bench.cycle + 1 + offset)
            await bench.drain()
            bench.log.info("second read accepted %d cycles after the first one's RLAST",
                           second.accept_cycle - first.done)
    bench.finish()


# -----------------------------------------------------------------------------
# Dropped responses, run with the unmatched-response assertion off
# -----------------------------------------------------------------------------
def bad_packet(tag, node, length, kind=KIND_RD_RSP, data_beats=None):
    beats = length + 1 if data_beats is None else data_beats
    header = response_header(tag, length, [0] * PART_BEATS, [0] * PART_BEATS, kind)
    packet = [(header, int(beats == 0), node, 1)]
    packet += [(index + 1, int(index == beats - 1), node, 1) for index in range(beats)]
    return packet


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rdunm_drop(dut):
    bench = await setup(dut, "drop")
    rng = bench.rng
    bench.delay = (0, 10)
    for round_index in range(8):
        node = rng.choice(mesh_nodes())
        txn = random_read(rng, ident=rng.randrange(4), node=node, length=rng.choice((3, 6, 20)),
                          burst=INCR, cache=0x3)
        bench.hold = {txn}
        bench.issue(txn)
        await bench.wait_for(lambda: len(txn.parts) == len(txn.cuts), 300, "read sent")
        await bench.cycles(4)
        part = txn.parts[0]
        busy = set(bench.tag_busy)
        free = [tag for tag in range(32) if tag not in busy]
        source = rng.randrange(256)

        # Each packet below is dropped and reported
        packets = [
            (rng.choice(free), bad_packet(rng.choice(free), source, 2)),
            (part.tag, bad_packet(part.tag, source, part.len, kind=KIND_RD_REQ)),
            (part.tag, bad_packet(part.tag, source, part.len, kind=KIND_WR_REQ)),
            (part.tag, bad_packet(part.tag, source, (part.len + 1) % PART_BEATS)),
            (part.tag, bad_packet(part.tag, source, part.len, data_beats=0)),
        ]
        for tag, packet in packets:
            header_tag = (packet[0][0] >> 2) & 0x1F
            entry = bench.inject(packet, expect=(header_tag, source))
            await bench.wait_for(lambda: bench.delivered(entry), 100, "bad packet delivered")
            await bench.cycles(6)
        bench.check.check(txn.r_beats == 0, "%r gave R from a dropped packet" % txn)
        bench.hold = set()
        await bench.wait_for(lambda: part.header_cycle is not None, 200, "real response")
        await bench.drain()

        # A second header for a tag whose header has arrived
        again = random_read(rng, ident=1, node=node, length=3, burst=INCR, cache=0x3)
        bench.issue(again)
        bench.r_ready_rate = 0.0
        await bench.wait_for(lambda: again.parts and again.parts[0].all_arrived is not None,
                             300, "response to the second read")
        part = again.parts[0]
        entry = bench.inject(bad_packet(part.tag, source, part.len), expect=(part.tag, source))
        await bench.wait_for(lambda: bench.delivered(entry), 100, "duplicate delivered")
        await bench.cycles(6)
        bench.r_ready_rate = 0.8
        await bench.drain()
    bench.log.info("%d dropped packets reported", bench.dropped)
    bench.check.check(bench.dropped == 8 * 6, "%d dropped packets reported" % bench.dropped)
    bench.finish()

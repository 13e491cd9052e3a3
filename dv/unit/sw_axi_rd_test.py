# =============================================================================
# sw_axi_rd_test.py : unit tests of the AXI5 NI read path
# =============================================================================

import collections

import cocotb
from cocotb.triggers import FallingEdge, Timer

from unit_common import make_rng, read_int, run_params, start_clock_and_reset

# -----------------------------------------------------------------------------
# Constants of the datasheet
# -----------------------------------------------------------------------------
RD_PART_BEATS = 7
NODE_LSB = 40
FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
KIND_RD_REQ, KIND_WR_REQ, KIND_RD_RSP, KIND_WR_RSP = 0, 1, 2, 3
ERR_DECODE, ERR_UNSUPPORTED, ERR_UNMATCHED = 1, 2, 3
MASK64 = (1 << 64) - 1

# Zero-load cycle counts of the unit datasheet
AR_TO_REQUEST = 3
HEAD_TO_R = 5

WATCHDOG = 200000


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def coord(x, y, z):
    return (z << 6) | (y << 3) | x


def address(node, offset):
    return (node << NODE_LSB) | offset


def parse_request(word):
    return {
        "kind": field(word, 0, 2),
        "tag": field(word, 2, 5),
        "addr": field(word, 7, 48),
        "len": field(word, 55, 3),
        "size": field(word, 58, 3),
        "burst": field(word, 61, 2),
        "cache": field(word, 63, 4),
        "prot": field(word, 67, 3),
        "qos": field(word, 70, 4),
        "region": field(word, 74, 4),
        "trace": field(word, 78, 1),
        "rest": word >> 79,
    }


def response_header(tag, length, resps, traces, kind=KIND_RD_RSP):
    word = kind | (tag << 2) | (length << 7)
    for index, resp in enumerate(resps):
        word |= resp << (10 + 2 * index)
    for index, trace in enumerate(traces):
        word |= trace << (24 + index)
    return word


# -----------------------------------------------------------------------------
# Reference: AXI beat addresses and cutting
# -----------------------------------------------------------------------------
def beat_addresses(addr, beats, size, burst):
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == FIXED:
        return [addr] * beats
    if burst == INCR:
        return [addr] + [aligned + index * step for index in range(1, beats)]
    wrap = beats * step
    lower = addr & ~(wrap - 1)
    return [lower + ((addr - lower + index * step) % wrap) for index in range(beats)]


def expected_parts(addr, length, size, burst):
    """(address, beats, burst) of every sub-read, in order."""
    beats = length + 1
    if beats <= RD_PART_BEATS:
        return [(addr, beats, burst)]
    if burst == FIXED:
        return [(addr, min(RD_PART_BEATS, beats - k), FIXED) for k in range(0, beats, RD_PART_BEATS)]
    addresses = beat_addresses(addr, beats, size, burst)
    if burst == INCR:
        return [
            (addresses[k], min(RD_PART_BEATS, beats - k), INCR)
            for k in range(0, beats, RD_PART_BEATS)
        ]
    step = 1 << size
    upper = (addr & ~(beats * step - 1)) + beats * step
    parts = []
    start = 0
    count = 0
    for index, beat in enumerate(addresses):
        count += 1
        if count == RD_PART_BEATS or beat + step == upper or index == beats - 1:
            parts.append((addresses[start], count, INCR))
            start = index + 1
            count = 0
    return parts


# Memory contents and per-beat responses as functions of the beat address
def beat_data(addr):
    x = (addr * 0x9E3779B97F4A7C15 + 0x2545F4914F6CDD1D) & MASK64
    word = 0
    for index in range(4):
        x = ((x ^ (x >> 29)) * 0xBF58476D1CE4E5B9) & MASK64
        x ^= x >> 32
        word |= x << (64 * index)
    return word


def beat_resp(addr):
    return SLVERR if ((addr * 2654435761) >> 5) % 13 == 0 else OKAY


def beat_trace(addr):
    return ((addr * 40503) >> 3) & 1


def in_mesh(node, mesh):
    x, y, z = node & 7, (node >> 3) & 7, node >> 6
    return x < mesh[0] and y < mesh[1] and z < mesh[2]


# -----------------------------------------------------------------------------
# Cycle-based environment
# -----------------------------------------------------------------------------
class ReadEnv:
    """Drives AR, sinks request packets, answers them as completers would and
    checks R. Every output is sampled at the falling edge, where the inputs of
    the next rising edge are also driven; no handshake output of the unit
    depends on an input in the same cycle."""

    def __init__(self, dut, rng):
        params = run_params()
        self.dut = dut
        self.rng = rng
        self.mesh = (params.get("MX", 4), params.get("MY", 4), params.get("MZ", 4))
        self.records = params.get("RD_RECORDS", 16)
        self.tags = params.get("RD_TAGS", 32)
        self.cycle = 0
        self.ar_queue = collections.deque()
        self.ar_current = None
        self.accepted = []
        self.expect = collections.defaultdict(collections.deque)
        self.request_beat = None
        self.requests = []
        self.waiting = []
        self.stream = collections.deque()
        self.r_current = None
        self.completed = []
        self.err_req = []
        self.err_rsp = []
        self.first_req_valid = None
        self.first_rvalid = None
        self.first_head_cycle = None
        self.r_beats = 0
        self.r_window = []
        self.same_cycle = []
        # Knobs
        self.req_ready_prob = 1.0
        self.r_ready_prob = 1.0
        self.gap_prob = 0.0
        self.delay = (0, 0)
        self.reorder = False
        self.hold = None

    # Stimulus ---------------------------------------------------------------
    def read(self, rid, addr, length, size, burst, cache=0x3, prot=0, qos=0, region=0, trace=0,
             idunq=0, at=0):
        self.ar_queue.append(
            {
                "at": at,
                "id": rid,
                "addr": addr,
                "len": length,
                "size": size,
                "burst": burst,
                "cache": cache,
                "prot": prot,
                "qos": qos,
                "region": region,
                "trace": trace,
                "idunq": idunq,
            }
        )

    def idle(self):
        return (
            not self.ar_queue
            and self.ar_current is None
            and not any(self.expect.values())
            and self.r_current is None
        )

    async def run_until(self, predicate, limit=WATCHDOG):
        start = self.cycle
        while not predicate():
            await self.step()
            assert self.cycle - start < limit, "watchdog: no progress after %d cycles" % limit

    async def drain(self, limit=WATCHDOG):
        await self.run_until(self.idle, limit)
        for _ in range(8):
            await self.step()
        assert read_int(self.dut.records_used) == 0, "records left in use"
        assert read_int(self.dut.tags_used) == 0, "tags left in use"

    # One cycle ------------------------------------------------------------------
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle_work()

    def cycle_work(self):
        self.cycle += 1
        self.step_errors()
        self.step_ar()
        self.step_requests()
        self.step_responses()
        self.step_r()

    def step_errors(self):
        dut = self.dut
        # Record allocated in the cycle of an RLAST handshake
        if read_int(dut.u_dut.rec_alloc_valid) and read_int(dut.u_dut.rec_free_valid):
            self.same_cycle.append((self.cycle, read_int(dut.s_axi_arid)))
        if read_int(dut.err_req_valid):
            assert read_int(dut.err_write) == 0
            self.err_req.append(
                (read_int(dut.err_req_kind), read_int(dut.err_req_id), read_int(dut.err_req_addr))
            )
        if read_int(dut.err_rsp_valid):
            assert read_int(dut.err_write) == 0
            self.err_rsp.append(
                (read_int(dut.err_rsp_kind), read_int(dut.err_rsp_id), read_int(dut.err_rsp_addr))
            )

    def step_ar(self):
        dut = self.dut
        if self.ar_current is None and self.ar_queue and self.ar_queue[0]["at"] <= self.cycle:
            self.ar_current = self.ar_queue.popleft()
        ar = self.ar_current
        if ar is None:
            dut.s_axi_arvalid.value = 0
            return
        dut.s_axi_arvalid.value = 1
        dut.s_axi_arid.value = ar["id"]
        dut.s_axi_araddr.value = ar["addr"]
        dut.s_axi_arlen.value = ar["len"]
        dut.s_axi_arsize.value = ar["size"]
        dut.s_axi_arburst.value = ar["burst"]
        dut.s_axi_arlock.value = 0
        dut.s_axi_arcache.value = ar["cache"]
        dut.s_axi_arprot.value = ar["prot"]
        dut.s_axi_arqos.value = ar["qos"]
        dut.s_axi_arregion.value = ar["region"]
        dut.s_axi_artrace.value = ar["trace"]
        dut.s_axi_aridunq.value = ar["idunq"]
        if read_int(dut.s_axi_arready):
            self.accept(ar)
            self.ar_current = None

    def accept(self, ar):
        ar = dict(ar)
        ar["cycle"] = self.cycle
        beats = ar["len"] + 1
        node = (ar["addr"] >> NODE_LSB) & 0xFF
        ar["node"] = node
        if not in_mesh(node, self.mesh):
            ar["error"] = DECERR
        elif not (ar["cache"] & 2) and beats > RD_PART_BEATS:
            ar["error"] = SLVERR
        else:
            ar["error"] = None
        ar["beats"] = beat_addresses(ar["addr"], beats, ar["size"], ar["burst"])
        ar["parts"] = [] if ar["error"] else expected_parts(ar["addr"], ar["len"], ar["size"], ar["burst"])
        self.accepted.append(ar)
        self.expect[ar["id"]].append(ar)

    def step_requests(self):
        dut = self.dut
        ready = 1 if self.rng.random() < self.req_ready_prob else 0
        dut.req_ready.value = ready
        valid = read_int(dut.req_valid)
        if valid and self.first_req_valid is None:
            self.first_req_valid = self.cycle
        if not (valid and ready):
            return
        data = read_int(dut.req_data)
        last = read_int(dut.req_last)
        node = read_int(dut.req_node)
        assert read_int(dut.req_class) == 0, "request packet not in class 0"
        assert read_int(dut.req_len) == 2, "read request length not 2"
        if self.request_beat is None:
            assert not last, "request packet of one beat"
            self.request_beat = (data, node, self.cycle)
            return
        header, header_node, start = self.request_beat
        self.request_beat = None
        assert last, "read request longer than two beats"
        assert data == 0, "second request beat not zero"
        assert node == header_node, "destination changed within a packet"
        request = parse_request(header)
        request["node"] = node
        request["cycle"] = start
        assert request["kind"] == KIND_RD_REQ, "request kind %d" % request["kind"]
        assert request["rest"] == 0, "reserved request bits set"
        assert node == (request["addr"] >> NODE_LSB) & 0xFF, "destination is not the address's node"
        self.requests.append(request)
        low, high = self.delay
        request["due"] = self.cycle + self.rng.randint(low, high)
        self.waiting.append(request)

    def response_beats(self, request):
        beats = request["len"] + 1
        addresses = beat_addresses(request["addr"], beats, request["size"], request["burst"])
        header = response_header(
            request["tag"],
            request["len"],
            [beat_resp(a) for a in addresses],
            [beat_trace(a) for a in addresses],
        )
        return [(header, 0, True)] + [
            (beat_data(a), int(index == beats - 1), False) for index, a in enumerate(addresses)
        ]

    def pick_response(self):
        ready = [
            r
            for r in self.waiting
            if r["due"] <= self.cycle and (self.hold is None or not self.hold(r, self))
        ]
        if not ready:
            return None
        request = self.rng.choice(ready) if self.reorder else ready[0]
        self.waiting.remove(request)
        request["answered"] = self.cycle
        return request

    def inject(self, beats, node):
        """Queue a hand-made response packet (list of (data, last))."""
        self.stream.extend((data, last, index == 0, node) for index, (data, last) in enumerate(beats))

    def step_responses(self):
        dut = self.dut
        if not self.stream:
            request = self.pick_response()
            if request is not None:
                for data, last, head in self.response_beats(request):
                    self.stream.append((data, last, head, request["node"]))
        send = bool(self.stream)
        if send and not self.stream[0][2] and self.rng.random() < self.gap_prob:
            send = False
        if not send:
            dut.rsp_valid.value = 0
            return
        data, last, head, node = self.stream.popleft()
        if head and self.first_head_cycle is None:
            self.first_head_cycle = self.cycle
        dut.rsp_valid.value = 1
        dut.rsp_data.value = data
        dut.rsp_last.value = last
        dut.rsp_node.value = node

    def step_r(self):
        dut = self.dut
        ready = 1 if self.rng.random() < self.r_ready_prob else 0
        dut.s_axi_rready.value = ready
        valid = read_int(dut.s_axi_rvalid)
        if valid and self.first_rvalid is None:
            self.first_rvalid = self.cycle
        if not (valid and ready):
            return
        self.r_beats += 1
        self.r_window.append(self.cycle)
        rid = read_int(dut.s_axi_rid)
        if self.r_current is None:
            assert self.expect[rid], "R beat of ID %d with nothing outstanding" % rid
            self.r_current = [self.expect[rid].popleft(), 0]
        ar, index = self.r_current
        assert rid == ar["id"], "R interleaved: ID %d inside a burst of ID %d" % (rid, ar["id"])
        beats = ar["len"] + 1
        last = read_int(dut.s_axi_rlast)
        assert last == int(index == beats - 1), "RLAST %d at beat %d of %d" % (last, index, beats)
        assert read_int(dut.s_axi_ridunq) == ar["idunq"], "RIDUNQ differs from ARIDUNQ"
        data = read_int(dut.s_axi_rdata)
        resp = read_int(dut.s_axi_rresp)
        trace = read_int(dut.s_axi_rtrace)
        if ar["error"] is not None:
            assert data == 0, "data of a locally answered read not zero"
            assert resp == ar["error"], "RRESP %d, expected %d" % (resp, ar["error"])
            assert trace == ar["trace"], "RTRACE of a locally answered read"
        else:
            beat = ar["beats"][index]
            assert data == beat_data(beat), "RDATA of beat %d of %s" % (index, describe(ar))
            assert resp == beat_resp(beat), "RRESP of beat %d of %s" % (index, describe(ar))
            assert trace == beat_trace(beat), "RTRACE of beat %d" % index
        self.r_current[1] += 1
        if last:
            ar["done"] = self.cycle
            self.completed.append(ar)
            self.r_current = None


def describe(ar):
    return "ID %d addr 0x%x len %d size %d burst %d" % (
        ar["id"],
        ar["addr"],
        ar["len"],
        ar["size"],
        ar["burst"],
    )


async def start(dut, name):
    for signal in ("s_axi_arvalid", "s_axi_rready", "req_ready", "rsp_valid"):
        getattr(dut, signal).value = 0
    for signal in (
        "s_axi_arid",
        "s_axi_araddr",
        "s_axi_arlen",
        "s_axi_arsize",
        "s_axi_arburst",
        "s_axi_arlock",
        "s_axi_arcache",
        "s_axi_arprot",
        "s_axi_arqos",
        "s_axi_arregion",
        "s_axi_artrace",
        "s_axi_aridunq",
        "rsp_data",
        "rsp_last",
        "rsp_node",
    ):
        getattr(dut, signal).value = 0
    await start_clock_and_reset(dut)
    return ReadEnv(dut, make_rng(name))


def part_key(request):
    return (request["addr"], request["len"] + 1, request["burst"], request["size"])


def check_parts(env, ars, requests):
    """Every sub-read of the given transactions left once, with their fields."""
    expected = collections.Counter()
    for ar in ars:
        for addr, beats, burst in ar["parts"]:
            expected[(addr, beats, burst, ar["size"])] += 1
    seen = collections.Counter(part_key(r) for r in requests)
    assert seen == expected, "sub-reads differ: missing %s, extra %s" % (
        dict(expected - seen),
        dict(seen - expected),
    )


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_latency(dut):
    """Zero-load cycles from AR to the request and from the response head to R."""
    env = await start(dut, "latency")
    node = coord(1, 2, 0)
    env.read(3, address(node, 0x100), 3, 5, INCR)
    await env.run_until(lambda: env.accepted)
    ar_cycle = env.accepted[0]["cycle"]
    await env.drain()
    request_delay = env.first_req_valid - ar_cycle
    r_delay = env.first_rvalid - env.first_head_cycle
    dut._log.info("AR handshake to request valid: %d cycles", request_delay)
    dut._log.info("response head to RVALID: %d cycles", r_delay)
    assert request_delay == AR_TO_REQUEST, "AR to request %d, datasheet %d" % (
        request_delay,
        AR_TO_REQUEST,
    )
    assert r_delay == HEAD_TO_R, "response head to R %d, datasheet %d" % (r_delay, HEAD_TO_R)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_cut(dut):
    """Directed cutting of INCR, WRAP and FIXED reads at every size."""
    env = await start(dut, "cut")
    node = coord(2, 1, 3)
    cases = []
    for size in range(6):
        step = 1 << size
        for length in (0, 1, 5, 6, 7, 8, 13, 14, 15, 20, 63):
            if (length + 1) * step <= 4096:
                cases.append((0x40 + 3 * step, length, size, INCR))
        cases.append((0x0, 0, size, INCR))
        # Unaligned start of INCR
        cases.append((0x203, 9, size, INCR))
        for length in (1, 3, 7, 15):
            wrap = (length + 1) * step
            for offset in sorted({0, 1, length // 2, length - 1, length}):
                cases.append((0x800 + wrap * 2 + offset * step, length, size, WRAP))
        for length in (0, 6, 7, 8, 15, 16, 30):
            cases.append((0x600 + step, length, size, FIXED))
    # Longest bursts: 256 narrow beats, and 128 full beats to the end of a page
    cases.append((0x0, 255, 0, INCR))
    cases.append((0x005, 255, 2, INCR))
    cases.append((0x000, 127, 5, INCR))
    cases.append((0x100, 255, 3, FIXED))
    for index, (offset, length, size, burst) in enumerate(cases):
        env.read(index % 5, address(node, 0x3000 + offset), length, size, burst,
                 prot=index % 8, qos=index % 16, region=(index * 3) % 16, trace=index & 1,
                 idunq=(index >> 1) & 1)
        first = len(env.requests)
        await env.drain()
        ar = env.accepted[-1]
        got = [(r["addr"], r["len"] + 1, r["burst"]) for r in env.requests[first:]]
        assert got == ar["parts"], "cut of %s: got %s, expected %s" % (describe(ar), got, ar["parts"])
        for request in env.requests[first:]:
            assert request["size"] == size
            assert request["cache"] == ar["cache"]
            assert request["prot"] == ar["prot"]
            assert request["qos"] == ar["qos"]
            assert request["region"] == ar["region"]
            assert request["trace"] == ar["trace"]
            assert request["node"] == node
    assert len(env.completed) == len(cases)
    dut._log.info("%d transactions, %d sub-reads", len(cases), len(env.requests))


async def random_traffic_start(dut, name, count=60, ids=(0, 1, 2), lengths=(0, 7, 15, 30),
                               ready_prob=0.7):
    env = await start(dut, name)
    env.req_ready_prob = ready_prob
    env.r_ready_prob = ready_prob
    env.gap_prob = 0.2
    env.delay = (0, 40)
    env.reorder = True
    add_random_reads(env, count, ids, lengths)
    return env


async def random_traffic(dut, name, count, ids, lengths, ready_prob=0.7):
    env = await random_traffic_start(dut, name, count, ids, lengths, ready_prob)
    await env.drain()
    check_parts(env, env.accepted, env.requests)
    assert len(env.completed) == count
    return env


def add_random_reads(env, count, ids, lengths):
    rng = env.rng
    nodes = [coord(x, y, z) for x in range(2) for y in range(2) for z in range(2)]
    for _ in range(count):
        burst = rng.choice((INCR, INCR, WRAP, FIXED))
        size = rng.randrange(6)
        if burst == WRAP:
            length = rng.choice((1, 3, 7, 15))
        else:
            length = rng.choice(lengths)
        span = (length + 1) << size
        while span > 4096:
            size -= 1
            span = (length + 1) << size
        base = rng.randrange(0, 4096 - span + 1) & ~((1 << size) - 1)
        if burst == WRAP:
            base = rng.randrange(0, 4096 // span) * span + rng.randrange(length + 1) * (1 << size)
        elif burst == INCR and rng.random() < 0.3:
            base = min(base + rng.randrange(1 << size), 4096 - span)
        page = rng.randrange(4) << 12
        env.read(rng.choice(ids), address(rng.choice(nodes), page + base), length, size, burst,
                 trace=rng.randrange(2), idunq=rng.randrange(2))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_out_of_order(dut):
    """Responses returned in random order with gaps and back-pressure on R."""
    env = await random_traffic(dut, "out_of_order", 300, ids=(0, 1, 2, 3, 200),
                               lengths=(0, 3, 6, 7, 8, 15, 16, 40))
    late = sum(
        1
        for a, b in zip(env.requests, env.requests[1:])
        if a.get("answered", 0) > b.get("answered", 0)
    )
    dut._log.info("%d sub-reads, %d answered after a younger one", len(env.requests), late)
    assert late > 0, "no response came back out of order"


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_long_bursts(dut):
    """Bursts longer than the tag pool complete by reusing their tags."""
    env = await random_traffic(dut, "long_bursts", 12, ids=(0, 1), lengths=(255, 200, 100))
    dut._log.info("%d sub-reads", len(env.requests))


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_errors(dut):
    """DECERR and SLVERR are answered locally, in order with the same ID."""
    env = await start(dut, "errors")
    env.delay = (20, 20)
    good = address(coord(1, 1, 1), 0x2000)
    outside = address(coord(5, 0, 0), 0x80)
    env.read(7, good, 15, 5, INCR)
    env.read(7, outside, 3, 2, INCR, trace=1)
    env.read(7, good + 0x400, 9, 5, INCR, cache=0x0)
    env.read(7, good + 0x800, 6, 5, INCR, cache=0x0)
    env.read(9, outside, 0, 0, FIXED, cache=0x0)
    await env.drain()
    order7 = [a["addr"] for a in env.completed if a["id"] == 7]
    assert order7 == [good, outside, good + 0x400, good + 0x800], "order of ID 7 broken"
    assert env.err_req == [
        (ERR_DECODE, 7, outside),
        (ERR_UNSUPPORTED, 7, good + 0x400),
        (ERR_DECODE, 9, outside),
    ], env.err_req
    check_parts(env, env.accepted, env.requests)
    assert all(r["node"] == coord(1, 1, 1) for r in env.requests)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_hazard(dut):
    """Same-ID device reads and same-page reads wait for the earlier response."""
    env = await start(dut, "hazard")
    env.delay = (5, 5)
    node = coord(1, 0, 1)
    other = coord(0, 1, 1)
    held = {"until": 0}

    def hold(request, env_):
        return request.get("held") and env_.cycle < held["until"]

    env.hold = hold

    async def pair(first, second, must_wait):
        env.read(*first[0], **first[1])
        await env.run_until(lambda: len(env.requests) >= 1 + pair.count)
        env.requests[-1]["held"] = True
        held["until"] = env.cycle + 60
        env.read(*second[0], **second[1])
        await env.drain()
        first_request = env.requests[pair.count]
        second_request = env.requests[-1]
        waited = second_request["cycle"] > first_request["answered"]
        assert waited == must_wait, "second request at %d, first answered at %d, wait expected %s" % (
            second_request["cycle"],
            first_request["answered"],
            must_wait,
        )
        pair.count = len(env.requests)

    pair.count = 0
    device = {"cache": 0x0}
    normal = {"cache": 0x3}
    # Device reads, same ID and node
    await pair(((4, address(node, 0x100), 1, 5, INCR), device),
               ((4, address(node, 0x900), 1, 5, INCR), device), True)
    # Device read then normal read of another page, same ID and node
    await pair(((4, address(node, 0x100), 1, 5, INCR), device),
               ((4, address(node, 0x5000), 1, 5, INCR), normal), True)
    # Same page, same ID
    await pair(((4, address(node, 0x100), 1, 5, INCR), normal),
               ((4, address(node, 0xF00), 0, 5, INCR), normal), True)
    # Other page, same ID: no wait
    await pair(((4, address(node, 0x100), 1, 5, INCR), normal),
               ((4, address(node, 0x1100), 0, 5, INCR), normal), False)
    # Same page, other ID: no wait
    await pair(((4, address(node, 0x100), 1, 5, INCR), normal),
               ((5, address(node, 0x180), 0, 5, INCR), normal), False)
    # Device reads to other nodes: no wait
    await pair(((4, address(node, 0x100), 1, 5, INCR), device),
               ((4, address(other, 0x100), 1, 5, INCR), device), False)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_throughput(dut):
    """Four IDs of 16-beat bursts stream on R, with prompt and with late responses."""
    env = await start(dut, "throughput")
    node = coord(1, 1, 0)
    total = 64
    for delay in (0, 60):
        env.delay = (delay, delay)
        env.r_window = []
        for index in range(total):
            offset = (index * 512) % 4096 + 0x10000 * (index % 3)
            env.read(index % 4, address(node, offset), 15, 5, INCR)
        await env.drain()
        first = env.r_window[0]
        last = env.r_window[-1]
        rate = len(env.r_window) / (last - first + 1)
        dut._log.info("response delay %d: R %d beats in %d cycles, %.3f beats per cycle", delay,
                      len(env.r_window), last - first + 1, rate)
        assert rate >= 0.75, "R rate %.3f below 0.75" % rate


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_unmatched(dut):
    """Responses of an unknown tag, wrong kind or wrong length are dropped."""
    env = await start(dut, "unmatched")
    node = coord(1, 0, 0)
    stranger = coord(0, 1, 0)
    env.delay = (40, 40)
    env.read(2, address(node, 0x40), 2, 5, INCR)
    await env.run_until(lambda: env.requests)
    tag = env.requests[0]["tag"]
    free_tag = (tag + 1) % env.tags
    zero = [(0, 1)]
    # Tag not outstanding
    env.inject([(response_header(free_tag, 0, [OKAY], [0]), 0)] + zero, stranger)
    # Wrong length for the outstanding tag
    env.inject([(response_header(tag, 0, [OKAY], [0]), 0)] + zero, stranger)
    # Write response kind
    env.inject([(response_header(tag, 2, [OKAY] * 3, [0] * 3, KIND_WR_RSP), 0), (0, 0), (0, 0), (0, 1)], stranger)
    await env.drain()
    assert env.err_rsp == [
        (ERR_UNMATCHED, free_tag, stranger),
        (ERR_UNMATCHED, tag, stranger),
        (ERR_UNMATCHED, tag, stranger),
    ], env.err_rsp
    assert len(env.completed) == 1
    # Duplicate of an answered tag
    env.read(2, address(node, 0x80), 0, 5, INCR)
    await env.run_until(lambda: len(env.requests) == 2)
    request = env.requests[1]
    env.waiting.remove(request)
    beats = [(d, last) for d, last, _ in env.response_beats(request)]
    env.inject(beats, node)
    env.inject(beats, node)
    await env.drain()
    assert env.err_rsp[-1] == (ERR_UNMATCHED, request["tag"], node), env.err_rsp
    assert len(env.err_rsp) == 4


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_reset(dut):
    """Reset in mid-traffic, ports closed in reset, AR offered in the first cycle after."""
    env = await random_traffic_start(dut, "reset")
    await env.run_until(lambda: len(env.completed) >= 5 and env.waiting)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.rsp_valid.value = 0
    dut.s_axi_arvalid.value = 1
    dut.req_ready.value = 1
    dut.s_axi_rready.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        for signal in ("s_axi_arready", "s_axi_rvalid", "req_valid", "err_req_valid",
                       "err_rsp_valid", "records_used", "tags_used"):
            assert read_int(getattr(dut, signal)) == 0, "%s high in reset" % signal
    # Fresh environment. The first AR is offered in the first cycle out of
    # reset, in which ARREADY is still low, and is taken in the second.
    env = ReadEnv(dut, make_rng("reset_after"))
    node = coord(1, 1, 1)
    env.read(6, address(node, 0x240), 9, 5, INCR)
    env.read(6, address(node, 0x480), 0, 2, INCR)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")
    env.cycle_work()
    assert not env.accepted, "AR taken in the first cycle out of reset"
    await env.step()
    assert env.accepted and env.accepted[0]["cycle"] == 2, "AR not taken in the second cycle"
    await env.drain()
    assert [a["addr"] for a in env.completed] == [address(node, 0x240), address(node, 0x480)]
    check_parts(env, env.accepted, env.requests)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_chain_reuse(dut):
    """A record number reused at once by the same ID keeps the order (model CE1)."""
    env = await start(dut, "chain_reuse")
    env.delay = (30, 30)
    node_x = coord(1, 0, 0)
    node_y = coord(0, 1, 0)
    env.read(1, address(node_x, 0x40), 0, 5, INCR, cache=0x0)
    env.read(1, address(node_y, 0x100), 13, 5, INCR)
    env.read(1, address(node_y, 0x800), 13, 5, INCR)
    env.read(1, address(node_x, 0x900), 13, 5, INCR)
    await env.drain()
    assert [a["addr"] for a in env.completed] == [
        address(node_x, 0x40),
        address(node_y, 0x100),
        address(node_y, 0x800),
        address(node_x, 0x900),
    ]


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_tag_order(dut):
    """Bursts longer than the tag pool, the later one answered first (model CE2)."""
    env = await start(dut, "tag_order")
    env.delay = (0, 0)
    env.reorder = True
    node = coord(1, 1, 0)
    first = address(node, 0x0)
    env.read(1, first, 255, 0, INCR)
    env.read(0, address(node, 0x2000), 255, 0, INCR)
    env.read(2, address(node, 0x5000), 13, 5, INCR)
    release = {"cycle": 150}

    def hold(request, env_):
        return first <= request["addr"] < first + 0x1000 and env_.cycle < release["cycle"]

    env.hold = hold
    await env.drain()
    assert len(env.completed) == 3
    check_parts(env, env.accepted, env.requests)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_hazard_back_to_back(dut):
    """Two conflicting same-ID reads accepted as fast as the port allows (model CE5)."""
    env = await start(dut, "hazard_back_to_back")
    env.delay = (80, 80)
    node = coord(0, 0, 1)
    env.read(3, address(node, 0x100), 0, 5, INCR, cache=0x0)
    env.read(3, address(node, 0x200), 0, 5, INCR, cache=0x0)
    env.read(3, address(node, 0x300), 1, 5, INCR)
    env.read(3, address(node, 0x340), 1, 5, INCR)
    await env.drain()
    gaps = [accepted["cycle"] for accepted in env.accepted]
    assert gaps[1] - gaps[0] <= 2, "second AR not taken back to back: %s" % gaps
    for earlier, later in zip(env.requests, env.requests[1:]):
        assert later["cycle"] > earlier["answered"], "request at %d before response at %d" % (
            later["cycle"],
            earlier["answered"],
        )


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rd_alloc_at_rlast(dut):
    """A same-ID record allocated around the cycle of the previous RLAST (model CE6)."""
    env = await start(dut, "alloc_at_rlast")
    node = coord(1, 0, 1)
    env.read(5, address(node, 0x0), 9, 5, INCR)
    await env.drain()
    latency = env.completed[-1]["done"] - env.accepted[-1]["cycle"]
    for offset in range(-4, 5):
        start_cycle = env.cycle + 4
        env.read(5, address(node, 0x1000), 9, 5, INCR, at=start_cycle)
        # The record is allocated in the cycle after the AR handshake
        env.read(5, address(node, 0x2000), 3, 5, INCR, at=start_cycle + latency - 1 + offset)
        await env.drain()
        assert [a["addr"] for a in env.completed[-2:]] == [
            address(node, 0x1000),
            address(node, 0x2000),
        ]
    dut._log.info("allocations in an RLAST cycle: %s", env.same_cycle)
    assert env.same_cycle, "no record was allocated in the cycle of an RLAST handshake"

# =============================================================================
# hbl_training_test.py : pair tests of training, recovery and the lane limit
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from hbl_env import (CNT_LANES_REPAIRED, CNT_RETRAIN, CNT_TRAIN_FAIL, CTRL,
                     IRQ_LINK_DOWN, IRQ_STATUS, LANE_ERR_LIMIT, RESET_VALUES,
                     STATUS, STATUS_DOWN, STEP_TIMEOUT, TRAIN_CYCLES,
                     TRAIN_LEN, TRAIN_RETRIES, PairEnv, TestFailure,
                     read_int)
from hbl_lanes import (GROUP_PHYS, MGMT_BASE, MGMT_LANES, MGMT_SYNC,
                       MGMT_SYNC_W, MSG_TRAIN, OPEN, PHYS_LANES, SHORT_MSG_W,
                       STUCK0, STUCK1, decode_message, empty_map,
                       expected_map, failed_lanes, from_bits,
                       map_lanes_repaired, message_bits)
from hbl_pair_test import (ONE_SIDED_B_ACTIVE, TRAIN_CYCLES_BOTH,
                           TRAIN_CYCLES_LIMIT, TRAIN_CYCLES_REQUESTER,
                           check_maps,
                           enable_irqs, expect_register, start_traffic,
                           wait_down)

ATTEMPT_SHIFT = 8


def attempt_of(status):
    return (status >> ATTEMPT_SHIFT) & 0xF


# -----------------------------------------------------------------------------
# Register writes by hand
# -----------------------------------------------------------------------------
async def write_by_hand(env, side, address, data, setup_cycle=None):
    """One APB write with its setup phase in setup_cycle, or in the next
    cycle when none is given. Returns the setup cycle. Two of these can run
    at once on the two halves, which the APB masters cannot place in chosen
    cycles."""
    dut = env.dut

    def port(field):
        return getattr(dut, "%s_apb_%s" % (side, field))

    while True:
        await RisingEdge(dut.clk_i)
        await Timer(500, unit="ps")
        if setup_cycle is None or env.cycle >= setup_cycle:
            break
    setup = env.cycle
    if setup_cycle is not None and setup != setup_cycle:
        env.error("%s: write of 0x%03x set up in cycle %d, wanted %d" % (side, address, setup, setup_cycle))
    for field, value in (("psel", 1), ("penable", 0), ("pwrite", 1), ("paddr", address),
                         ("pwdata", data), ("pstrb", 0xF), ("pprot", 0)):
        port(field).value = value

    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    port("penable").value = 1
    await FallingEdge(dut.clk_i)
    if read_int(port("pready"), side + "_apb_pready") != 1 or read_int(port("pslverr"), side + "_apb_pslverr"):
        env.error("%s: write of 0x%03x not completed without a wait state or with PSLVERR" % (side, address))

    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for field in ("psel", "penable", "pwrite"):
        port(field).value = 0
    return setup


async def requests(env, delays):
    """CTRL.RETRAIN on each half in delays, its setup phase that many cycles
    after the second edge from now. Returns the cycle in which each request
    reaches its link controller, which is the cycle after the access phase."""
    start = env.cycle + 2
    tasks = {side: cocotb.start_soon(write_by_hand(env, side, CTRL, 1, start + delay))
             for side, delay in delays.items()}
    arrivals = {}
    for side, task in tasks.items():
        arrivals[side] = await task + 2
    env.raise_errors()
    return arrivals


# -----------------------------------------------------------------------------
# False TRAIN inside the peer's map
# -----------------------------------------------------------------------------
# Open lanes toward B. Their map, sent as groups 6 to 3, contains 39 bits
# that match a TRAIN copy of attempt 0 in a format with the 16-bit sync word
# 0xF9A8 and no framing zeros, so the framing must keep the receiver from
# taking a copy there.
FALSE_TRAIN_LANES = ((6, 0), (6, 15), (5, 26), (5, 32), (4, 3), (4, 5), (3, 18), (3, 19))
FALSE_TRAIN_GROUPS = {6: [0, 15], 5: [26, 32], 4: [3, 5], 3: [18, 19]}
FALSE_TRAIN_RETRAINS = 8


async def false_train_case(dut, name, retries):
    env = PairEnv(dut, name)
    faults = [(GROUP_PHYS * group + position, OPEN) for group, position in FALSE_TRAIN_LANES]

    def inject(env):
        for slot, (lane, kind) in enumerate(faults):
            env.links["ab"].add_fault(slot, lane, kind, 0)

    await env.start(before_release=inject)
    expected_ab = expected_map(failed_lanes(faults))
    if {group: expected_ab[group] for group in FALSE_TRAIN_GROUPS} != FALSE_TRAIN_GROUPS or \
            map_lanes_repaired(expected_ab) != len(FALSE_TRAIN_LANES):
        raise TestFailure("expected map %s is not the example map" % expected_ab)
    env.links["ab"].tx_map = expected_ab
    await env.wait_active()
    await check_maps(env, expected_ab, empty_map())
    late = []

    async def expect_training(arrival, attempt):
        for side in "ab":
            status = await env.read(side, STATUS)
            cycles = await env.read(side, TRAIN_CYCLES)
            edge = env.activity_edges(side)[-1] - arrival
            env.log.info("attempt %d: %s active %d cycles after the requests, TRAIN_CYCLES %d, STATUS 0x%x",
                         attempt, side, edge, cycles, status)
            if attempt_of(status) != attempt or edge != TRAIN_CYCLES_BOTH or cycles != TRAIN_CYCLES_BOTH:
                late.append("attempt %d: %s in attempt %d, active %d cycles after the requests, "
                            "TRAIN_CYCLES %d, datasheet %d" % (
                                attempt, side, attempt_of(status), edge, cycles, TRAIN_CYCLES_BOTH))

    for attempt in range(1, FALSE_TRAIN_RETRAINS + 1):
        await env.cycles(50)
        arrival = await requests(env, {"a": 0, "b": 0})
        if arrival["a"] != arrival["b"]:
            raise TestFailure("requests reached the halves in cycles %s" % arrival)
        await env.wait_until(lambda: not env.active["a"] and not env.active["b"], 10, "both halves training")
        await env.wait_active(TRAIN_CYCLES_LIMIT + 100)
        await env.cycles(5)
        await expect_training(arrival["a"], attempt)

    # Ninth pair of requests, attempt 9
    for side in "ab":
        await env.write(side, TRAIN_RETRIES, retries)
    failures = [await env.read(side, CNT_TRAIN_FAIL) for side in "ab"]
    await env.cycles(50)
    arrival = await requests(env, {"a": 0, "b": 0})
    await env.wait_until(lambda: not env.active["a"] and not env.active["b"], 10, "both halves training")

    # The watchdog leaves time for a failed attempt and a retry, so that a
    # late activation is reported with its figures
    try:
        await env.wait_active(3 * TRAIN_CYCLES_LIMIT)
    except TestFailure as failure:
        raise TestFailure("; ".join(late + [str(failure)])) from None
    await env.cycles(5)
    await expect_training(arrival["a"], FALSE_TRAIN_RETRAINS + 1)
    for side, before in zip("ab", failures):
        after = await env.read(side, CNT_TRAIN_FAIL)
        if after != before:
            late.append("%s CNT_TRAIN_FAIL %d after the ninth requests, %d before" % (side, after, before))
        if await env.read(side, IRQ_STATUS) & IRQ_LINK_DOWN:
            late.append("%s IRQ_STATUS has LINK_DOWN" % side)
        await expect_register(env, side, CNT_RETRAIN, FALSE_TRAIN_RETRAINS + 1, "CNT_RETRAIN")
    env.errors.extend(late)
    await check_maps(env, expected_ab, empty_map())
    start_traffic(env, 300)
    await env.drain(8000)


@cocotb.test()
async def test_false_train_retries_0(dut):
    """Attempt 9 with no retries left, so a failed step takes the link down."""
    await false_train_case(dut, "false_train_retries_0", 0)


@cocotb.test()
async def test_false_train_retries_3(dut):
    """Attempt 9 at the default of three retries."""
    await false_train_case(dut, "false_train_retries_3", 3)


# -----------------------------------------------------------------------------
# Requests on two down halves some cycles apart
# -----------------------------------------------------------------------------
# Three lanes stuck at one in one group toward A corrupt every frame, so A
# retrains on its run of 32, and its pattern step fails. With no retries
# left A goes down, and its DOWN takes B down too.
DOWN_GROUP = 9
DOWN_POSITIONS = (6, 7, 8)
DEFAULT_RETRIES = 3

# The later request trains as a one-sided request does, and the first half
# joins on its TRAIN 51 cycles after it, from down or from its own training
LATER_ACTIVE  = TRAIN_CYCLES_REQUESTER
FIRST_ACTIVE  = ONE_SIDED_B_ACTIVE
JOIN_CYCLE    = 51
JOINED_CYCLES = FIRST_ACTIVE - JOIN_CYCLE


async def down_pair(env):
    """Both halves active, then both down in one attempt with their rejoin
    flags clear, the faults removed and TRAIN_RETRIES back at its default."""
    await env.start()
    await env.wait_active()
    await env.cycles(20)
    await enable_irqs(env, IRQ_LINK_DOWN)
    for side in "ab":
        await env.write(side, TRAIN_RETRIES, 0)

    ba = env.links["ba"]
    start = read_int(ba.signal("cycle"), "ba_cycle") + 10
    for slot, position in enumerate(DOWN_POSITIONS):
        ba.add_fault(slot, GROUP_PHYS * DOWN_GROUP + position, STUCK1, start)
    await wait_down(env, 20000)
    for slot in range(len(DOWN_POSITIONS)):
        ba.clear_fault(slot)
    await env.cycles(100)
    for side in "ab":
        await env.write(side, TRAIN_RETRIES, DEFAULT_RETRIES)
        await env.write(side, IRQ_STATUS, IRQ_LINK_DOWN)
        status = await env.read(side, STATUS)
        env.log.info("%s down, STATUS 0x%x", side, status)
        if not status & STATUS_DOWN:
            raise TestFailure("%s not down after the faults were removed, STATUS 0x%x" % (side, status))


async def rejoin_case(dut, name, first, gap):
    env = PairEnv(dut, name)
    await down_pair(env)
    second = "b" if first == "a" else "a"
    arrival = await requests(env, {first: 0, second: gap})
    if arrival[second] - arrival[first] != gap:
        raise TestFailure("requests reached the halves in cycles %s" % arrival)
    env.log.info("requests reached %s in cycle %d and %s in cycle %d",
                 first, arrival[first], second, arrival[second])
    limit = arrival[second] + TRAIN_CYCLES_LIMIT - env.cycle
    try:
        await env.wait_until(env.both_active, limit, "both halves active within %d cycles of the second request"
                             % TRAIN_CYCLES_LIMIT)
    except TestFailure as failure:
        states = ["%s IRQ_STATUS 0x%x" % (side, await env.read(side, IRQ_STATUS)) for side in "ab"]
        raise TestFailure("%s; %s" % (failure, ", ".join(states))) from None
    await env.cycles(5)

    # The first half's count runs from its join if it was down by then, and
    # from its own request if it joined in its training
    wanted = {second: (LATER_ACTIVE, (LATER_ACTIVE,)),
              first: (FIRST_ACTIVE, (JOINED_CYCLES, gap + FIRST_ACTIVE))}
    attempts = []
    for side in "ab":
        edge = env.activity_edges(side)[-1] - arrival[second]
        cycles = await env.read(side, TRAIN_CYCLES)
        status = await env.read(side, STATUS)
        attempts.append(attempt_of(status))
        env.log.info("%s active %d cycles after the second request, TRAIN_CYCLES %d, STATUS 0x%x",
                     side, edge, cycles, status)
        if cycles > TRAIN_CYCLES_LIMIT:
            env.error("%s TRAIN_CYCLES %d above the limit of %d" % (side, cycles, TRAIN_CYCLES_LIMIT))
        if edge != wanted[side][0] or cycles not in wanted[side][1]:
            env.error("%s active %d cycles after the second request with TRAIN_CYCLES %d, datasheet %d "
                      "with %s" % (side, edge, cycles, wanted[side][0], " or ".join(map(str, wanted[side][1]))))
    if attempts[0] != attempts[1]:
        env.error("halves active in attempts %s" % attempts)
    await check_maps(env, empty_map(), empty_map())
    start_traffic(env, 400)
    await env.drain(8000)


@cocotb.test()
async def test_rejoin_a_first_100(dut):
    await rejoin_case(dut, "rejoin_a_first_100", "a", 100)


@cocotb.test()
async def test_rejoin_a_first_1000(dut):
    await rejoin_case(dut, "rejoin_a_first_1000", "a", 1000)


@cocotb.test()
async def test_rejoin_b_first_100(dut):
    await rejoin_case(dut, "rejoin_b_first_100", "b", 100)


@cocotb.test()
async def test_rejoin_b_first_1000(dut):
    await rejoin_case(dut, "rejoin_b_first_1000", "b", 1000)


# -----------------------------------------------------------------------------
# A lost TRAIN after requests on two down halves
# -----------------------------------------------------------------------------
# The later half's single TRAIN copy of its new attempt is lost toward the
# first half by one bit error per management lane. Lanes 0 and 1 share bit 30,
# so the vote takes lane 0's wrong value, and lanes 2 and 3 fail in bits 35
# and 40. No lane and no voted copy checks good.
LOSS_BITS         = {0: 30, 1: 30, 2: 35, 3: 40}
LOSS_SLOT         = 3
HEAD_BITS         = 29
SYNC_KIND_W       = MGMT_SYNC_W + 3
TRAIN_HEAD        = (MGMT_SYNC << 3) | MSG_TRAIN
STATUS_DOWN_STATE = 5

# The lost copy costs one failed step or one step time-out and the next
# attempt. The attempt of the later request fails at the latest on a time-out
# of its ready step, after a pattern step of at most TRAIN_LEN + 109 cycles
# and a map step of at most 518 (datasheet, attempt numbers, time-outs and
# retries). The next attempt then brings both halves up within the
# specification's 2,000 cycles (datasheet, training time).
LOSS_BOUND = (RESET_VALUES[TRAIN_LEN] + 109 + 518 + RESET_VALUES[STEP_TIMEOUT] +
              TRAIN_CYCLES_LIMIT)

# The first half fails a step on the later half's first PATTERN copy and
# trains as a requester from there, and the later half joins on the first
# half's TRAIN 51 cycles later, counting from its request (datasheet,
# training time)
LOST_TAKE           = 98
LOST_FIRST_ACTIVE   = LOST_TAKE + TRAIN_CYCLES_REQUESTER
LOST_FIRST_CYCLES   = TRAIN_CYCLES_REQUESTER
LOST_SECOND_ACTIVE  = LOST_TAKE + JOIN_CYCLE + JOINED_CYCLES
LOST_SECOND_CYCLES  = LOST_SECOND_ACTIVE


def lane_bits(word):
    return [(word >> lane) & 1 for lane in range(MGMT_LANES)]


class TrainLoss:
    """Finds the first TRAIN copy that starts on the link from cycle armed on,
    corrupts it in LOSS_BITS, and checks every lane of both directions for
    any other difference between the sent and the received value."""

    def __init__(self, env, link, armed):
        self.env = env
        self.link = link
        self.armed = armed
        self.history = 0
        self.start = None
        self.attempt = None
        self.expected = None
        self.planned = set()
        self.seen = set()
        self.received = {}
        self.copies = []
        self.running = True

    def step(self, env, link):
        """Called at the falling edge, with the bit of the cycle on the lanes."""
        sent = read_int(link.signal("tx_mgmt"), link.name + "_tx_mgmt")
        if sent not in (0, (1 << MGMT_LANES) - 1):
            env.error("%s: management lanes sent 0x%x, not one bit on all four" % (link.name, sent))
        self.history = ((self.history << 1) | (sent & 1)) & ((1 << SHORT_MSG_W) - 1)
        message = decode_message(self.history, SHORT_MSG_W)
        if message is not None and message[0] == MSG_TRAIN:
            self.copies.append((env.cycle - SHORT_MSG_W + 1, message[1]))

        if self.start is None:
            if env.cycle - SYNC_KIND_W + 1 >= self.armed and \
                    self.history & ((1 << SYNC_KIND_W) - 1) == TRAIN_HEAD:
                self.start = env.cycle - SYNC_KIND_W + 1
                self.planned = {(self.start + bit, lane) for lane, bit in LOSS_BITS.items()}
            return None

        # Lane 0 takes a fault slot stuck at the inverse of bit 30 for that
        # cycle alone, because the bond flips one lane per cycle directly
        bit = env.cycle - self.start
        if bit == HEAD_BITS - 1:
            self.attempt = self.history & 0xF
            self.expected = message_bits(MSG_TRAIN, self.attempt)
            if self.history & ((1 << HEAD_BITS) - 1) != from_bits(self.expected[:HEAD_BITS]):
                env.error("%s: TRAIN copy from cycle %d has the head 0x%x" % (
                    link.name, self.start, self.history & ((1 << HEAD_BITS) - 1)))
            if link.fault_writes:
                env.error("%s: fault table busy, lane 0 cannot be corrupted in time" % link.name)
            stuck = STUCK0 if self.expected[LOSS_BITS[0]] else STUCK1
            cycle = read_int(link.signal("cycle"), link.name + "_cycle")
            link.add_fault(LOSS_SLOT, MGMT_BASE, stuck, cycle + LOSS_BITS[0] - bit)
            link.clear_fault(LOSS_SLOT)
        if bit == SHORT_MSG_W - 1 and self.history != from_bits(self.expected):
            env.error("%s: copy from cycle %d sent as 0x%x, not a whole TRAIN of attempt %d" % (
                link.name, self.start, self.history, self.attempt))
        for lane, position in LOSS_BITS.items():
            if lane != 0 and bit == position:
                return MGMT_BASE + lane
        return None

    async def monitor(self):
        """Compares the lanes after the bond with those before it once every
        directed flip of the cycle has reached them."""
        env = self.env
        while self.running:
            await FallingEdge(env.dut.clk_i)
            await Timer(1, unit="ns")
            for link in env.links.values():
                sent = read_int(link.signal("tx_mgmt"), link.name + "_tx_mgmt")
                received = read_int(link.signal("rx_mgmt"), link.name + "_rx_mgmt")
                data = read_int(link.signal("tx_data"), link.name + "_tx_data") ^ \
                    read_int(link.signal("rx_data"), link.name + "_rx_data")
                if data:
                    env.error("%s: data lanes 0x%x corrupted" % (link.name, data))
                if link is self.link:
                    self.received[env.cycle] = received
                    self.received.pop(env.cycle - 2 * SHORT_MSG_W, None)
                for lane in range(MGMT_LANES):
                    if (sent ^ received) >> lane & 1:
                        if link is self.link and (env.cycle, lane) in self.planned:
                            self.seen.add((env.cycle, lane))
                        else:
                            env.error("%s: management lane %d corrupted outside the plan" % (link.name, lane))

    def check(self):
        """The copy was corrupted in exactly the planned lanes and bits, and
        neither a lane nor the voted stream holds a good copy."""
        env = self.env
        if self.start is None:
            raise TestFailure("%s: no TRAIN copy from cycle %d" % (self.link.name, self.armed))
        if self.seen != self.planned:
            env.error("%s: bits corrupted %s, planned %s" % (
                self.link.name, sorted((cycle - self.start, lane) for cycle, lane in self.seen),
                sorted((cycle - self.start, lane) for cycle, lane in self.planned)))
        cycles = range(self.start, self.start + SHORT_MSG_W)
        if any(cycle not in self.received for cycle in cycles):
            env.error("%s: the copy from cycle %d was not received whole" % (self.link.name, self.start))
            return
        streams = [[lane_bits(self.received[cycle])[lane] for cycle in cycles] for lane in range(MGMT_LANES)]
        voted = []
        for bit in range(SHORT_MSG_W):
            ones = sum(stream[bit] for stream in streams)
            voted.append(1 if ones > 2 else 0 if ones < 2 else streams[0][bit])
        for what, stream in [("lane %d" % lane, streams[lane]) for lane in range(MGMT_LANES)] + \
                [("the voted stream", voted)]:
            if decode_message(from_bits(stream), SHORT_MSG_W) is not None:
                env.error("%s: TRAIN copy from cycle %d checks good on %s" % (self.link.name, self.start, what))


async def lost_train_case(dut, name, first, gap):
    env = PairEnv(dut, name)
    await down_pair(env)
    second = "b" if first == "a" else "a"
    before = {}
    for side in "ab":
        before[side] = (attempt_of(await env.read(side, STATUS)), await env.read(side, CNT_TRAIN_FAIL))
    if before["a"][0] != before["b"][0]:
        raise TestFailure("halves down in attempts %s" % before)
    attempt = before["a"][0]

    # Requests and the loss
    setup = env.cycle + 2
    arrival = {first: setup + 2, second: setup + gap + 2}
    link = env.links[second + first]
    loss = TrainLoss(env, link, arrival[second])
    link.corrupt_blind = loss.step
    monitor = cocotb.start_soon(loss.monitor())
    writes = {side: cocotb.start_soon(write_by_hand(env, side, CTRL, 1, arrival[side] - 2)) for side in "ab"}
    await writes[first]

    # The first half is down again on the other's DOWN, with its flag set and
    # no failed step, before the later request
    await env.wait_until(lambda: env.cycle >= arrival[second] - 40, gap, "the cycle before the later request")
    between = {}
    for side in (first, second):
        status = await env.read(side, STATUS)
        between[side] = (status, await env.read(side, CNT_TRAIN_FAIL))
        env.log.info("%s before the later request: STATUS 0x%x, CNT_TRAIN_FAIL %d", side, status, between[side][1])
        if status & 0x7 != STATUS_DOWN_STATE or not status & STATUS_DOWN or \
                attempt_of(status) != (attempt + 1) % 16:
            raise TestFailure("%s STATUS 0x%x before the later request, down in attempt %d wanted" % (
                side, status, (attempt + 1) % 16))
        if between[side][1] != before[side][1]:
            raise TestFailure("%s CNT_TRAIN_FAIL %d before the later request, %d before the first" % (
                side, between[side][1], before[side][1]))
    if not await env.read(first, IRQ_STATUS) & IRQ_LINK_DOWN:
        raise TestFailure("%s did not go down again after its request" % first)
    if env.cycle >= arrival[second] - 4:
        raise TestFailure("reads before the later request ended in cycle %d" % env.cycle)
    await writes[second]
    env.log.info("requests reached %s in cycle %d and %s in cycle %d",
                 first, arrival[first], second, arrival[second])

    # The copy lost
    await env.wait_until(lambda: loss.start is not None and env.cycle >= loss.start + SHORT_MSG_W + 1,
                         200, "the TRAIN copy of %s" % second)
    loss.check()
    env.log.info("%s TRAIN of attempt %d on the lanes from cycle %d, %d cycles after its request",
                 second, loss.attempt, loss.start, loss.start - arrival[second])
    if loss.attempt != (attempt + 2) % 16:
        env.error("%s TRAIN in attempt %d, attempt %d wanted" % (second, loss.attempt, (attempt + 2) % 16))
    env.raise_errors()

    # Both active in the attempt after the later request's
    await env.wait_until(env.both_active, arrival[second] + LOSS_BOUND - env.cycle,
                         "both halves active within %d cycles of the later request" % LOSS_BOUND)
    await env.cycles(5)
    attempts = []
    failures = 0
    wanted = {first: (LOST_FIRST_ACTIVE, LOST_FIRST_CYCLES, 1), second: (LOST_SECOND_ACTIVE, LOST_SECOND_CYCLES, 0)}
    for side in "ab":
        edge = env.activity_edges(side)[-1] - arrival[second]
        cycles = await env.read(side, TRAIN_CYCLES)
        status = await env.read(side, STATUS)
        failed = await env.read(side, CNT_TRAIN_FAIL) - between[side][1]
        attempts.append(attempt_of(status))
        failures += failed
        env.log.info("%s active %d cycles after the later request in attempt %d, TRAIN_CYCLES %d, "
                     "CNT_TRAIN_FAIL grew by %d", side, edge, attempt_of(status), cycles, failed)
        if (edge, cycles, failed) != wanted[side]:
            env.error("%s active %d cycles after the later request with TRAIN_CYCLES %d and %d failed steps, "
                      "datasheet %d, %d and %d" % ((side, edge, cycles, failed) + wanted[side]))
    if attempts != [(loss.attempt + 1) % 16] * 2:
        env.error("halves active in attempts %s, both in %d wanted" % (attempts, (loss.attempt + 1) % 16))
    if failures != 1:
        env.error("CNT_TRAIN_FAIL of both halves grew by %d after the later request, 1 wanted" % failures)
    train_copies = [start for start, number in loss.copies if number == loss.attempt]
    if train_copies != [loss.start]:
        env.error("%s sent TRAIN copies of attempt %d from cycles %s" % (second, loss.attempt, train_copies))
    await check_maps(env, empty_map(), empty_map())

    # Traffic both ways, with the link kept up
    start_traffic(env, 400)
    await env.drain(8000)
    for side in "ab":
        if env.activity_edges(side, rising=False)[-1] > env.activity_edges(side)[-1]:
            env.error("%s left active after the link came up" % side)
    loss.running = False
    link.corrupt_blind = None
    await monitor
    env.raise_errors()


@cocotb.test()
async def test_lost_train_a_first_340(dut):
    await lost_train_case(dut, "lost_train_a_first_340", "a", 340)


@cocotb.test()
async def test_lost_train_a_first_2360(dut):
    await lost_train_case(dut, "lost_train_a_first_2360", "a", 2360)


@cocotb.test()
async def test_lost_train_b_first_340(dut):
    await lost_train_case(dut, "lost_train_b_first_340", "b", 340)


@cocotb.test()
async def test_lost_train_b_first_2360(dut):
    await lost_train_case(dut, "lost_train_b_first_2360", "b", 2360)


# -----------------------------------------------------------------------------
# LANE_ERR_LIMIT lowered during a pattern window
# -----------------------------------------------------------------------------
PATTERN_SEED = 0x5A3C96E1
PRBS_W       = 31
LIMIT_HIGH   = 20
LIMIT_LOW    = 3
LIMIT_WRITE  = 512
ERROR_CYCLES = (8, 16, 24, 32, 40)
LIMIT_LANE   = GROUP_PHYS * 2 + 7


def pattern_lanes(state):
    """Physical data lanes in a pattern cycle whose generator holds state."""
    return sum(((state >> (lane % PRBS_W)) & 1) << lane for lane in range(PHYS_LANES))


@cocotb.test()
async def test_lane_limit_lowered(dut):
    """Five errors on one lane under a limit of 20, then a limit of 3 from
    pattern cycle 512 on: the lane is failed at the end of the window and no
    assertion of the half fires."""
    env = PairEnv(dut, "lane_limit_lowered")
    await env.start()
    await env.wait_active()
    await env.write("b", LANE_ERR_LIMIT, LIMIT_HIGH)
    ab = env.links["ab"]
    expected_ab = expected_map({LIMIT_LANE})
    ab.next_map = expected_ab
    first_pattern = pattern_lanes(PATTERN_SEED)
    window = {"request": None, "start": None, "corrupted": []}

    # Pattern cycle 0 is found on the transmit side of the bond, and each
    # error is set at the falling edge of its pattern cycle
    def corrupt_pattern(env, link):
        if window["request"] is None or env.cycle < window["request"]:
            return None
        if window["start"] is None:
            if read_int(link.signal("tx_data"), "ab_tx_data") != first_pattern:
                return None
            window["start"] = env.cycle
        if env.cycle - window["start"] in ERROR_CYCLES:
            window["corrupted"].append(env.cycle - window["start"])
            return LIMIT_LANE
        return None

    ab.corrupt_blind = corrupt_pattern
    await env.cycles(20)
    arrival = await requests(env, {"a": 0, "b": 0})
    window["request"] = arrival["a"]
    await env.wait_until(lambda: window["start"] is not None, 200, "pattern cycle 0 toward B")
    env.log.info("pattern cycle 0 toward B in cycle %d, %d cycles after the requests",
                 window["start"], window["start"] - arrival["a"])

    # The write applies from the cycle in which pattern cycle 512 is checked
    setup = window["start"] + LIMIT_WRITE - 1
    await write_by_hand(env, "b", LANE_ERR_LIMIT, LIMIT_LOW, setup)
    await env.wait_active(TRAIN_CYCLES_LIMIT + 100)
    ab.corrupt_blind = None
    await env.cycles(5)
    if window["corrupted"] != list(ERROR_CYCLES):
        env.error("lane %d corrupted in pattern cycles %s, planned %s" % (
            LIMIT_LANE, window["corrupted"], list(ERROR_CYCLES)))
    await expect_register(env, "b", LANE_ERR_LIMIT, LIMIT_LOW, "LANE_ERR_LIMIT")
    await check_maps(env, expected_ab, empty_map())
    await expect_register(env, "b", CNT_LANES_REPAIRED, 1, "CNT_LANES_REPAIRED")
    start_traffic(env, 300)
    await env.drain(8000)

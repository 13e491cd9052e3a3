# =============================================================================
# hbl_training_test.py : pair tests of training, recovery and the lane limit
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from hbl_env import (CNT_LANES_REPAIRED, CNT_RETRAIN, CNT_TRAIN_FAIL, CTRL,
                     IRQ_LINK_DOWN, IRQ_STATUS, LANE_ERR_LIMIT, STATUS,
                     STATUS_DOWN, TRAIN_CYCLES, TRAIN_RETRIES, PairEnv,
                     TestFailure, read_int)
from hbl_lanes import (GROUP_PHYS, OPEN, PHYS_LANES, STUCK1, empty_map,
                       expected_map, failed_lanes, map_lanes_repaired)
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


async def rejoin_case(dut, name, first, gap):
    env = PairEnv(dut, name)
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

# =============================================================================
# sw_hbl_lane_test.py : lane map, lane test and sideband of the link half
# =============================================================================

import logging

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from unit_common import Mismatches, after_edge, make_rng, read_int, settle, start_clock_and_reset

# -----------------------------------------------------------------------------
# Lane layout and pattern, from the link controller's datasheet
# -----------------------------------------------------------------------------
GROUP_LANES = 32
GROUP_PHYS = 34
NUM_GROUPS = 14
LOGICAL_LANES = NUM_GROUPS * GROUP_LANES
PHYS_LANES = NUM_GROUPS * GROUP_PHYS
SB_W = 37
SB_MASK = (1 << SB_W) - 1
SB_FIRST = 351
GROUP_MAP_W = 14
PHYS_MASK = (1 << PHYS_LANES) - 1

PATTERN_W = 31
PATTERN_SEED = 0x5A3C96E1
PATTERN_MASK = (1 << PATTERN_W) - 1

TRAIN_LEN = 1024
LANE_ERR_LIMIT = 8
# rx_done_o follows the rx_start_i cycle by TRAIN_LEN + this
DONE_AFTER_WINDOW = 2

TEMP_W = 10
STATE_W = 25
NUM_EPOCHS = 2

# Node's reset state word (Tr_B, L_th = MZ, epoch 0, drained, T_L all ones,
# floor 64), which the sideband drives until the first good word. The
# testbench builds the half with MZ = 4.
MZ = 4
RESET_STATE_WORD = (MZ << 21) | (1 << 19) | (0x3FF << 8) | 64


def bit(word, index):
    return (word >> index) & 1


def pattern_next(state):
    feedback = bit(state, 30) ^ bit(state, 27)
    return ((state << 1) & PATTERN_MASK) | feedback


def pattern_lanes(state):
    """Physical lane k carries bit k mod 31 of the register."""
    word = 0
    for copy in range(PHYS_LANES // PATTERN_W + 1):
        word |= state << (copy * PATTERN_W)
    return word & PHYS_MASK


def pattern_sequence(length):
    state = PATTERN_SEED
    for _ in range(length):
        yield pattern_lanes(state)
        state = pattern_next(state)


# -----------------------------------------------------------------------------
# Repair maps
# -----------------------------------------------------------------------------
def pack_map(groups):
    """groups[g] is the sorted list of failed positions of group g (at most two kept)."""
    word = 0
    for g, failed in enumerate(groups):
        failed = sorted(failed)
        count = min(len(failed), 2)
        first = failed[0] if count >= 1 else 0
        second = failed[1] if count >= 2 else 0
        word |= ((count << 12) | (first << 6) | second) << (g * GROUP_MAP_W)
    return word


def unpack_map(word):
    groups = []
    for g in range(NUM_GROUPS):
        field = (word >> (g * GROUP_MAP_W)) & ((1 << GROUP_MAP_W) - 1)
        count = field >> 12
        groups.append((count, (field >> 6) & 0x3F, field & 0x3F))
    return groups


def logical_positions(failed):
    """Physical position of each logical lane of a group: shifted past every failed lane below."""
    positions = []
    for lane in range(GROUP_LANES):
        position = lane
        for failed_position in sorted(failed):
            if failed_position <= position:
                position += 1
        positions.append(position)
    return positions


def shift_lanes(lanes, groups):
    phys = 0
    for g, failed in enumerate(groups):
        for lane, position in enumerate(logical_positions(failed)):
            if bit(lanes, g * GROUP_LANES + lane):
                phys |= 1 << (g * GROUP_PHYS + position)
    return phys


def unshift_lanes(phys, groups):
    lanes = 0
    for g, failed in enumerate(groups):
        for lane, position in enumerate(logical_positions(failed)):
            if bit(phys, g * GROUP_PHYS + position):
                lanes |= 1 << (g * GROUP_LANES + lane)
    return lanes


def failed_mask(groups):
    mask = 0
    for g, failed in enumerate(groups):
        for position in failed:
            mask |= 1 << (g * GROUP_PHYS + position)
    return mask


def random_groups(rng, most=2):
    return [sorted(rng.sample(range(GROUP_PHYS), rng.randint(0, most))) for _ in range(NUM_GROUPS)]


def groups_of_mask(mask):
    return [
        [p for p in range(GROUP_PHYS) if bit(mask, g * GROUP_PHYS + p)] for g in range(NUM_GROUPS)
    ]


# -----------------------------------------------------------------------------
# Bond faults
# -----------------------------------------------------------------------------
class BondFaults:
    """Stuck, open and bridged lanes, and random flips of whole frames."""

    def __init__(self, rng):
        self.rng = rng
        self.stuck = {}  # lane: value
        self.open = set()
        self.bridges = []  # (lane, "and" or "or"), lane bridged with lane + 1
        self.flip_rate = 0.0
        self.flips = 0

    def lanes(self):
        """Lanes that a fault other than a random flip touches."""
        touched = set(self.stuck) | self.open
        for lane, _ in self.bridges:
            touched |= {lane, lane + 1}
        return touched

    def mask(self):
        return sum(1 << lane for lane in self.lanes())

    def apply(self, word):
        rng = self.rng
        out = word
        for lane, kind in self.bridges:
            a = bit(word, lane)
            b = bit(word, lane + 1)
            value = (a & b) if kind == "and" else (a | b)
            out = (out & ~(3 << lane)) | (value << lane) | (value << (lane + 1))
        for lane, value in self.stuck.items():
            out = (out & ~(1 << lane)) | (value << lane)
        for lane in self.open:
            out = (out & ~(1 << lane)) | (rng.getrandbits(1) << lane)
        if self.flip_rate and rng.random() < self.flip_rate:
            # A corrupted frame: one lane, sometimes two
            for _ in range(1 if rng.random() < 0.8 else 2):
                out ^= 1 << rng.randrange(PHYS_LANES)
                self.flips += 1
        return out & PHYS_MASK


def add_random_faults(rng, faults, per_group=2):
    """Up to per_group faulted lanes in every group, of every kind, kept apart."""
    taken = set()
    for g in range(NUM_GROUPS):
        budget = rng.randint(0, per_group)
        while budget > 0:
            kind = rng.choice(["stuck0", "stuck1", "open", "and", "or"])
            width = 2 if kind in ("and", "or") else 1
            if width > budget:
                kind, width = "stuck0", 1
            position = rng.randrange(GROUP_PHYS - width + 1)
            lane = g * GROUP_PHYS + position
            span = set(range(lane - 1, lane + width + 1))
            if span & taken:
                continue
            taken |= set(range(lane, lane + width))
            if kind == "stuck0":
                faults.stuck[lane] = 0
            elif kind == "stuck1":
                faults.stuck[lane] = 1
            elif kind == "open":
                faults.open.add(lane)
            else:
                faults.bridges.append((lane, kind))
            budget -= width


# -----------------------------------------------------------------------------
# Lane test runs
# -----------------------------------------------------------------------------
def idle_lane_test_inputs(dut):
    dut.tx_start_i.value = 0
    dut.rx_start_i.value = 0
    dut.train_len_i.value = TRAIN_LEN
    dut.lane_err_limit_i.value = LANE_ERR_LIMIT
    dut.lane_disable_i.value = 0
    dut.test_bond_i.value = 0


def idle_map_inputs(dut):
    dut.tx_map_i.value = 0
    dut.rx_map_i.value = 0
    dut.tx_load_i.value = 0
    dut.rx_load_i.value = 0
    dut.tx_lanes_i.value = 0
    dut.junk_mask_i.value = 0
    dut.junk_i.value = 0


def idle_sideband_inputs(dut):
    dut.node_sb_i.value = 0
    dut.rx_sb_i.value = 0
    dut.active_i.value = 0


async def reset_all(dut, cycles=4):
    idle_lane_test_inputs(dut)
    idle_map_inputs(dut)
    idle_sideband_inputs(dut)
    await start_clock_and_reset(dut, cycles)


def expected_outcome(sent, received, limits, disable):
    """Failed mask, map groups and map ok from the error counts of one window.

    limits[t] is the LANE_ERR_LIMIT in use when pattern cycle t is checked.
    A count grows only while it is below the limit in use, and the lane is
    failed when its count has reached the limit in use at the window's end.
    """
    counts = [0] * PHYS_LANES
    # A limit of zero acts as one
    limits = [max(limit, 1) for limit in limits]
    for tx_word, rx_word, limit in zip(sent, received, limits):
        diff = tx_word ^ rx_word
        while diff:
            low = diff & -diff
            lane = low.bit_length() - 1
            if counts[lane] < limit:
                counts[lane] += 1
            diff ^= low
    failed = disable
    for lane in range(PHYS_LANES):
        if counts[lane] >= limits[-1]:
            failed |= 1 << lane
    groups = groups_of_mask(failed)
    ok = all(len(g) <= 2 for g in groups)
    return failed, groups, ok, counts


async def run_training(
    dut, result, label, faults, train_len=TRAIN_LEN, limit=LANE_ERR_LIMIT, disable=0, limit_writes=None
):
    """One pattern window through the bond model, checked cycle by cycle.

    limit_writes maps a pattern cycle to a LANE_ERR_LIMIT driven from the
    cycle in which that pattern cycle is checked. Returns the failed mask that
    the unit reports.
    """
    limit_writes = limit_writes or {}
    limits = []
    limit_now = limit
    await after_edge()
    dut.train_len_i.value = train_len
    dut.lane_err_limit_i.value = limit
    dut.lane_disable_i.value = disable
    expected_tx = list(pattern_sequence(train_len))
    sent = []
    received = []
    window_start = None
    done_cycle = None
    cycle = 0
    # Transmit cycles, the last one registered, then the map pipeline
    total = train_len + 1 + DONE_AFTER_WINDOW + 3
    for cycle in range(total):
        if cycle > 0:
            await after_edge()
        dut.tx_start_i.value = int(cycle == 0)
        dut.rx_start_i.value = int(cycle == 1)
        # Pattern cycle t is checked in cycle t + 1
        if cycle - 1 in limit_writes:
            limit_now = limit_writes[cycle - 1]
            dut.lane_err_limit_i.value = limit_now
        if 1 <= cycle <= train_len:
            limits.append(limit_now)
        await settle()
        pattern = read_int(dut.tx_pattern_o)
        busy = read_int(dut.tx_busy_o)
        if cycle < train_len:
            result.check(
                pattern == expected_tx[cycle],
                "%s: pattern cycle %d differs from the PRBS-31 model" % (label, cycle),
            )
            result.check(busy == 1, "%s: tx_busy_o low in pattern cycle %d" % (label, cycle))
            bond = faults.apply(pattern)
            sent.append(expected_tx[cycle])
            received.append(bond)
        else:
            result.check(pattern == 0, "%s: pattern lanes not low %d cycles after the window" % (label, cycle))
            result.check(busy == 0, "%s: tx_busy_o high after the window" % label)
            bond = 0
        dut.test_bond_i.value = bond
        if cycle == 1:
            window_start = cycle
        if read_int(dut.rx_done_o):
            result.check(done_cycle is None, "%s: rx_done_o high twice" % label)
            done_cycle = cycle
        await RisingEdge(dut.clk_i)
    await after_edge()
    dut.tx_start_i.value = 0
    dut.rx_start_i.value = 0
    dut.test_bond_i.value = 0

    expected_done = window_start + train_len + DONE_AFTER_WINDOW
    result.check(
        done_cycle == expected_done,
        "%s: rx_done_o in cycle %s, expected %d (rx_start_i in cycle %d, window %d)"
        % (label, done_cycle, expected_done, window_start, train_len),
    )

    failed, groups, ok, counts = expected_outcome(sent, received, limits, disable)
    await settle()
    seen_failed = read_int(dut.failed_o)
    seen_ok = read_int(dut.rx_map_ok_o)
    seen_map = read_int(dut.test_map_o)
    result.check(
        seen_failed == failed,
        "%s: failed_o marks lanes %s, the error counts give %s"
        % (label, lanes_of(seen_failed), lanes_of(failed)),
    )
    result.check(seen_ok == int(ok), "%s: rx_map_ok_o = %d, expected %d" % (label, seen_ok, ok))
    result.check(
        seen_map == pack_map(groups),
        "%s: receive map %s, expected %s" % (label, unpack_map(seen_map), unpack_map(pack_map(groups))),
    )
    return seen_failed, counts


def lanes_of(mask):
    return [lane for lane in range(PHYS_LANES) if bit(mask, lane)]


# -----------------------------------------------------------------------------
# Lane map
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hbllane_map_round_trip(dut):
    """Random maps with up to two failed positions per group, junk on every failed lane."""
    rng = make_rng("hbllane_map_round_trip")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_map round trip")
    await reset_all(dut)

    tx_groups = [[] for _ in range(NUM_GROUPS)]
    rx_groups = [[] for _ in range(NUM_GROUPS)]
    previous_bond = None
    for trial in range(40):
        # Equal maps most of the time, and each side alone now and then
        await after_edge()
        load = rng.choice(["both", "both", "both", "tx", "rx"])
        tx_next = random_groups(rng) if load in ("both", "tx") else tx_groups
        rx_next = tx_next if load == "both" else random_groups(rng) if load == "rx" else rx_groups
        dut.tx_map_i.value = pack_map(tx_next)
        dut.rx_map_i.value = pack_map(rx_next)
        dut.tx_load_i.value = int(load in ("both", "tx"))
        dut.rx_load_i.value = int(load in ("both", "rx"))
        # The maps in use stay until the load edge
        lanes = rng.getrandbits(LOGICAL_LANES)
        dut.tx_lanes_i.value = lanes
        await settle()
        result.check(
            read_int(dut.tx_phys_o) == shift_lanes(lanes, tx_groups),
            "map trial %d: tx_phys_o follows the map in its load cycle" % trial,
        )
        await RisingEdge(dut.clk_i)
        await after_edge()
        dut.tx_load_i.value = 0
        dut.rx_load_i.value = 0
        dut.tx_map_i.value = pack_map(random_groups(rng))
        dut.rx_map_i.value = pack_map(random_groups(rng))
        tx_groups, rx_groups = tx_next, rx_next
        previous_bond = None

        for cycle in range(12):
            if cycle > 0:
                await after_edge()
            lanes = rng.getrandbits(LOGICAL_LANES)
            junk_mask = failed_mask(tx_groups)
            junk = rng.getrandbits(PHYS_LANES)
            dut.tx_lanes_i.value = lanes
            dut.junk_mask_i.value = junk_mask
            dut.junk_i.value = junk
            await settle()
            label = "map trial %d (%s) cycle %d" % (trial, load, cycle)
            phys = read_int(dut.tx_phys_o)
            expected_phys = shift_lanes(lanes, tx_groups)
            result.check(
                phys == expected_phys,
                "%s: tx_phys_o differs from the shift model at lanes %s"
                % (label, lanes_of(phys ^ expected_phys)[:8]),
            )
            result.check(
                phys & failed_mask(tx_groups) == 0,
                "%s: a failed position carries a lane" % label,
            )
            bond = (expected_phys & ~junk_mask) | (junk & junk_mask)
            # Sideband lanes straight from the pins
            sb_expected = (unshift_lanes(bond, rx_groups) >> SB_FIRST) & ((1 << (2 * SB_W)) - 1)
            result.check(
                read_int(dut.rx_sb_raw_o) == sb_expected,
                "%s: rx_sb_raw_o differs from the unshift of the pins" % label,
            )
            if tx_groups == rx_groups:
                result.check(
                    sb_expected == (lanes >> SB_FIRST) & ((1 << (2 * SB_W)) - 1),
                    "%s: sideband lanes lost on the round trip" % label,
                )
            # Frame lanes from the lane register, one cycle later
            if previous_bond is not None:
                rx_lanes = read_int(dut.rx_lanes_o)
                expected_rx = unshift_lanes(previous_bond[0], rx_groups)
                result.check(
                    rx_lanes == expected_rx,
                    "%s: rx_lanes_o differs from the unshift of the lane register at lanes %s"
                    % (label, lanes_of(rx_lanes ^ expected_rx)[:8]),
                )
                if tx_groups == rx_groups:
                    result.check(
                        rx_lanes == previous_bond[1],
                        "%s: the round trip changed lanes %s" % (label, lanes_of(rx_lanes ^ previous_bond[1])[:8]),
                    )
            result.check(read_int(dut.tx_map_o) == pack_map(tx_groups), "%s: tx_map_o not the map in use" % label)
            result.check(read_int(dut.rx_map_o) == pack_map(rx_groups), "%s: rx_map_o not the map in use" % label)
            previous_bond = (bond, lanes)
            await RisingEdge(dut.clk_i)

    # Reset returns to the empty map
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await after_edge()
    lanes = rng.getrandbits(LOGICAL_LANES)
    dut.tx_lanes_i.value = lanes
    dut.junk_mask_i.value = 0
    await settle()
    result.check(read_int(dut.tx_map_o) == 0 and read_int(dut.rx_map_o) == 0, "maps not empty after reset")
    result.check(
        read_int(dut.tx_phys_o) == shift_lanes(lanes, [[] for _ in range(NUM_GROUPS)]),
        "tx_phys_o after reset is not the identity map",
    )
    result.finish()


# -----------------------------------------------------------------------------
# Lane test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_hbllane_faults(dut):
    """Stuck, open and bridged lanes are marked exactly, and repaired in the map."""
    rng = make_rng("hbllane_faults")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test faults")
    await reset_all(dut)

    faults = BondFaults(rng)
    failed, _ = await run_training(dut, result, "clean lanes", faults)
    result.check(failed == 0, "clean lanes: lanes %s marked" % lanes_of(failed))

    # One of each kind at fixed places, neighbours across a group edge included
    faults = BondFaults(rng)
    faults.stuck[3] = 0
    faults.stuck[40] = 1
    faults.open.add(70)
    faults.bridges.append((33, "and"))  # group 0's top lane and group 1's first
    faults.bridges.append((140, "or"))
    failed, counts = await run_training(dut, result, "one of each", faults)
    result.check(
        failed == faults.mask(),
        "one of each: marked %s, faulted %s" % (lanes_of(failed), sorted(faults.lanes())),
    )
    log.info(
        "one of each: errors per faulted lane in %d cycles: %s",
        TRAIN_LEN,
        {lane: counts[lane] for lane in sorted(faults.lanes())},
    )

    for trial in range(4):
        faults = BondFaults(rng)
        add_random_faults(rng, faults)
        label = "random faults %d" % trial
        failed, counts = await run_training(dut, result, label, faults)
        result.check(
            failed == faults.mask(),
            "%s: marked %s, faulted %s" % (label, lanes_of(failed), sorted(faults.lanes())),
        )
        least = min(counts[lane] for lane in faults.lanes()) if faults.lanes() else None
        log.info("%s: %d faulted lanes, fewest errors on one of them %s", label, len(faults.lanes()), least)
    result.finish()


@cocotb.test()
async def test_hbllane_random_flips(dut):
    """Random flips at one frame in 100 and in 1,000 mark no lane; a stuck lane among them is marked."""
    rng = make_rng("hbllane_random_flips")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test random flips")
    await reset_all(dut)

    for rate in (1 / 100, 1 / 1000):
        for trial in range(3):
            faults = BondFaults(rng)
            faults.flip_rate = rate
            label = "flips 1/%d window %d" % (round(1 / rate), trial)
            failed, counts = await run_training(dut, result, label, faults)
            result.check(failed == 0, "%s: lanes %s marked by random flips" % (label, lanes_of(failed)))
            log.info("%s: %d flips, most errors on one lane %d", label, faults.flips, max(counts))

    faults = BondFaults(rng)
    faults.flip_rate = 1 / 100
    lane = rng.randrange(PHYS_LANES)
    faults.stuck[lane] = rng.getrandbits(1)
    failed, _ = await run_training(dut, result, "flips 1/100 with lane %d stuck" % lane, faults)
    result.check(failed == 1 << lane, "flips with a stuck lane: marked %s, expected [%d]" % (lanes_of(failed), lane))
    result.finish()


@cocotb.test()
async def test_hbllane_disable(dut):
    """The lane disable mask is OR-ed into the failed lanes."""
    rng = make_rng("hbllane_disable")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test disable")
    await reset_all(dut)

    disable = failed_mask(random_groups(rng))
    failed, _ = await run_training(dut, result, "disable only", BondFaults(rng), disable=disable)
    result.check(failed == disable, "disable only: marked %s" % lanes_of(failed))

    # A disabled lane next to a faulted one in each of a few groups
    faults = BondFaults(rng)
    disable = 0
    for g in rng.sample(range(NUM_GROUPS), 5):
        base = g * GROUP_PHYS + rng.randrange(GROUP_PHYS - 1)
        disable |= 1 << base
        faults.stuck[base + 1] = rng.getrandbits(1)
    failed, _ = await run_training(dut, result, "disable and stuck", faults, disable=disable)
    result.check(failed == disable | faults.mask(), "disable and stuck: marked %s" % lanes_of(failed))
    result.finish()


@cocotb.test()
async def test_hbllane_unrepairable(dut):
    """A third failed lane in a group clears rx_map_ok_o."""
    rng = make_rng("hbllane_unrepairable")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test unrepairable")
    await reset_all(dut)

    for trial in range(3):
        faults = BondFaults(rng)
        group = rng.randrange(NUM_GROUPS)
        positions = rng.sample(range(GROUP_PHYS), 3 + trial)
        for position in positions:
            faults.stuck[group * GROUP_PHYS + position] = rng.getrandbits(1)
        label = "%d failed in group %d" % (len(positions), group)
        failed, _ = await run_training(dut, result, label, faults)
        result.check(failed == faults.mask(), "%s: marked %s" % (label, lanes_of(failed)))
        result.check(read_int(dut.rx_map_ok_o) == 0, "%s: rx_map_ok_o high" % label)

    # Three in a group by the disable mask alone, and two in another stays fine
    disable = (7 << (5 * GROUP_PHYS + 10)) | (3 << (9 * GROUP_PHYS))
    await run_training(dut, result, "three disabled", BondFaults(rng), disable=disable)
    result.check(read_int(dut.rx_map_ok_o) == 0, "three disabled: rx_map_ok_o high")
    await run_training(dut, result, "repairable again", BondFaults(rng))
    result.check(read_int(dut.rx_map_ok_o) == 1, "repairable again: rx_map_ok_o low")
    result.finish()


class ExactErrors:
    """Flips chosen lanes in chosen pattern cycles, so each lane errs an exact number of times."""

    def __init__(self, plan):
        self.plan = plan  # lane: set of cycles
        self.cycle = 0

    def lanes(self):
        return set(self.plan)

    def apply(self, word):
        for lane, cycles in self.plan.items():
            if self.cycle in cycles:
                word ^= 1 << lane
        self.cycle += 1
        return word


@cocotb.test()
async def test_hbllane_limit_and_length(dut):
    """Errors just below and at the limit, other limits, and short windows."""
    rng = make_rng("hbllane_limit_and_length")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test limit and length")
    await reset_all(dut)

    for train_len, limit in ((64, 8), (200, 1), (37, 3), (2, 1), (1, 1), (16, 255), (16, 0)):
        plan = {}
        for lane in rng.sample(range(PHYS_LANES), 6):
            errors = rng.choice([max(limit - 1, 0), limit, limit + 1, 1])
            errors = min(errors, train_len)
            plan[lane] = set(rng.sample(range(train_len), errors))
        label = "window %d limit %d" % (train_len, limit)
        failed, _ = await run_training(dut, result, label, ExactErrors(plan), train_len=train_len, limit=limit)
        expected = 0
        for lane, cycles in plan.items():
            if len(cycles) >= max(limit, 1):
                expected |= 1 << lane
        result.check(failed == expected, "%s: marked %s" % (label, lanes_of(failed)[:12]))
    result.finish()


@cocotb.test()
async def test_hbllane_limit_lowered(dut):
    """A limit lowered in mid-window below a lane's count fails that lane."""
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test limit lowered")
    await reset_all(dut)

    lane = 34 * 4 + 7
    plan = {lane: {3, 20, 41, 77, 130}}
    failed, counts = await run_training(
        dut, result, "limit 20 then 3", ExactErrors(plan), limit=20, limit_writes={512: 3}
    )
    result.check(counts[lane] == 5, "limit 20 then 3: the model counted %d errors" % counts[lane])
    result.check(failed == 1 << lane, "limit 20 then 3: marked %s, expected [%d]" % (lanes_of(failed), lane))

    # The count stays put once at the lowered limit, and a lane below it passes
    other = 34 * 9 + 30
    plan = {lane: {5, 9, 100, 600, 700, 900}, other: {10, 11}}
    failed, _ = await run_training(
        dut, result, "limit 20 then 3, errors after", ExactErrors(plan), limit=20, limit_writes={512: 3}
    )
    result.check(failed == 1 << lane, "limit 20 then 3, errors after: marked %s" % lanes_of(failed))
    dut.lane_err_limit_i.value = LANE_ERR_LIMIT
    result.finish()


@cocotb.test()
async def test_hbllane_reset_mid_window(dut):
    """Reset in mid-window clears the checker, and a window started in the first cycle after reset is whole."""
    rng = make_rng("hbllane_reset_mid_window")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_lane_test reset")
    await reset_all(dut)

    faults = BondFaults(rng)
    faults.stuck[100] = 1
    await run_training(dut, result, "before reset", faults, train_len=128)

    # Start a window, stop it by reset half way
    await after_edge()
    dut.tx_start_i.value = 1
    await RisingEdge(dut.clk_i)
    await after_edge()
    dut.tx_start_i.value = 0
    dut.rx_start_i.value = 1
    await RisingEdge(dut.clk_i)
    await after_edge()
    dut.rx_start_i.value = 0
    dut.test_bond_i.value = PHYS_MASK
    await ClockCycles(dut.clk_i, 50)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    await settle()
    result.check(read_int(dut.tx_pattern_o) == 0, "pattern lanes not low in reset")
    result.check(read_int(dut.failed_o) == 0, "failed_o not clear in reset")
    result.check(read_int(dut.rx_done_o) == 0, "rx_done_o high in reset")
    result.check(read_int(dut.test_map_o) == 0 and read_int(dut.rx_map_ok_o) == 1, "map not empty in reset")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.test_bond_i.value = 0
    await RisingEdge(dut.clk_i)

    # run_training starts in the first cycle out of reset
    faults = BondFaults(rng)
    faults.bridges.append((200, "and"))
    failed, _ = await run_training(dut, result, "after reset", faults, train_len=256)
    result.check(failed == faults.mask(), "after reset: marked %s" % lanes_of(failed))
    result.finish()


# -----------------------------------------------------------------------------
# Sideband
# -----------------------------------------------------------------------------
def split_link(word):
    """(partial idle, partial temperature maximum, state word) of one sideband link."""
    state = word & ((1 << STATE_W) - 1)
    temp = (word >> STATE_W) & ((1 << TEMP_W) - 1)
    idle = word >> (STATE_W + TEMP_W)
    return idle, temp, state


def join_link(idle, temp, state):
    return (idle << (STATE_W + TEMP_W)) | (temp << STATE_W) | state


def corrupt(rng, word, field):
    if field == "partial":
        return word ^ (1 << rng.randrange(STATE_W, SB_W))
    return word ^ (1 << rng.randrange(STATE_W))


@cocotb.test()
async def test_hbllane_sideband(dut):
    """Copies out, compare, safe substitution and the mismatch event."""
    rng = make_rng("hbllane_sideband")
    log = logging.getLogger("cocotb.hbllane")
    result = Mismatches(log, "sw_hbl_sideband")
    await reset_all(dut)

    # Model state: registered partial, last good word, registered event
    partial = (0, 0)
    last_state = RESET_STATE_WORD
    mismatch = 0
    counts = {"good": 0, "partial bad": 0, "state bad": 0, "inactive": 0}
    for cycle in range(3000):
        if cycle == 1500:
            # Reset in mid-traffic, then traffic from the first cycle after it
            # The link is never active in reset
            await FallingEdge(dut.clk_i)
            dut.rst_ni.value = 0
            dut.active_i.value = 0
            await ClockCycles(dut.clk_i, 2)
            await settle()
            result.check(
                read_int(dut.node_sb_o) == RESET_STATE_WORD,
                "node_sb_o in reset is 0x%x, not the reset state word" % read_int(dut.node_sb_o),
            )
            result.check(read_int(dut.mismatch_o) == 0, "mismatch_o high in reset")
            await FallingEdge(dut.clk_i)
            dut.rst_ni.value = 1
            await RisingEdge(dut.clk_i)
            partial, last_state, mismatch = (0, 0), RESET_STATE_WORD, 0
        await after_edge()
        node = rng.getrandbits(SB_W)
        dut.node_sb_i.value = node

        link = rng.getrandbits(SB_W)
        if rng.random() < 0.3:
            # Keep temperatures moving up and down
            idle, temp, state = split_link(link)
            link = join_link(idle, rng.randrange(1 << TEMP_W), state)
        first, second = link, link
        kind = rng.random()
        if kind < 0.1:
            second = corrupt(rng, link, "partial")
        elif kind < 0.2:
            first = corrupt(rng, link, "state")
        elif kind < 0.25:
            first = corrupt(rng, link, "partial")
            second = corrupt(rng, link, "state")
        elif kind < 0.3:
            # A silent peer leaves every lane low, and the second copy is
            # sent inverted, so the copies differ in both fields
            first, second = 0, SB_MASK
        # Every third stretch of 200 cycles trains now and then
        if (cycle // 200) % 3 == 2:
            active = int(rng.random() < 0.5)
        else:
            active = int(rng.random() < 0.97)
        dut.rx_sb_i.value = ((second ^ SB_MASK) << SB_W) | first
        dut.active_i.value = active
        await settle()

        label = "cycle %d" % cycle
        result.check(
            read_int(dut.tx_sb_o) == ((node ^ SB_MASK) << SB_W) | node,
            "%s: tx_sb_o not the copy and its inverse" % label,
        )

        f_idle, f_temp, f_state = split_link(first)
        s_idle, s_temp, s_state = split_link(second)
        partial_good = active and (f_idle, f_temp) == (s_idle, s_temp)
        state_good = active and f_state == s_state
        state_now = f_state if state_good else last_state
        out_idle, out_temp, out_state = split_link(read_int(dut.node_sb_o))
        result.check(
            (out_idle, out_temp) == partial,
            "%s: partial (%d, %d), expected (%d, %d)" % (label, out_idle, out_temp, partial[0], partial[1]),
        )
        result.check(out_state == state_now, "%s: state word 0x%07x, expected 0x%07x" % (label, out_state, state_now))
        seen_mismatch = read_int(dut.mismatch_o)
        result.check(seen_mismatch == mismatch, "%s: mismatch_o = %d, expected %d" % (label, seen_mismatch, mismatch))

        if not active:
            counts["inactive"] += 1
        elif partial_good and state_good:
            counts["good"] += 1
        else:
            counts["partial bad" if not partial_good else "state bad"] += 1
        partial = (f_idle, f_temp) if partial_good else (0, partial[1])
        last_state = state_now
        mismatch = int(bool(active) and not (partial_good and state_good))
        await RisingEdge(dut.clk_i)

    log.info("sideband cycles by case: %s", counts)
    assert min(counts.values()) > 100, "sideband stimulus misses a case: %s" % counts
    result.finish()

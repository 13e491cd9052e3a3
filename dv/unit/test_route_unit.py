# =============================================================================
# test_route_unit.py : routing function and output selection tests
# =============================================================================

import itertools
import logging

import cocotb
from cocotb.triggers import RisingEdge, Timer

from sw_model.routing import (
    DOWN,
    EAST,
    LOCAL,
    NORTH,
    SOUTH,
    UP,
    WEST,
    MODE_THB,
    MODE_TRB,
    route_mask,
    step,
)
from unit_common import (
    COORD_W,
    CREDIT_W,
    HEADER_W,
    MESH,
    MZ,
    NUM_PORTS,
    PORT_W,
    Mismatches,
    after_edge,
    make_rng,
    pack,
    pack_coord,
    pack_header,
    read_int,
    run_params,
    settle,
    start_clock_and_reset,
    unpack,
)

LANES = 256

# Cycles of the selection test where a reset pulse starts
RESET_AT = (1000, 2500)

# Tie order of output selection, Local last since it only ever stands alone
SELECT_ORDER = (DOWN, EAST, WEST, NORTH, SOUTH, UP, LOCAL)
PORT_NAMES = ("E", "W", "N", "S", "U", "D", "L")

ALL_COORDS = [(x, y, z) for z in range(MESH[2]) for y in range(MESH[1]) for x in range(MESH[0])]

# Tr_B and Th_B with every L_th; Tr_B ignores L_th, which the sweep checks too
ROUTING_STATES = [(mode, lth) for mode in (MODE_TRB, MODE_THB) for lth in range(MZ + 1)]


def mask_text(mask):
    return "".join(PORT_NAMES[p] for p in range(NUM_PORTS) if mask >> p & 1) or "-"


def in_mesh(coord):
    return all(0 <= coord[i] < MESH[i] for i in range(3))


# -----------------------------------------------------------------------------
# Routing function (sw_route_fn, combinational)
# -----------------------------------------------------------------------------
async def check_route_cases(dut, cases, nonminimal, result):
    """Drives cases (cur, src, dst, mode, lth, extra) LANES at a time."""
    for start in range(0, len(cases), LANES):
        chunk = cases[start : start + LANES]
        lanes = chunk + [chunk[-1]] * (LANES - len(chunk))
        curs = [pack_coord(case[0]) for case in lanes]
        headers = []
        for cur, src, dst, mode, lth, extra in lanes:
            msg_class, epoch, old_mask = extra
            headers.append(pack_header(dst, src, msg_class, mode, lth, epoch, old_mask))
        dut.cur_i.value = pack(curs, COORD_W)
        dut.header_i.value = pack(headers, HEADER_W)
        await Timer(1, unit="ns")
        seen = unpack(read_int(dut.mask_o), NUM_PORTS, LANES)
        for lane, case in enumerate(chunk):
            cur, src, dst, mode, lth, _ = case
            expected = route_mask(cur, src, dst, mode, lth, MZ, nonminimal)
            result.check(
                seen[lane] == expected,
                "cur=%s src=%s dst=%s mode=%s lth=%d NONMINIMAL_EN=%d: expected %s, seen %s"
                % (
                    cur,
                    src,
                    dst,
                    "Th_B" if mode else "Tr_B",
                    lth,
                    nonminimal,
                    mask_text(expected),
                    mask_text(seen[lane]),
                ),
            )


def header_noise(rng):
    """Class, epoch and the incoming mask, which must not affect the result."""
    return (rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(NUM_PORTS))


@cocotb.test()
async def test_route_fn_sweep(dut):
    """Every (cur, dst) pair and every (cur, src) pair of 8x8x4 in every routing state."""
    nonminimal = run_params()["NONMINIMAL_EN"]
    rng = make_rng("route_fn_sweep")
    log = logging.getLogger("cocotb.route_fn")
    result = Mismatches(log, "sw_route_fn NONMINIMAL_EN=%d" % nonminimal)
    for mode, lth in ROUTING_STATES:
        # All (cur, dst) with a random source
        cases = [
            (cur, rng.choice(ALL_COORDS), dst, mode, lth, header_noise(rng))
            for cur, dst in itertools.product(ALL_COORDS, ALL_COORDS)
        ]
        await check_route_cases(dut, cases, nonminimal, result)
        # All (cur, src) with a random destination, for the source-dependent rules
        cases = [
            (cur, src, rng.choice(ALL_COORDS), mode, lth, header_noise(rng))
            for cur, src in itertools.product(ALL_COORDS, ALL_COORDS)
        ]
        await check_route_cases(dut, cases, nonminimal, result)
    result.finish()


@cocotb.test()
async def test_route_fn_random(dut):
    """Fully random headers, with the source often sharing the current layer or column."""
    nonminimal = run_params()["NONMINIMAL_EN"]
    rng = make_rng("route_fn_random")
    log = logging.getLogger("cocotb.route_fn")
    result = Mismatches(log, "sw_route_fn random NONMINIMAL_EN=%d" % nonminimal)
    cases = []
    for _ in range(LANES * 400):
        cur = rng.choice(ALL_COORDS)
        dst = rng.choice(ALL_COORDS)
        src = rng.choice(ALL_COORDS)
        if rng.random() < 0.3:
            src = (rng.choice((src[0], cur[0])), rng.choice((src[1], cur[1])), cur[2])
        mode, lth = rng.choice(ROUTING_STATES)
        cases.append((cur, src, dst, mode, lth, header_noise(rng)))
    await check_route_cases(dut, cases, nonminimal, result)
    result.finish()


# -----------------------------------------------------------------------------
# Route unit (sw_route_unit): selection and next-hop masks
# -----------------------------------------------------------------------------
def select_port(mask, vc, credits, free):
    """Output selection of the interface datasheet, section 5.2."""
    eligible = [
        port
        for port in SELECT_ORDER
        if mask >> port & 1 and free[port][vc] and credits[port][vc] > 0
    ]
    if not eligible:
        return None
    best = max(credits[port][vc] for port in eligible)
    return next(port for port in eligible if credits[port][vc] == best)


class RouteUnitStimulus:
    """Random candidates, credits and ownership for one cycle."""

    def __init__(self, rng, num_vcs, node):
        self.rng = rng
        self.num_vcs = num_vcs
        self.node = node

    def candidate_mask(self):
        rng = self.rng
        kind = rng.random()
        if kind < 0.5:
            # A mask the routing function gives at this node
            src = rng.choice(ALL_COORDS)
            dst = rng.choice(ALL_COORDS)
            mode, lth = rng.choice(ROUTING_STATES)
            return route_mask(self.node, src, dst, mode, lth, MZ, True)
        if kind < 0.9:
            mask = 0
            while mask == 0:
                mask = rng.getrandbits(6)
            return mask
        if kind < 0.95:
            return 1 << LOCAL
        return 0x3F

    def credit(self, level):
        rng = self.rng
        if rng.random() < level:
            return rng.choice((0, 1, 5, 5, 3, 3))
        return rng.randint(0, 5)

    def cycle(self, tie_level):
        rng = self.rng
        n = NUM_PORTS * self.num_vcs
        stim = {
            "keep_valid": [int(rng.random() < 0.7) for _ in range(n)],
            "keep_mask": [self.candidate_mask() for _ in range(n)],
            "pop_valid": [int(rng.random() < 0.7) for _ in range(n)],
            "pop_mask": [self.candidate_mask() for _ in range(n)],
            "popped": [int(rng.random() < 0.5) for _ in range(n)],
            "credits": [self.credit(tie_level) for _ in range(n)],
            "free": [int(rng.random() < 0.75) for _ in range(n)],
        }
        return stim


def drive_route_unit(dut, stim):
    dut.cand_keep_valid_i.value = pack(stim["keep_valid"], 1)
    dut.cand_keep_mask_i.value = pack(stim["keep_mask"], NUM_PORTS)
    dut.cand_pop_valid_i.value = pack(stim["pop_valid"], 1)
    dut.cand_pop_mask_i.value = pack(stim["pop_mask"], NUM_PORTS)
    dut.vc_popped_i.value = pack(stim["popped"], 1)
    dut.out_credits_i.value = pack(stim["credits"], CREDIT_W)
    dut.out_free_i.value = pack(stim["free"], 1)


def idle_route_stimulus(num_vcs):
    n = NUM_PORTS * num_vcs
    return {
        "keep_valid": [0] * n,
        "keep_mask": [0] * n,
        "pop_valid": [0] * n,
        "pop_mask": [0] * n,
        "popped": [0] * n,
        "credits": [5] * n,
        "free": [1] * n,
    }


def random_header(rng):
    src = rng.choice(ALL_COORDS)
    dst = rng.choice(ALL_COORDS)
    mode, lth = rng.choice(ROUTING_STATES)
    noise = header_noise(rng)
    return (src, dst, mode, lth, noise)


@cocotb.test()
async def test_route_unit_selection(dut):
    """Registered selection of both candidates, picked by vc_popped_i in stage 2."""
    params = run_params()
    num_vcs = params["NUM_VCS"]
    rng = make_rng("route_unit_selection")
    log = logging.getLogger("cocotb.route_unit")
    result = Mismatches(log, "sw_route_unit selection NUM_VCS=%d" % num_vcs)
    n = NUM_PORTS * num_vcs

    node = rng.choice(ALL_COORDS)
    dut.node_coord_i.value = pack_coord(node)
    dut.xb_header_i.value = 0
    previous = idle_route_stimulus(num_vcs)
    drive_route_unit(dut, previous)
    await start_clock_and_reset(dut)

    stimulus = RouteUnitStimulus(rng, num_vcs, node)
    counts = {"valid": 0, "pop": 0, "tie": 0}
    reset_cycles = set()
    for cycle in range(4000):
        await after_edge()
        stim = stimulus.cycle(tie_level=0.6 if cycle % 2 else 0.1)
        drive_route_unit(dut, stim)

        # Reset under traffic: two cycles low, released early in the third
        if cycle in RESET_AT:
            dut.rst_ni.value = 0
            reset_cycles.update((cycle, cycle + 1, cycle + 2))
        elif cycle - 2 in RESET_AT:
            dut.rst_ni.value = 1
        await settle()
        if cycle in reset_cycles:
            previous = stim
            await RisingEdge(dut.clk_i)
            continue

        # Stage 2 of this cycle: selection registered from the previous cycle
        valid = unpack(read_int(dut.sel_valid_o), 1, n)
        ports = unpack(read_int(dut.sel_port_o), PORT_W, n)
        credits = [previous["credits"][o * num_vcs : (o + 1) * num_vcs] for o in range(NUM_PORTS)]
        free = [previous["free"][o * num_vcs : (o + 1) * num_vcs] for o in range(NUM_PORTS)]
        for index in range(n):
            port_in, vc = divmod(index, num_vcs)
            use_pop = stim["popped"][index]
            if use_pop:
                cand_valid = previous["pop_valid"][index]
                cand_mask = previous["pop_mask"][index]
            else:
                cand_valid = previous["keep_valid"][index]
                cand_mask = previous["keep_mask"][index]
            expected = select_port(cand_mask, vc, credits, free) if cand_valid else None
            if expected is not None:
                counts["valid"] += 1
                counts["pop"] += use_pop
                eligible_credits = [
                    credits[o][vc]
                    for o in range(NUM_PORTS)
                    if cand_mask >> o & 1 and free[o][vc] and credits[o][vc] > 0
                ]
                if eligible_credits.count(max(eligible_credits)) > 1:
                    counts["tie"] += 1
            ok = valid[index] == (expected is not None)
            if ok and expected is not None:
                ok = ports[index] == expected
            result.check(
                ok,
                "cycle %d input (%d,%d) %s candidate mask %s, credits %s, free %s: "
                "expected %s, seen valid=%d port=%s"
                % (
                    cycle,
                    port_in,
                    vc,
                    "pop" if use_pop else "keep",
                    mask_text(cand_mask) if cand_valid else "(invalid)",
                    [credits[o][vc] for o in range(NUM_PORTS)],
                    [free[o][vc] for o in range(NUM_PORTS)],
                    "none" if expected is None else PORT_NAMES[expected],
                    valid[index],
                    PORT_NAMES[ports[index]] if ports[index] < NUM_PORTS else ports[index],
                ),
            )
        previous = stim
        await RisingEdge(dut.clk_i)

    log.info(
        "selections checked: %d valid, %d from the pop candidate, %d with a credit tie",
        counts["valid"],
        counts["pop"],
        counts["tie"],
    )
    assert counts["tie"] > 100 and counts["pop"] > 100, "stimulus missed ties or pops"
    result.finish()


@cocotb.test()
async def test_route_unit_next_mask(dut):
    """Mask for the router beyond each output, from the crossing header."""
    params = run_params()
    nonminimal = params["NONMINIMAL_EN"]
    num_vcs = params["NUM_VCS"]
    rng = make_rng("route_unit_next_mask")
    log = logging.getLogger("cocotb.route_unit")
    result = Mismatches(log, "sw_route_unit next_mask NONMINIMAL_EN=%d" % nonminimal)

    drive_route_unit(dut, idle_route_stimulus(num_vcs))
    dut.node_coord_i.value = 0
    dut.xb_header_i.value = 0
    await start_clock_and_reset(dut)

    nodes = ALL_COORDS[:]
    rng.shuffle(nodes)
    for node in nodes:
        dut.node_coord_i.value = pack_coord(node)
        for _ in range(12):
            await after_edge()
            headers = [random_header(rng) for _ in range(NUM_PORTS)]
            dut.xb_header_i.value = pack(
                [
                    pack_header(dst, src, noise[0], mode, lth, noise[1], noise[2])
                    for src, dst, mode, lth, noise in headers
                ],
                HEADER_W,
            )
            await settle()
            seen = unpack(read_int(dut.next_mask_o), NUM_PORTS, NUM_PORTS)
            for port in range(NUM_PORTS - 1):
                neighbor = step(node, port)
                if not in_mesh(neighbor):
                    continue
                src, dst, mode, lth, _ = headers[port]
                expected = route_mask(neighbor, src, dst, mode, lth, MZ, nonminimal)
                result.check(
                    seen[port] == expected,
                    "node %s output %s (next router %s) src=%s dst=%s mode=%s lth=%d: "
                    "expected %s, seen %s"
                    % (
                        node,
                        PORT_NAMES[port],
                        neighbor,
                        src,
                        dst,
                        "Th_B" if mode else "Tr_B",
                        lth,
                        mask_text(expected),
                        mask_text(seen[port]),
                    ),
                )
            await RisingEdge(dut.clk_i)
    result.finish()

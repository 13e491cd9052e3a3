# =============================================================================
# test_allocators.py : VC allocator and switch allocator tests
# =============================================================================

import itertools
import logging

import cocotb
from cocotb.triggers import RisingEdge

from sw_model.routing import DOWN, EAST
from unit_common import (
    AGE_MAX,
    AGE_W,
    NUM_PORTS,
    PORT_W,
    VC_W,
    Mismatches,
    after_edge,
    make_rng,
    pack,
    read_int,
    run_params,
    settle,
    start_clock_and_reset,
    unpack,
)

PORT_NAMES = ("E", "W", "N", "S", "U", "D", "L")


# -----------------------------------------------------------------------------
# Stimulus profiles: request density, output spread, age range, free share
# -----------------------------------------------------------------------------
PROFILES = (
    # name       density  outputs  ages           free
    ("light",    0.2,     7,       range(16),     0.8),
    ("heavy",    0.8,     7,       range(16),     0.7),
    ("hotspot",  0.7,     2,       range(16),     0.9),
    ("ties",     0.7,     3,       (0, 1),        0.9),
    ("saturate", 0.9,     2,       (14, 15),      1.0),
)


async def reset_pulse(dut, cycle, start=200):
    """Reset under traffic in cycles start to start + 2; True while the cycle is skipped."""
    if cycle == start:
        dut.rst_ni.value = 0
    elif cycle == start + 2:
        dut.rst_ni.value = 1
    await settle()
    if start <= cycle <= start + 2:
        await RisingEdge(dut.clk_i)
        return True
    return False


class Request:
    """One input VC's request in one cycle."""

    __slots__ = ("port", "age", "spec", "va")

    def __init__(self, port, age, spec=False, va=False):
        self.port = port
        self.age = age
        self.spec = spec
        self.va = va

    def priority(self):
        # Non-speculative first, then the oldest
        return (0 if self.spec else 1, self.age)

    def text(self):
        return "%s%s age %d%s" % (
            "spec " if self.spec else "",
            PORT_NAMES[self.port],
            self.age,
            (" va=%d" % self.va) if self.spec else "",
        )


def requests_text(requests):
    parts = []
    for (port_in, vc), request in sorted(requests.items()):
        parts.append("(%d,%d):%s" % (port_in, vc, request.text()))
    return "; ".join(parts) or "none"


# -----------------------------------------------------------------------------
# VC allocator
# -----------------------------------------------------------------------------
def drive_vc_alloc(dut, num_vcs, requests, free, credit_ok):
    n = NUM_PORTS * num_vcs
    req = [0] * n
    ports = [0] * n
    ages = [0] * n
    for (port_in, vc), request in requests.items():
        index = port_in * num_vcs + vc
        req[index] = 1
        ports[index] = request.port
        ages[index] = request.age
    dut.req_i.value = pack(req, 1)
    dut.req_port_i.value = pack(ports, PORT_W)
    dut.age_i.value = pack(ages, AGE_W)
    dut.out_free_i.value = pack([free[o][v] for o in range(NUM_PORTS) for v in range(num_vcs)], 1)
    dut.out_credit_ok_i.value = pack(
        [credit_ok[o][v] for o in range(NUM_PORTS) for v in range(num_vcs)], 1
    )


def read_vc_grants(dut, num_vcs):
    bits = unpack(read_int(dut.grant_o), 1, NUM_PORTS * num_vcs)
    return {divmod(index, num_vcs) for index, bit in enumerate(bits) if bit}


def check_vc_grants(requests, free, credit_ok, grants, num_vcs):
    """Problems of one cycle's VC grants against the datasheet, section 5.3."""
    problems = []
    for port_in, vc in grants:
        if (port_in, vc) not in requests:
            problems.append("grant to (%d,%d) without a request" % (port_in, vc))
    for out in range(NUM_PORTS):
        for vc in range(num_vcs):
            contenders = [
                port_in
                for (port_in, req_vc), request in requests.items()
                if req_vc == vc and request.port == out
            ]
            granted = [p for p in contenders if (p, vc) in grants]
            available = free[out][vc] and credit_ok[out][vc]
            name = "output VC (%s,%d)" % (PORT_NAMES[out], vc)
            if not available:
                if granted:
                    problems.append(
                        "%s %s granted to %s"
                        % (name, "not free" if not free[out][vc] else "without credit", granted)
                    )
                continue
            if not contenders:
                continue
            if len(granted) != 1:
                problems.append("%s requested by %s, granted to %s" % (name, contenders, granted))
                continue
            oldest = max(requests[(p, vc)].age for p in contenders)
            if requests[(granted[0], vc)].age != oldest:
                problems.append(
                    "%s granted to input %d of age %d, oldest requester has age %d"
                    % (name, granted[0], requests[(granted[0], vc)].age, oldest)
                )
    return problems


def random_vc_cycle(rng, num_vcs, profile):
    _, density, spread, ages, free_share = profile
    outputs = rng.sample(range(NUM_PORTS), spread)
    requests = {}
    for port_in in range(NUM_PORTS):
        for vc in range(num_vcs):
            if rng.random() < density:
                requests[(port_in, vc)] = Request(rng.choice(outputs), rng.choice(ages))
    free = [[int(rng.random() < free_share) for _ in range(num_vcs)] for _ in range(NUM_PORTS)]
    credit_ok = [[int(rng.random() < 0.85) for _ in range(num_vcs)] for _ in range(NUM_PORTS)]
    return requests, free, credit_ok


@cocotb.test()
async def test_vc_alloc_random(dut):
    """Random requests: only free output VCs with credit, one grant each, oldest first."""
    num_vcs = run_params()["NUM_VCS"]
    rng = make_rng("vc_alloc_random")
    log = logging.getLogger("cocotb.vc_alloc")
    result = Mismatches(log, "sw_vc_alloc random NUM_VCS=%d" % num_vcs)
    drive_vc_alloc(dut, num_vcs, {}, [[0] * num_vcs] * NUM_PORTS, [[0] * num_vcs] * NUM_PORTS)
    await start_clock_and_reset(dut)

    grants_seen = 0
    for profile in PROFILES:
        for cycle in range(1500):
            await after_edge()
            requests, free, credit_ok = random_vc_cycle(rng, num_vcs, profile)
            drive_vc_alloc(dut, num_vcs, requests, free, credit_ok)
            if await reset_pulse(dut, cycle):
                continue
            grants = read_vc_grants(dut, num_vcs)
            grants_seen += len(grants)
            problems = check_vc_grants(requests, free, credit_ok, grants, num_vcs)
            result.check(
                not problems,
                "profile %s cycle %d: %s; requests %s"
                % (profile[0], cycle, "; ".join(problems), requests_text(requests)),
            )
            await RisingEdge(dut.clk_i)
    log.info("VC grants seen: %d", grants_seen)
    result.finish()


@cocotb.test()
async def test_vc_alloc_fairness(dut):
    """Equal ages on one output VC: each persistent requester wins within one round."""
    num_vcs = run_params()["NUM_VCS"]
    rng = make_rng("vc_alloc_fairness")
    log = logging.getLogger("cocotb.vc_alloc")
    result = Mismatches(log, "sw_vc_alloc fairness NUM_VCS=%d" % num_vcs)
    drive_vc_alloc(dut, num_vcs, {}, [[0] * num_vcs] * NUM_PORTS, [[0] * num_vcs] * NUM_PORTS)
    await start_clock_and_reset(dut)

    worst = 0
    for episode in range(24):
        out = rng.randrange(NUM_PORTS)
        vc = rng.randrange(num_vcs)
        group = sorted(rng.sample(range(NUM_PORTS), rng.randint(2, NUM_PORTS)))
        age = rng.choice((0, 7, AGE_MAX))
        waiting = {p: 0 for p in group}
        for cycle in range(20 * len(group)):
            await after_edge()
            # Contested output VC, plus noise on the other VCs and outputs
            requests = {(p, vc): Request(out, age) for p in group}
            for port_in in range(NUM_PORTS):
                for other_vc in range(num_vcs):
                    if (port_in, other_vc) not in requests and rng.random() < 0.5:
                        noise_out = rng.choice([o for o in range(NUM_PORTS) if o != out or other_vc != vc])
                        requests[(port_in, other_vc)] = Request(noise_out, rng.randrange(16))
            free = [[1] * num_vcs for _ in range(NUM_PORTS)]
            credit_ok = [[1] * num_vcs for _ in range(NUM_PORTS)]
            drive_vc_alloc(dut, num_vcs, requests, free, credit_ok)
            await settle()
            grants = read_vc_grants(dut, num_vcs)
            problems = check_vc_grants(requests, free, credit_ok, grants, num_vcs)
            result.check(not problems, "episode %d cycle %d: %s" % (episode, cycle, "; ".join(problems)))
            for p in group:
                waiting[p] = 0 if (p, vc) in grants else waiting[p] + 1
                worst = max(worst, waiting[p])
                # A requester among k of equal age waits at most k - 1 grants
                result.check(
                    waiting[p] < len(group),
                    "episode %d cycle %d: input %d waited %d cycles for output VC (%s,%d) "
                    "among %d requesters of age %d"
                    % (episode, cycle, p, waiting[p], PORT_NAMES[out], vc, len(group), age),
                )
            await RisingEdge(dut.clk_i)
    log.info("longest wait of a persistent requester: %d cycles", worst)
    result.finish()


async def review_starvation(dut, num_vcs, result, log, order, pinned_age, hold):
    """Inputs 2 and 3 may take output VC X or Y, input 4 needs X, X and Y free together."""
    vc = 0
    out_x, out_y = order
    masks = {2: (out_x, out_y), 3: (out_x, out_y), 4: (out_x,)}
    owned = {out_x: None, out_y: None}
    waiting = {2: True, 3: True, 4: True}
    age = {2: 0, 3: 0, 4: 0}
    selection = {2: None, 3: None, 4: None}
    hold_left = 0
    rounds = 0
    last_grant_round = {2: 0, 3: 0, 4: 0}
    grants_of = {2: 0, 3: 0, 4: 0}
    worst_gap = {2: 0, 3: 0, 4: 0}

    for cycle in range(4000):
        await after_edge()
        requests = {}
        for port_in in (2, 3, 4):
            if waiting[port_in] and selection[port_in] is not None:
                requests[(port_in, vc)] = Request(
                    selection[port_in], AGE_MAX if pinned_age else age[port_in]
                )
        free = [[1] * num_vcs for _ in range(NUM_PORTS)]
        for out in owned:
            free[out][vc] = int(owned[out] is None)
        credit_ok = [[1] * num_vcs for _ in range(NUM_PORTS)]
        drive_vc_alloc(dut, num_vcs, requests, free, credit_ok)
        await settle()
        grants = read_vc_grants(dut, num_vcs)
        problems = check_vc_grants(requests, free, credit_ok, grants, num_vcs)
        result.check(not problems, "review case cycle %d: %s" % (cycle, "; ".join(problems)))

        # Selection for the next cycle, from this cycle's ownership
        for port_in in (2, 3, 4):
            eligible = [o for o in (DOWN, EAST) if o in masks[port_in] and owned[o] is None]
            selection[port_in] = eligible[0] if eligible else None

        # Grants take the output VC, the others keep waiting
        for port_in, granted_vc in grants:
            if port_in in waiting and granted_vc == vc:
                out = requests[(port_in, vc)].port
                owned[out] = port_in
                waiting[port_in] = False
                grants_of[port_in] += 1
                last_grant_round[port_in] = rounds
        for port_in in (2, 3, 4):
            if waiting[port_in]:
                age[port_in] = min(AGE_MAX, age[port_in] + 1)

        # Both tails leave together, and the owners' next heads arrive
        if owned[out_x] is not None and owned[out_y] is not None:
            if hold_left == 0:
                hold_left = hold
            hold_left -= 1
            if hold_left == 0:
                for out in (out_x, out_y):
                    waiting[owned[out]] = True
                    age[owned[out]] = 0
                    owned[out] = None
                rounds += 1
                for port_in in (2, 3, 4):
                    gap = rounds - last_grant_round[port_in]
                    worst_gap[port_in] = max(worst_gap[port_in], gap)
        await RisingEdge(dut.clk_i)

    log.info(
        "review case X=%s Y=%s ages %s hold %d: %d rounds, grants %s, longest gaps in rounds %s",
        PORT_NAMES[out_x],
        PORT_NAMES[out_y],
        "pinned at 15" if pinned_age else "counting",
        hold,
        rounds,
        grants_of,
        worst_gap,
    )
    result.check(rounds > 50, "review case made only %d rounds" % rounds)
    for port_in in (2, 3, 4):
        # Three inputs share X: each must win within three rounds
        result.check(
            worst_gap[port_in] <= 3,
            "review case X=%s Y=%s ages %s: input %d went %d rounds without a grant (grants %s)"
            % (
                PORT_NAMES[out_x],
                PORT_NAMES[out_y],
                "pinned" if pinned_age else "counting",
                port_in,
                worst_gap[port_in],
                grants_of,
            ),
        )


@cocotb.test()
async def test_vc_alloc_review_starvation(dut):
    """Two outputs freed together, three inputs: no input starves."""
    num_vcs = run_params()["NUM_VCS"]
    log = logging.getLogger("cocotb.vc_alloc")
    result = Mismatches(log, "sw_vc_alloc review case NUM_VCS=%d" % num_vcs)
    drive_vc_alloc(dut, num_vcs, {}, [[0] * num_vcs] * NUM_PORTS, [[0] * num_vcs] * NUM_PORTS)
    await start_clock_and_reset(dut)
    for order in ((DOWN, EAST), (EAST, DOWN)):
        for pinned_age in (False, True):
            for hold in (4, 20):
                await review_starvation(dut, num_vcs, result, log, order, pinned_age, hold)
    result.finish()


# -----------------------------------------------------------------------------
# Switch allocator
# -----------------------------------------------------------------------------
def drive_sw_alloc(dut, num_vcs, requests):
    n = NUM_PORTS * num_vcs
    req = [0] * n
    spec = [0] * n
    ports = [0] * n
    ages = [0] * n
    va = [0] * n
    for (port_in, vc), request in requests.items():
        index = port_in * num_vcs + vc
        req[index] = 1
        spec[index] = int(request.spec)
        ports[index] = request.port
        ages[index] = request.age
        va[index] = int(request.va)
    dut.req_i.value = pack(req, 1)
    dut.req_spec_i.value = pack(spec, 1)
    dut.req_port_i.value = pack(ports, PORT_W)
    dut.age_i.value = pack(ages, AGE_W)
    dut.va_grant_i.value = pack(va, 1)


def read_sw_grants(dut):
    return {
        "in": unpack(read_int(dut.in_grant_o), 1, NUM_PORTS),
        "in_vc": unpack(read_int(dut.in_grant_vc_o), VC_W, NUM_PORTS),
        "out": unpack(read_int(dut.out_grant_o), 1, NUM_PORTS),
        "out_in": unpack(read_int(dut.out_grant_in_o), PORT_W, NUM_PORTS),
        "out_vc": unpack(read_int(dut.out_grant_vc_o), VC_W, NUM_PORTS),
    }


def check_sw_grants(requests, grants, num_vcs):
    """Problems of one cycle's switch grants against the datasheet, section 5.3.

    The input stage picks, per input, the best request by class and age, and
    the output stage picks the best stage-1 winner by the same order. Ties may
    go either way, so the check searches for any tie resolution that explains
    the grants. A speculative winner without its VC grant is dropped.
    """
    problems = []

    # Input and output views agree
    granted = {}
    for out in range(NUM_PORTS):
        if not grants["out"][out]:
            continue
        port_in = grants["out_in"][out]
        vc = grants["out_vc"][out]
        request = requests.get((port_in, vc)) if port_in < NUM_PORTS else None
        if port_in >= NUM_PORTS or not grants["in"][port_in] or grants["in_vc"][port_in] != vc:
            problems.append(
                "output %s grants (%d,%d) but the input view disagrees" % (PORT_NAMES[out], port_in, vc)
            )
        elif request is None:
            problems.append("output %s grants (%d,%d), which has no request" % (PORT_NAMES[out], port_in, vc))
        elif request.port != out:
            problems.append(
                "output %s grants (%d,%d), which requested %s"
                % (PORT_NAMES[out], port_in, vc, PORT_NAMES[request.port])
            )
        else:
            granted[port_in] = vc
    for port_in in range(NUM_PORTS):
        if grants["in"][port_in] and port_in not in granted:
            problems.append(
                "input %d granted VC %d with no matching output grant" % (port_in, grants["in_vc"][port_in])
            )
    if problems:
        return problems

    # Speculative grants only with their VC grant
    for port_in, vc in granted.items():
        request = requests[(port_in, vc)]
        if request.spec and not request.va:
            problems.append("speculative (%d,%d) granted without its VC grant" % (port_in, vc))

    # Input stage: the granted VC is among the best of its input
    winners = {}
    for port_in in range(NUM_PORTS):
        own = {vc: r for (p, vc), r in requests.items() if p == port_in}
        if not own:
            continue
        best = max(r.priority() for r in own.values())
        winners[port_in] = sorted(vc for vc, r in own.items() if r.priority() == best)
    for port_in, vc in granted.items():
        if vc not in winners[port_in]:
            problems.append(
                "input %d granted VC %d, but its best requests are VCs %s" % (port_in, vc, winners[port_in])
            )
    if problems:
        return problems

    # Output stage: some tie resolution of the ungranted inputs explains every output
    open_inputs = [p for p in winners if p not in granted]
    for choice in itertools.product(*[winners[p] for p in open_inputs]):
        picks = dict(granted)
        picks.update(zip(open_inputs, choice))
        consistent = True
        for out in range(NUM_PORTS):
            contenders = [p for p, vc in picks.items() if requests[(p, vc)].port == out]
            if not contenders:
                continue
            best = max(requests[(p, picks[p])].priority() for p in contenders)
            top = [p for p in contenders if requests[(p, picks[p])].priority() == best]
            if grants["out"][out]:
                consistent = grants["out_in"][out] in top
            else:
                consistent = any(
                    requests[(p, picks[p])].spec and not requests[(p, picks[p])].va for p in top
                )
            if not consistent:
                break
        if consistent:
            return problems
    problems.append("no tie resolution of the separable order gives these grants")
    return problems


def grants_text(grants):
    parts = []
    for out in range(NUM_PORTS):
        if grants["out"][out]:
            parts.append("%s<-(%d,%d)" % (PORT_NAMES[out], grants["out_in"][out], grants["out_vc"][out]))
    return " ".join(parts) or "none"


def random_sw_cycle(rng, num_vcs, profile, spec_share, va_share):
    _, density, spread, ages, _ = profile
    outputs = rng.sample(range(NUM_PORTS), spread)
    requests = {}
    taken = set()
    for port_in in range(NUM_PORTS):
        for vc in range(num_vcs):
            if rng.random() >= density:
                continue
            spec = rng.random() < spec_share
            out = rng.choice(outputs)
            # At most one VC grant per output VC, as the VC allocator gives
            va = spec and (out, vc) not in taken and rng.random() < va_share
            if va:
                taken.add((out, vc))
            requests[(port_in, vc)] = Request(out, rng.choice(ages), spec, va)
    return requests


@cocotb.test()
async def test_sw_alloc_random(dut):
    """Random requests: consistent views, legal grants, class then age priority."""
    num_vcs = run_params()["NUM_VCS"]
    rng = make_rng("sw_alloc_random")
    log = logging.getLogger("cocotb.sw_alloc")
    result = Mismatches(log, "sw_sw_alloc random NUM_VCS=%d" % num_vcs)
    drive_sw_alloc(dut, num_vcs, {})
    await start_clock_and_reset(dut)

    counts = {"grants": 0, "spec_grants": 0, "dropped": 0}
    for profile in PROFILES:
        for spec_share, va_share in ((0.0, 0.0), (0.5, 0.6), (1.0, 0.5), (0.3, 1.0)):
            for cycle in range(300):
                await after_edge()
                requests = random_sw_cycle(rng, num_vcs, profile, spec_share, va_share)
                drive_sw_alloc(dut, num_vcs, requests)
                if await reset_pulse(dut, cycle):
                    continue
                grants = read_sw_grants(dut)
                problems = check_sw_grants(requests, grants, num_vcs)
                result.check(
                    not problems,
                    "profile %s spec %.1f cycle %d: %s; grants %s; requests %s"
                    % (
                        profile[0],
                        spec_share,
                        cycle,
                        "; ".join(problems),
                        grants_text(grants),
                        requests_text(requests),
                    ),
                )
                for out in range(NUM_PORTS):
                    if grants["out"][out]:
                        counts["grants"] += 1
                        request = requests.get((grants["out_in"][out], grants["out_vc"][out]))
                        if request is not None and request.spec:
                            counts["spec_grants"] += 1
                counts["dropped"] += sum(1 for r in requests.values() if r.spec and not r.va)
                await RisingEdge(dut.clk_i)
    log.info("switch grants %d, speculative %d", counts["grants"], counts["spec_grants"])
    result.finish()


@cocotb.test()
async def test_sw_alloc_fairness(dut):
    """Persistent requests of equal age: each input VC is served within a bound."""
    num_vcs = run_params()["NUM_VCS"]
    rng = make_rng("sw_alloc_fairness")
    log = logging.getLogger("cocotb.sw_alloc")
    result = Mismatches(log, "sw_sw_alloc fairness NUM_VCS=%d" % num_vcs)
    drive_sw_alloc(dut, num_vcs, {})
    await start_clock_and_reset(dut)

    # Round robin in both stages: an output serves each input within NUM_PORTS
    # grants, and an input serves each of its VCs within NUM_VCS of its grants
    bound = NUM_PORTS * num_vcs
    worst = 0
    for episode in range(16):
        spec = episode % 4 == 3
        spread = rng.choice((1, 2, 3, NUM_PORTS))
        outputs = rng.sample(range(NUM_PORTS), spread)
        age = rng.choice((0, AGE_MAX))
        members = [
            (p, vc) for p in range(NUM_PORTS) for vc in range(num_vcs) if rng.random() < 0.8
        ]
        ports = {member: rng.choice(outputs) for member in members}
        waiting = {member: 0 for member in members}
        for cycle in range(6 * bound):
            await after_edge()
            # Speculative episodes hold one VC grant per output VC
            requests = {}
            taken = set()
            for member in members:
                out = ports[member]
                va = spec and (out, member[1]) not in taken
                if spec and not va:
                    continue
                taken.add((out, member[1]))
                requests[member] = Request(out, age, spec, va)
            drive_sw_alloc(dut, num_vcs, requests)
            await settle()
            grants = read_sw_grants(dut)
            problems = check_sw_grants(requests, grants, num_vcs)
            result.check(
                not problems,
                "fairness episode %d cycle %d: %s; grants %s"
                % (episode, cycle, "; ".join(problems), grants_text(grants)),
            )
            for member in requests:
                port_in, vc = member
                served = grants["in"][port_in] and grants["in_vc"][port_in] == vc
                waiting[member] = 0 if served else waiting[member] + 1
                worst = max(worst, waiting[member])
                result.check(
                    waiting[member] < bound,
                    "fairness episode %d cycle %d: input VC (%d,%d) to %s waited %d cycles"
                    % (episode, cycle, port_in, vc, PORT_NAMES[ports[member]], waiting[member]),
                )
            await RisingEdge(dut.clk_i)
    log.info("longest wait of a persistent request: %d cycles (bound %d)", worst, bound)
    result.finish()

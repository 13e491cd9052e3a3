# =============================================================================
# cdg.py : channel dependency graph and path checks per routing state
# =============================================================================

import itertools
from typing import Dict, List, NamedTuple, Optional, Tuple

from .routing import (
    LOCAL,
    PORT_NAMES,
    RoutingState,
    hop_bound,
    in_mesh,
    route,
    step,
)

Channel = Tuple[Tuple[int, int, int], int]


class Dependency(NamedTuple):
    before: Channel
    after: Channel
    src: Tuple[int, int, int]
    dst: Tuple[int, int, int]


class StateReport(NamedTuple):
    state: RoutingState
    mesh: Tuple[int, int, int]
    channels: int
    dependencies: int
    cycle: Optional[List[Dependency]]
    problems: List[str]
    longest_excess: int


def channel_name(channel: Channel) -> str:
    (x, y, z), port = channel
    return "(%d,%d,%d).%s" % (x, y, z, PORT_NAMES[port])


def describe_cycle(cycle: List[Dependency]) -> str:
    lines = []
    for dep in cycle:
        lines.append(
            "%s -> %s by packet %s to %s"
            % (channel_name(dep.before), channel_name(dep.after), dep.src, dep.dst)
        )
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Per-packet walk
# -----------------------------------------------------------------------------
def _walk_packet(state, mesh, src, dst, deps, problems, route_cache):
    """Explores every path of one packet and records its dependencies.

    Returns the longest path in hops, or None when a path is broken.
    """
    mz = mesh[2]
    longest: Dict[tuple, int] = {}
    on_stack = set()
    incoming: Dict[tuple, set] = {}
    broken = False

    def ports_at(cur):
        ports = route_cache.get(cur)
        if ports is None:
            ports = route(cur, src, dst, state.mode, state.lth, mz, state.nonminimal)
            route_cache[cur] = ports
        return ports

    def visit(cur):
        nonlocal broken
        if cur in longest:
            return longest[cur]
        if cur in on_stack:
            problems.append("packet %s->%s revisits %s" % (src, dst, cur))
            broken = True
            return 0
        on_stack.add(cur)
        ports = ports_at(cur)
        best = 0
        if not ports:
            problems.append("empty set at %s for %s->%s" % (cur, src, dst))
            broken = True
        for port in ports:
            if port == LOCAL:
                if tuple(cur) != tuple(dst):
                    problems.append("Local at %s for %s->%s" % (cur, src, dst))
                    broken = True
                continue
            nxt = step(cur, port)
            if not in_mesh(nxt, mesh):
                problems.append(
                    "port %s leaves the mesh at %s for %s->%s"
                    % (PORT_NAMES[port], cur, src, dst)
                )
                broken = True
                continue
            incoming.setdefault(nxt, set()).add((cur, port))
            best = max(best, 1 + visit(nxt))
        on_stack.discard(cur)
        longest[cur] = best
        return best

    length = visit(tuple(src))

    # Dependencies: every channel into a node to every channel out of it
    for node, chans_in in incoming.items():
        outs = [p for p in ports_at(node) if p != LOCAL]
        for chan_in in chans_in:
            for port in outs:
                key = (chan_in, (node, port))
                if key not in deps:
                    deps[key] = (src, dst)
    return None if broken else length


# -----------------------------------------------------------------------------
# Cycle search
# -----------------------------------------------------------------------------
def _find_cycle(edges: Dict[Channel, List[Channel]]) -> Optional[List[Channel]]:
    """Kahn's algorithm, then a walk inside what remains to show one cycle."""
    indegree: Dict[Channel, int] = {}
    for before, afters in edges.items():
        indegree.setdefault(before, 0)
        for after in afters:
            indegree[after] = indegree.get(after, 0) + 1
    ready = [c for c, n in indegree.items() if n == 0]
    removed = 0
    while ready:
        chan = ready.pop()
        removed += 1
        for after in edges.get(chan, ()):
            indegree[after] -= 1
            if indegree[after] == 0:
                ready.append(after)
    if removed == len(indegree):
        return None

    # Every remaining channel has a remaining predecessor, so walking
    # successors inside the remainder must close a cycle
    remaining = {c for c, n in indegree.items() if n > 0}
    start = next(iter(remaining))
    order: List[Channel] = []
    seen: Dict[Channel, int] = {}
    chan = start
    while chan not in seen:
        seen[chan] = len(order)
        order.append(chan)
        chan = next(a for a in edges.get(chan, ()) if a in remaining)
    return order[seen[chan]:] + [chan]


# -----------------------------------------------------------------------------
# State analysis
# -----------------------------------------------------------------------------
def analyze_state(state: RoutingState, mesh=(8, 8, 4)) -> StateReport:
    nodes = list(itertools.product(range(mesh[0]), range(mesh[1]), range(mesh[2])))
    deps: Dict[tuple, tuple] = {}
    problems: List[str] = []
    route_cache: Dict[tuple, frozenset] = {}
    excess = 0
    for src in nodes:
        for dst in nodes:
            route_cache.clear()
            length = _walk_packet(state, mesh, src, dst, deps, problems, route_cache)
            if length is None:
                continue
            over = length - hop_bound(src, dst, mesh[2])
            excess = max(excess, over)
            if over > 0:
                problems.append(
                    "path of %d hops for %s->%s exceeds the bound %d"
                    % (length, src, dst, hop_bound(src, dst, mesh[2]))
                )
            if len(problems) > 50:
                break

    edges: Dict[Channel, List[Channel]] = {}
    for before, after in deps:
        edges.setdefault(before, []).append(after)
    cycle_channels = _find_cycle(edges)
    cycle = None
    if cycle_channels is not None:
        cycle = []
        for before, after in zip(cycle_channels, cycle_channels[1:]):
            src, dst = deps[(before, after)]
            cycle.append(Dependency(before, after, src, dst))

    channels = {c for pair in deps for c in pair}
    return StateReport(
        state=state,
        mesh=tuple(mesh),
        channels=len(channels),
        dependencies=len(deps),
        cycle=cycle,
        problems=problems,
        longest_excess=excess,
    )


def summary(report: StateReport) -> str:
    text = "%-26s mesh %dx%dx%d: %5d channels, %6d dependencies, %s, longest excess %d" % (
        report.state.label(),
        *report.mesh,
        report.channels,
        report.dependencies,
        "acyclic" if report.cycle is None else "CYCLE of %d" % len(report.cycle),
        report.longest_excess,
    )
    if report.cycle is not None:
        text += "\n" + describe_cycle(report.cycle)
    for problem in report.problems[:10]:
        text += "\n  " + problem
    return text


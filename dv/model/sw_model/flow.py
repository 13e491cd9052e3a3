# =============================================================================
# flow.py : sending rule and local port admission figures
# =============================================================================

from typing import List

CLASS_SLOTS = 10
GUARANTEED_SLOTS = 2
VC_SLOTS = 8
CREDIT_LOOP = 5


def free_count(outstanding: int, other: int, thermal_en: bool = True) -> int:
    """Flits the sending rule still allows on a VC with the given outstanding
    count, next to the other epoch VC of its class."""
    if not thermal_en:
        return VC_SLOTS - outstanding
    return CLASS_SLOTS - max(other, GUARANTEED_SLOTS) - outstanding


def admission_period(length: int) -> int:
    """Cycles between starts of a source that waits until the space covers
    the whole packet, with the router forwarding every flit at once."""
    return max(length, 2 * length - 4)


def transient_times(length: int, packets: int = 12) -> List[int]:
    """Link cycles of a stream of equal packets on a new VC whose old VC of
    the class holds eight. With two flits outstanding a flit waits for the
    credit of the flit two places before it, a credit loop later for a body
    flit and one cycle more for a head, and never goes in the same cycle as
    the flit before it."""
    window = free_count(0, VC_SLOTS)
    times: List[int] = []
    for n in range(length * packets):
        cycle = times[-1] + 1 if times else 0
        if n >= window:
            wait = CREDIT_LOOP + (1 if n % length == 0 else 0)
            cycle = max(cycle, times[n - window] + wait)
        times.append(cycle)
    return times


def transient_period(length: int) -> int:
    """Cycles per packet of that stream once it has settled."""
    times = transient_times(length, 6)
    return (times[4 * length] - times[2 * length]) // 2


def transient_gaps(length: int) -> List[int]:
    """Cycles from each flit of the fifth packet to the next flit. Packets of
    an odd length alternate between two such lists."""
    times = transient_times(length, 6)
    return [times[n + 1] - times[n] for n in range(4 * length, 5 * length)]


def transient_rate(length: int = 8) -> float:
    """Flits per cycle of that stream."""
    return length / transient_period(length)


def source_starts(length: int, whole_packet: bool, packets: int = 12) -> List[int]:
    """Start cycles of a source on one VC of an idle class. A beat accepted in
    cycle t is held by the NI and sent in t+1, and its credit is usable again
    in t+CREDIT_LOOP, so it counts against the space in cycles t+1 to
    t+CREDIT_LOOP-1. A packet starts when the space covers all of it, or any
    non-zero space, and its beats are accepted one per cycle while the space
    allows."""
    accepted: List[int] = []
    starts: List[int] = []
    cycle = 0
    while len(starts) < packets:
        outstanding = sum(1 for t in accepted if t + 1 <= cycle <= t + CREDIT_LOOP - 1)
        space = free_count(outstanding, 0)
        need = length if whole_packet else 1
        if space >= need:
            starts.append(cycle)
            beat = 0
            while beat < length:
                outstanding = sum(1 for t in accepted if t + 1 <= cycle <= t + CREDIT_LOOP - 1)
                if free_count(outstanding, 0) > 0:
                    accepted.append(cycle)
                    beat += 1
                cycle += 1
        else:
            cycle += 1
    return starts

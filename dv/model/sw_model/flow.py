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


def transient_rate() -> float:
    """Flits per cycle of a new VC whose old VC of the class holds eight."""
    return free_count(0, VC_SLOTS) / CREDIT_LOOP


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

# =============================================================================
# memory.py : tile memory image and the testbench memory's own rules
# =============================================================================

from typing import Dict, FrozenSet, Iterable, Set, Union

from .axi import OKAY, SLVERR, PAGE_BYTES

# The testbench memory answers SLVERR for every beat in this local page and
# drops the writes there, so that memory errors travel back to the requester
ERROR_PAGE_OFFSET = 0xF000

Value = Union[int, FrozenSet[int]]


def initial_byte(tile: int, offset: int) -> int:
    word = (offset * 0x9E3779B1 + tile * 0x85EBCA77) & 0xFFFFFFFF
    return (word >> 13) & 0xFF


def memory_resp(offset: int) -> int:
    return SLVERR if offset // PAGE_BYTES == ERROR_PAGE_OFFSET // PAGE_BYTES else OKAY


def memory_rtrace(trace: int, beat_addr: int, size: int) -> int:
    """RTRACE of one beat as the testbench memory gives it."""
    return (trace ^ (beat_addr >> size)) & 1


def memory_btrace(trace: int) -> int:
    return trace & 1


# -----------------------------------------------------------------------------
# Image with the values that a byte may hold
# -----------------------------------------------------------------------------
class Image:
    """Bytes of every tile memory. A byte whose final value depends on an order
    that AXI leaves free holds the set of values it may take."""

    def __init__(self):
        self.tiles: Dict[int, Dict[int, Value]] = {}

    def get(self, tile: int, offset: int) -> Set[int]:
        value = self.tiles.get(tile, {}).get(offset)
        if value is None:
            return {initial_byte(tile, offset)}
        if isinstance(value, int):
            return {value}
        return set(value)

    def set(self, tile: int, offset: int, values: Iterable[int]) -> None:
        values = frozenset(values)
        self.tiles.setdefault(tile, {})[offset] = next(iter(values)) if len(values) == 1 else values

    def certain(self, tile: int, offset: int) -> bool:
        return len(self.get(tile, offset)) == 1

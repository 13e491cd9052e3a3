# =============================================================================
# axi.py : AXI5 transactions, beat addressing and fabric cutting
# =============================================================================

from dataclasses import dataclass, field
from typing import List, Optional, Tuple

# -----------------------------------------------------------------------------
# Encodings and sizes
# -----------------------------------------------------------------------------
FIXED = 0
INCR = 1
WRAP = 2

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

DATA_BYTES = 32
ADDR_W = 48
ID_W = 8
PAGE_BYTES = 4096
NODE_W = 8
NODE_LSB = 40

RD_PART_BEATS = 7
WR_PART_BEATS = 5

READ = "read"
WRITE = "write"


def worst(first: int, second: int) -> int:
    """Severity order DECERR over SLVERR over OKAY."""
    for resp in (DECERR, SLVERR):
        if resp in (first, second):
            return resp
    return OKAY


def part_beats(direction: str) -> int:
    return RD_PART_BEATS if direction == READ else WR_PART_BEATS


# -----------------------------------------------------------------------------
# Transaction
# -----------------------------------------------------------------------------
@dataclass
class Txn:
    direction: str
    id: int
    addr: int
    len: int = 0
    size: int = 5
    burst: int = INCR
    lock: int = 0
    cache: int = 0x3
    prot: int = 0
    qos: int = 0
    region: int = 0
    trace: int = 0
    idunq: int = 0
    wdata: List[int] = field(default_factory=list)
    wstrb: List[int] = field(default_factory=list)
    wtrace: List[int] = field(default_factory=list)
    tile: int = 0
    serial: int = 0

    @property
    def beats(self) -> int:
        return self.len + 1

    @property
    def modifiable(self) -> bool:
        return bool(self.cache & 0x2)

    @property
    def page(self) -> int:
        return self.addr // PAGE_BYTES

    def __hash__(self):
        return id(self)

    def __eq__(self, other):
        return self is other


# -----------------------------------------------------------------------------
# Legality of a manager's request
# -----------------------------------------------------------------------------
def legal(txn: Txn) -> Optional[str]:
    """Reason why the transaction breaks the AXI rules for a manager, or None."""
    number_bytes = 1 << txn.size
    if number_bytes > DATA_BYTES:
        return "size wider than the data bus"
    if txn.burst not in (FIXED, INCR, WRAP):
        return "reserved burst type"
    if txn.burst == WRAP:
        if txn.beats not in (2, 4, 8, 16):
            return "WRAP length not 2, 4, 8 or 16"
        if txn.addr % number_bytes:
            return "WRAP start not aligned to the size"
    if txn.burst == FIXED and txn.beats > 16:
        return "FIXED longer than 16 beats"
    if txn.burst == INCR:
        aligned = txn.addr - txn.addr % number_bytes
        last = aligned + txn.beats * number_bytes - 1
        if last // PAGE_BYTES != txn.addr // PAGE_BYTES:
            return "burst crosses a 4 KB boundary"
    if txn.direction == WRITE and len(txn.wdata) != txn.beats:
        return "W beats differ from AWLEN"
    return None


# -----------------------------------------------------------------------------
# Beat addresses and byte lanes
# -----------------------------------------------------------------------------
def beat_addresses(addr: int, beats: int, size: int, burst: int) -> List[int]:
    number_bytes = 1 << size
    aligned = addr - addr % number_bytes
    if burst == FIXED:
        return [addr] * beats
    if burst == INCR:
        return [addr] + [aligned + n * number_bytes for n in range(1, beats)]
    span = number_bytes * beats
    boundary = addr - addr % span
    return [boundary + (addr - boundary + n * number_bytes) % span for n in range(beats)]


def byte_lanes(beat_addr: int, size: int) -> Tuple[int, int]:
    """First and last active byte lane of a beat."""
    number_bytes = 1 << size
    aligned = beat_addr - beat_addr % number_bytes
    base = beat_addr - beat_addr % DATA_BYTES
    return beat_addr - base, aligned + number_bytes - 1 - base


def lane_mask(beat_addr: int, size: int) -> int:
    low, high = byte_lanes(beat_addr, size)
    return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


def txn_beat_addresses(txn: Txn) -> List[int]:
    return beat_addresses(txn.addr, txn.beats, txn.size, txn.burst)


# -----------------------------------------------------------------------------
# Destination decode
# -----------------------------------------------------------------------------
def node_field(addr: int, node_lsb: int = NODE_LSB) -> int:
    return (addr >> node_lsb) & ((1 << NODE_W) - 1)


def node_coord(node: int) -> Tuple[int, int, int]:
    return node & 7, (node >> 3) & 7, (node >> 6) & 3


def coord_node(x: int, y: int, z: int) -> int:
    return x | (y << 3) | (z << 6)


def tile_index(coord: Tuple[int, int, int], mesh: Tuple[int, int, int]) -> int:
    x, y, z = coord
    return x + mesh[0] * (y + mesh[1] * z)


def tile_coord(tile: int, mesh: Tuple[int, int, int]) -> Tuple[int, int, int]:
    return tile % mesh[0], (tile // mesh[0]) % mesh[1], tile // (mesh[0] * mesh[1])


def in_mesh(coord: Tuple[int, int, int], mesh: Tuple[int, int, int]) -> bool:
    return all(c < m for c, m in zip(coord, mesh))


def tile_address(tile: int, offset: int, mesh: Tuple[int, int, int],
                 node_lsb: int = NODE_LSB) -> int:
    return (coord_node(*tile_coord(tile, mesh)) << node_lsb) | offset


def local_offset(addr: int, node_lsb: int = NODE_LSB) -> int:
    return addr & ((1 << node_lsb) - 1)


def local_error(txn: Txn, mesh, node_lsb: int = NODE_LSB) -> int:
    """Response given by the requester itself, or OKAY if the transaction is sent."""
    if not in_mesh(node_coord(node_field(txn.addr, node_lsb)), mesh):
        return DECERR
    if not txn.modifiable and txn.beats > part_beats(txn.direction):
        return SLVERR
    return OKAY


def hops(first: int, second: int, mesh) -> int:
    a, b = tile_coord(first, mesh), tile_coord(second, mesh)
    return sum(abs(p - q) for p, q in zip(a, b))


# -----------------------------------------------------------------------------
# Fabric transactions
# -----------------------------------------------------------------------------
@dataclass
class Part:
    addr: int
    len: int
    burst: int
    first_beat: int

    @property
    def beats(self) -> int:
        return self.len + 1


def cut(txn: Txn) -> List[Part]:
    """Fabric transactions of a sent transaction, in issue order."""
    limit = part_beats(txn.direction)
    if txn.beats <= limit:
        return [Part(txn.addr, txn.len, txn.burst, 0)]

    if txn.burst == FIXED:
        return [Part(txn.addr, min(limit, txn.beats - start) - 1, FIXED, start)
                for start in range(0, txn.beats, limit)]

    addresses = txn_beat_addresses(txn)
    if txn.burst == INCR:
        return [Part(addresses[start], min(limit, txn.beats - start) - 1, INCR, start)
                for start in range(0, txn.beats, limit)]

    # WRAP parts end after the limit or at the upper wrap boundary
    number_bytes = 1 << txn.size
    span = number_bytes * txn.beats
    top = txn.addr - txn.addr % span + span
    parts = []
    start = 0
    while start < txn.beats:
        count = 1
        while (count < limit and start + count < txn.beats
               and addresses[start + count - 1] + number_bytes != top):
            count += 1
        parts.append(Part(addresses[start], count - 1, INCR, start))
        start += count
    return parts

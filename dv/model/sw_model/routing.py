# =============================================================================
# routing.py : routing function of the node, Tr_B and Th_B
# =============================================================================

from typing import FrozenSet, NamedTuple

# -----------------------------------------------------------------------------
# Ports and modes
# -----------------------------------------------------------------------------
EAST = 0
WEST = 1
NORTH = 2
SOUTH = 3
UP = 4
DOWN = 5
LOCAL = 6

NUM_PORTS = 7
NUM_DIRS = 6
PORT_NAMES = ("E", "W", "N", "S", "U", "D", "L")

MODE_TRB = 0
MODE_THB = 1

LATERAL = frozenset((EAST, WEST, NORTH, SOUTH))

# Unit step of each direction port
STEP = {
    EAST: (1, 0, 0),
    WEST: (-1, 0, 0),
    NORTH: (0, 1, 0),
    SOUTH: (0, -1, 0),
    UP: (0, 0, 1),
    DOWN: (0, 0, -1),
}

OPPOSITE = {EAST: WEST, WEST: EAST, NORTH: SOUTH, SOUTH: NORTH, UP: DOWN, DOWN: UP}

# Tie order of output selection
SELECT_ORDER = (DOWN, EAST, WEST, NORTH, SOUTH, UP)


class Coord(NamedTuple):
    x: int
    y: int
    z: int


def pack_coord(coord) -> int:
    return (coord[2] << 6) | (coord[1] << 3) | coord[0]


def unpack_coord(value: int) -> Coord:
    return Coord(value & 0x7, (value >> 3) & 0x7, (value >> 6) & 0x3)


def step(coord, port):
    dx, dy, dz = STEP[port]
    return Coord(coord[0] + dx, coord[1] + dy, coord[2] + dz)


def in_mesh(coord, mesh) -> bool:
    return all(0 <= coord[i] < mesh[i] for i in range(3))


def ports_to_mask(ports) -> int:
    mask = 0
    for port in ports:
        mask |= 1 << port
    return mask


def mask_to_ports(mask: int) -> FrozenSet[int]:
    return frozenset(port for port in range(NUM_PORTS) if mask >> port & 1)


def port_string(ports) -> str:
    return "".join(PORT_NAMES[p] for p in sorted(ports)) or "-"


# -----------------------------------------------------------------------------
# Rotated odd-even model
# -----------------------------------------------------------------------------
# Per z mod 4: primed coordinates and the real port of E', W', N', S'
_ROTATIONS = (
    (lambda x, y: (y, -x), (NORTH, SOUTH, WEST, EAST)),
    (lambda x, y: (-x, -y), (WEST, EAST, SOUTH, NORTH)),
    (lambda x, y: (-y, x), (SOUTH, NORTH, EAST, WEST)),
    (lambda x, y: (x, y), (EAST, WEST, NORTH, SOUTH)),
)

_E, _W, _N, _S = 0, 1, 2, 3


def _odd(value: int) -> bool:
    return value % 2 == 1


def odd_even_primed(cx, sx, dx, e0, e1):
    """Unrotated minimal odd-even step, returning primed port indices."""
    ports = set()
    vertical = _N if e1 > 0 else _S
    if e0 == 0:
        if e1 != 0:
            ports.add(vertical)
    elif e0 > 0:
        if e1 == 0:
            ports.add(_E)
        else:
            if _odd(cx) or cx == sx:
                ports.add(vertical)
            if _odd(dx) or e0 != 1:
                ports.add(_E)
    else:
        ports.add(_W)
        if not _odd(cx) and e1 != 0:
            ports.add(vertical)
    return ports


def lateral_ports(cur, src, dst):
    rotate, real = _ROTATIONS[cur[2] % 4]
    cx, cy = rotate(cur[0], cur[1])
    sx, _ = rotate(src[0], src[1])
    dx, dy = rotate(dst[0], dst[1])
    primed = odd_even_primed(cx, sx, dx, dx - cx, dy - cy)
    return {real[p] for p in primed}


# -----------------------------------------------------------------------------
# Routing function
# -----------------------------------------------------------------------------
def is_hot(src, dst, lth) -> bool:
    return src[2] >= lth and dst[2] >= lth


def route(cur, src, dst, mode, lth, mz, nonminimal=True) -> FrozenSet[int]:
    """Ports permitted at router cur for a packet with the given header."""
    ex = dst[0] - cur[0]
    ey = dst[1] - cur[1]
    ez = dst[2] - cur[2]

    # Lateral distance done
    if ex == 0 and ey == 0:
        if ez > 0:
            return frozenset((UP,))
        if ez < 0:
            return frozenset((DOWN,))
        return frozenset((LOCAL,))

    ports = lateral_ports(cur, src, dst)

    if mode == MODE_TRB:
        if ez > 0:
            if _odd(dst[2]) or ez != 1:
                ports.add(UP)
            if cur[2] != src[2] and not _odd(cur[2]):
                ports -= LATERAL
        elif ez < 0:
            ports.add(DOWN)
            if _odd(cur[2]):
                ports -= LATERAL
    else:
        if nonminimal and is_hot(src, dst, lth):
            if cur[2] != 0:
                ports.add(DOWN)
        elif ez < 0:
            ports.add(DOWN)

    return frozenset(ports)


def route_mask(cur, src, dst, mode, lth, mz, nonminimal=True) -> int:
    return ports_to_mask(route(cur, src, dst, mode, lth, mz, nonminimal))


def minimal_hops(src, dst) -> int:
    return sum(abs(dst[i] - src[i]) for i in range(3))


def hop_bound(src, dst, mz) -> int:
    return minimal_hops(src, dst) + 2 * (mz - 1)


# -----------------------------------------------------------------------------
# Routing states
# -----------------------------------------------------------------------------
class RoutingState(NamedTuple):
    mode: int
    lth: int
    nonminimal: bool

    def label(self) -> str:
        if self.mode == MODE_TRB:
            return "Tr_B"
        return "Th_B L_th=%d %s" % (self.lth, "nonmin" if self.nonminimal else "min")


def all_states(mz):
    """Tr_B, and Th_B with every L_th, with and without non-minimal moves."""
    states = [RoutingState(MODE_TRB, mz, True), RoutingState(MODE_TRB, mz, False)]
    for nonminimal in (True, False):
        for lth in range(mz + 1):
            states.append(RoutingState(MODE_THB, lth, nonminimal))
    return states

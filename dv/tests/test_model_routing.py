# =============================================================================
# test_model_routing.py : routing function against worked cases
# =============================================================================

import itertools

import pytest

from sw_model.routing import (
    DOWN,
    EAST,
    LOCAL,
    MODE_THB,
    MODE_TRB,
    NORTH,
    SOUTH,
    UP,
    WEST,
    mask_to_ports,
    pack_coord,
    ports_to_mask,
    route,
    unpack_coord,
)

MZ = 4


# -----------------------------------------------------------------------------
# Lateral odd-even cases, one or more per rotation
# -----------------------------------------------------------------------------
# (cur, src, dst, expected) in Tr_B within one layer
LATERAL_CASES = [
    ((2, 2, 3), (2, 2, 3), (4, 4, 3), {EAST, NORTH}),
    ((2, 2, 3), (0, 2, 3), (3, 4, 3), {EAST}),
    ((2, 2, 3), (0, 2, 3), (4, 4, 3), {EAST}),
    ((3, 2, 3), (0, 2, 3), (4, 4, 3), {NORTH}),
    ((3, 0, 3), (3, 0, 3), (0, 3, 3), {WEST}),
    ((2, 0, 3), (3, 0, 3), (0, 3, 3), {WEST, NORTH}),
    ((2, 2, 1), (2, 2, 1), (0, 0, 1), {WEST, SOUTH}),
    ((1, 1, 0), (1, 1, 0), (3, 3, 0), {EAST, NORTH}),
    ((1, 2, 0), (1, 1, 0), (3, 3, 0), {NORTH}),
    ((5, 5, 2), (5, 5, 2), (5, 1, 2), {SOUTH}),
    ((5, 5, 2), (5, 5, 2), (1, 5, 2), {WEST}),
    ((4, 4, 2), (4, 4, 2), (1, 1, 2), {WEST, SOUTH}),
]


@pytest.mark.parametrize("cur,src,dst,expected", LATERAL_CASES)
def test_lateral_cases(cur, src, dst, expected):
    assert route(cur, src, dst, MODE_TRB, MZ, MZ) == frozenset(expected)


# -----------------------------------------------------------------------------
# Vertical rules
# -----------------------------------------------------------------------------
VERTICAL_CASES = [
    # Tr_B upward
    ((0, 0, 0), (0, 0, 0), (1, 0, 2), MODE_TRB, MZ, True, {EAST, UP}),
    ((0, 0, 1), (0, 0, 0), (1, 0, 2), MODE_TRB, MZ, True, {EAST}),
    ((0, 0, 2), (0, 0, 0), (1, 0, 3), MODE_TRB, MZ, True, {UP}),
    ((0, 0, 2), (0, 0, 2), (1, 0, 3), MODE_TRB, MZ, True, {EAST, UP}),
    # Tr_B downward
    ((0, 0, 3), (0, 0, 3), (1, 0, 0), MODE_TRB, MZ, True, {DOWN}),
    ((0, 0, 2), (0, 0, 3), (1, 0, 0), MODE_TRB, MZ, True, {EAST, DOWN}),
    # Lateral distance done
    ((1, 0, 0), (0, 0, 0), (1, 0, 3), MODE_TRB, MZ, True, {UP}),
    ((1, 0, 3), (0, 0, 3), (1, 0, 0), MODE_THB, 0, True, {DOWN}),
    ((1, 0, 2), (0, 0, 3), (1, 0, 2), MODE_THB, 0, True, {LOCAL}),
    # Th_B hot region, non-minimal down
    ((0, 0, 3), (0, 0, 3), (1, 0, 3), MODE_THB, 2, True, {EAST, DOWN}),
    ((0, 0, 3), (0, 0, 3), (1, 0, 3), MODE_THB, 2, False, {EAST}),
    ((0, 0, 0), (0, 0, 3), (1, 0, 3), MODE_THB, 0, True, {EAST}),
    # Th_B other traffic
    ((0, 0, 0), (0, 0, 0), (1, 0, 3), MODE_THB, 2, True, {EAST}),
    ((0, 0, 3), (0, 0, 3), (1, 0, 1), MODE_THB, 2, True, {EAST, DOWN}),
    ((0, 0, 3), (0, 0, 3), (1, 0, 3), MODE_THB, MZ, True, {EAST}),
]


@pytest.mark.parametrize("cur,src,dst,mode,lth,nonminimal,expected", VERTICAL_CASES)
def test_vertical_cases(cur, src, dst, mode, lth, nonminimal, expected):
    assert route(cur, src, dst, mode, lth, MZ, nonminimal) == frozenset(expected)


# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
def test_coord_packing():
    for x, y, z in itertools.product(range(8), range(8), range(4)):
        value = pack_coord((x, y, z))
        assert value == (z << 6) | (y << 3) | x
        assert unpack_coord(value) == (x, y, z)


def test_mask_round_trip():
    for mask in range(128):
        assert ports_to_mask(mask_to_ports(mask)) == mask

# =============================================================================
# test_model_axi.py : beat addressing, cutting and decode of the model
# =============================================================================

import pytest

from model.axi import (DECERR, FIXED, INCR, OKAY, READ, SLVERR, WRAP, WRITE, Txn, beat_addresses,
                       byte_lanes, cut, lane_mask, legal, local_error, tile_address,
                       tile_index, tile_coord, node_coord, node_field, hops)

MESH = (2, 2, 2)


def write(addr, beats, size=5, burst=INCR, cache=0x3):
    return Txn(WRITE, 1, addr, beats - 1, size, burst, cache=cache, wdata=[0] * beats,
               wstrb=[0] * beats, wtrace=[0] * beats)


def read(addr, beats, size=5, burst=INCR, cache=0x3):
    return Txn(READ, 1, addr, beats - 1, size, burst, cache=cache)


# -----------------------------------------------------------------------------
# Beat addresses and lanes
# -----------------------------------------------------------------------------
def test_incr_unaligned_start():
    assert beat_addresses(0x1003, 3, 2, INCR) == [0x1003, 0x1004, 0x1008]
    assert byte_lanes(0x1003, 2) == (3, 3)
    assert byte_lanes(0x1004, 2) == (4, 7)
    assert lane_mask(0x1003, 2) == 0x8


def test_wrap_order():
    assert beat_addresses(0x38, 4, 3, WRAP) == [0x38, 0x20, 0x28, 0x30]
    assert beat_addresses(0x1040, 16, 5, WRAP)[:3] == [0x1040, 0x1060, 0x1080]
    assert beat_addresses(0x1040, 16, 5, WRAP)[-1] == 0x1020


def test_fixed_keeps_address_and_lanes():
    assert beat_addresses(0x2005, 4, 2, FIXED) == [0x2005] * 4
    assert byte_lanes(0x2005, 2) == (5, 7)


def test_narrow_lanes_move_across_the_bus():
    lanes = [byte_lanes(a, 0)[0] for a in beat_addresses(0x101E, 4, 0, INCR)]
    assert lanes == [30, 31, 0, 1]


# -----------------------------------------------------------------------------
# Cutting into fabric transactions
# -----------------------------------------------------------------------------
def test_short_bursts_are_one_part():
    part, = cut(read(0x1000, 7))
    assert (part.addr, part.len, part.burst) == (0x1000, 6, INCR)
    part, = cut(write(0x1000, 4, burst=WRAP))
    assert (part.addr, part.len, part.burst) == (0x1000, 3, WRAP)


def test_incr_parts_and_aligned_later_addresses():
    parts = cut(read(0x1003, 16, size=2))
    assert [p.beats for p in parts] == [7, 7, 2]
    assert [p.addr for p in parts] == [0x1003, 0x101C, 0x1038]
    assert all(p.burst == INCR for p in parts)


def test_longest_bursts():
    assert len(cut(read(0x0, 256, size=2))) == 37
    assert len(cut(write(0x0, 256, size=2))) == 52


def test_wrap_cut_at_the_boundary():
    # 16 beats of 32 bytes from 0x1100 wrap at 0x1200 after 8 beats
    parts = cut(read(0x1100, 16, burst=WRAP))
    assert [(p.addr, p.beats) for p in parts] == [(0x1100, 7), (0x11E0, 1), (0x1000, 7),
                                                   (0x10E0, 1)]
    assert all(p.burst == INCR for p in parts)
    parts = cut(write(0x1040, 8, burst=WRAP))
    assert [(p.addr, p.beats) for p in parts] == [(0x1040, 5), (0x10E0, 1), (0x1000, 2)]


def test_fixed_parts_keep_address():
    parts = cut(write(0x3010, 12, size=3, burst=FIXED))
    assert [(p.addr, p.beats, p.burst) for p in parts] == [(0x3010, 5, FIXED), (0x3010, 5, FIXED),
                                                           (0x3010, 2, FIXED)]


# -----------------------------------------------------------------------------
# Decode and local errors
# -----------------------------------------------------------------------------
def test_node_field_layout():
    addr = tile_address(5, 0x40, MESH)
    assert node_coord(node_field(addr)) == (1, 0, 1)
    assert tile_index(node_coord(node_field(addr)), MESH) == 5
    assert tile_coord(6, MESH) == (0, 1, 1)
    assert hops(0, 7, MESH) == 3


def test_decerr_outside_the_mesh_and_first():
    outside = (2 << 40) | 0x100
    assert local_error(read(outside, 1), MESH) == DECERR
    assert local_error(read(outside, 16, cache=0), MESH) == DECERR
    assert local_error(read(1 << 47, 1), MESH) == DECERR


def test_slverr_for_long_device_transactions():
    assert local_error(read(0x0, 7, cache=0), MESH) == OKAY
    assert local_error(read(0x0, 8, cache=0), MESH) == SLVERR
    assert local_error(write(0x0, 5, cache=0), MESH) == OKAY
    assert local_error(write(0x0, 6, cache=0), MESH) == SLVERR
    assert local_error(write(0x0, 6, cache=0x2), MESH) == OKAY


@pytest.mark.parametrize("txn,reason", [
    (read(0xFE0, 2), "4 KB"),
    (read(0x1004, 4, size=3, burst=WRAP), "aligned"),
    (read(0x1000, 3, burst=WRAP), "WRAP length"),
    (read(0x1000, 17, burst=FIXED), "FIXED"),
])
def test_illegal_stimulus_is_named(txn, reason):
    assert reason in legal(txn)


# -----------------------------------------------------------------------------
# Parts against the beats of their transaction, random legal bursts
# -----------------------------------------------------------------------------
def random_legal(rng, direction):
    while True:
        burst = rng.choice((FIXED, INCR, WRAP))
        size = rng.randrange(6)
        beats = rng.choice((2, 4, 8, 16)) if burst == WRAP else rng.randint(1, 256)
        if burst == FIXED:
            beats = min(beats, 16)
        addr = rng.randrange(0, 1 << 16)
        if burst == WRAP:
            addr -= addr % (1 << size)
        txn = (write if direction == WRITE else read)(addr, beats, size, burst)
        if legal(txn) is None:
            return txn


@pytest.mark.parametrize("direction", [READ, WRITE])
def test_parts_cover_every_beat_once_in_order(direction):
    import random
    rng = random.Random(5)
    limit = 7 if direction == READ else 5
    for _ in range(2000):
        txn = random_legal(rng, direction)
        addresses = beat_addresses(txn.addr, txn.beats, txn.size, txn.burst)
        covered = []
        for part in cut(txn):
            assert 1 <= part.beats <= limit or txn.beats <= limit
            covered += list(range(part.first_beat, part.first_beat + part.beats))
            own = beat_addresses(part.addr, part.beats, txn.size, part.burst)
            assert own == addresses[part.first_beat:part.first_beat + part.beats]
            assert own[0] // 4096 == own[-1] // 4096
        assert covered == list(range(txn.beats))

# =============================================================================
# test_model_scoreboard.py : the scoreboard flags each kind of fault
# =============================================================================

import random

from sw_model.packets import KIND_LONG, KIND_RUNT, Header, PacketFactory
from sw_model.routing import EAST, LOCAL, MODE_TRB, NORTH, UP, pack_coord, route_mask
from sw_model.scoreboard import Scoreboard

MESH = (2, 2, 2)


def setup(src=(0, 0, 0), dst=(1, 0, 0), length=3, kind="ok"):
    sb = Scoreboard(MESH)
    factory = PacketFactory(random.Random(1), MESH)
    packet = factory.make(src, dst, 1, length, kind)
    sb.add(packet)
    return sb, packet


def header(packet, at, mode=MODE_TRB, lth=2, epoch=0):
    mask = route_mask(at, packet.src, packet.dst, mode, lth, MESH[2])
    return Header(packet.dst, packet.src, packet.msg_class, mode, lth, epoch, mask).pack()


def test_clean_packet_passes():
    sb, packet = setup()
    sb.accepted(10, 0, packet.beats[0])
    sb.hop(12, 0, EAST, header(packet, (1, 0, 0)), packet.beats[0], vc=1)
    sb.delivered(20, 1, packet.beats, [pack_coord(packet.src)] * 3, [1] * 3)
    sb.final_check()
    assert sb.errors() == []


def test_lost_packet_flagged():
    sb, packet = setup()
    sb.final_check()
    assert any("never delivered" in e for e in sb.errors())


def test_duplicate_flagged():
    sb, packet = setup(dst=(0, 0, 0))
    tid = [pack_coord(packet.src)] * 3
    sb.delivered(20, 0, packet.beats, tid, [1] * 3)
    sb.delivered(21, 0, packet.beats, tid, [1] * 3)
    assert any("second time" in e for e in sb.errors())


def test_corrupt_and_reordered_flits_flagged():
    sb, packet = setup(dst=(0, 0, 0))
    beats = list(packet.beats)
    beats[1], beats[2] = beats[2], beats[1]
    sb.delivered(20, 0, beats, [0] * 3, [1] * 3)
    assert any("first mismatch at beat 1" in e for e in sb.errors())


def test_wrong_tid_tuser_flagged():
    sb, packet = setup(src=(1, 1, 0), dst=(1, 1, 0))
    sb.delivered(20, 3, packet.beats, [0, pack_coord(packet.src), 0], [1, 0, 1])
    errors = " ".join(sb.errors())
    assert "TID" in errors and "TUSER" in errors


def test_forbidden_hop_flagged():
    sb, packet = setup(dst=(1, 0, 0))
    sb.hop(12, 0, NORTH, header(packet, (0, 1, 0)), packet.beats[0], vc=1)
    assert any("not in" in e for e in sb.errors())


def test_wrong_route_mask_flagged():
    sb, packet = setup(dst=(1, 0, 1))
    bad = Header(packet.dst, packet.src, 1, MODE_TRB, 2, 0, 1 << LOCAL).pack()
    sb.hop(12, 0, EAST, bad, packet.beats[0], vc=1)
    assert any("route_mask" in e for e in sb.errors())


def test_wrong_vc_and_stamp_flagged():
    sb, packet = setup()
    sb.hop(12, 0, EAST, header(packet, (1, 0, 0), lth=1), packet.beats[0], vc=0)
    errors = " ".join(sb.errors())
    assert "on VC 0" in errors and "Tr_B with L_th 1" in errors


def test_drained_with_old_packet_flagged():
    sb, packet = setup(dst=(1, 0, 1))
    sb.accepted(5, 0, packet.beats[0])
    sb.hop(7, 0, UP, header(packet, (0, 0, 1)), packet.beats[0], vc=1)
    sb.epoch_flip(9, 1)
    sb.drained_set(30, 1)
    assert any("drained set" in e for e in sb.errors())


def test_dropped_kinds():
    sb, runt = setup(length=1, kind=KIND_RUNT)
    sb.final_check()
    assert sb.errors() == []
    sb, long = setup(length=11, kind=KIND_LONG, dst=(0, 0, 0))
    sb.delivered(20, 0, long.beats[:8], [0] * 8, [1] * 8)
    sb.final_check()
    assert sb.errors() == []
    sb.delivered(20, 0, long.beats[:9], [0] * 9, [1] * 9)
    assert sb.errors()

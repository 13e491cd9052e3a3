# =============================================================================
# test_hbl_model.py : self-tests of the link controller reference model
# =============================================================================

import random

import pytest

from hbl_frame import (BODY_W, CRC_INIT, CRC_POLY, FRAME_W, Flit, Frame,
                       classify, crc32c_body, frame_good, reset_state_word,
                       sb_fields, sb_pack, SB_W)
from hbl_lanes import (BRIDGE_AND, GROUP_PHYS, LONG_MSG_W, MSG_ACTIVE,
                       MSG_DOWN, MSG_MAP, MSG_PATTERN, MSG_READY,
                       MSG_TRAIN, NUM_GROUPS, OPEN, PHYS_LANES, SHORT_MSG_W,
                       STUCK0, crc16, decode_map, decode_message,
                       disable_words,
                       empty_map, encode_map, encode_message,
                       expected_map, failed_lanes, frame_physical_lanes,
                       group_positions, logical_lanes, map_from_registers,
                       map_registers, received_frame, shift, split_lanes,
                       unshift, SB_SECOND_LSB)
from hbl_scoreboard import Direction, ScoreboardError, SendRule


# -----------------------------------------------------------------------------
# Independent CRC: the shift register, one bit per step
# -----------------------------------------------------------------------------
def crc_bitwise(bits, width, init=CRC_INIT, poly=CRC_POLY):
    register = init
    for index in reversed(range(width)):
        feedback = ((register >> 31) ^ (bits >> index)) & 1
        register = (register << 1) & 0xFFFFFFFF
        if feedback:
            register ^= poly
    return register


def crc_reflected(data):
    """Catalogue CRC-32C (reflected, final inversion) from the same poly."""
    reversed_poly = int("{:032b}".format(CRC_POLY)[::-1], 2)
    register = 0xFFFFFFFF
    for byte in data:
        register ^= byte
        for _ in range(8):
            register = (register >> 1) ^ (reversed_poly if register & 1 else 0)
    return register ^ 0xFFFFFFFF


def test_crc_catalogue_check_value():
    assert crc_reflected(b"123456789") == 0xE3069283


@pytest.mark.parametrize("seed", range(6))
def test_crc_matches_shift_register(seed):
    rng = random.Random(seed)
    for _ in range(200):
        body = rng.getrandbits(BODY_W)
        assert crc32c_body(body) == crc_bitwise(body, BODY_W)
    for width in (1, 8, 32, 33, 64):
        body = rng.getrandbits(width)
        assert crc32c_body(body, width) == crc_bitwise(body, width)


def test_all_zero_frame_fails():
    assert not frame_good(0)
    assert frame_good(Frame().encode())


def test_crc_detects_five_bit_errors():
    rng = random.Random(11)
    for _ in range(2000):
        word = Frame(flit=rng.getrandbits(290), seq=rng.randrange(64)).encode()
        for bit in rng.sample(range(FRAME_W), rng.randint(1, 5)):
            word ^= 1 << bit
        assert not frame_good(word)


# -----------------------------------------------------------------------------
# Frame fields
# -----------------------------------------------------------------------------
def test_frame_layout():
    frame = Frame(flit=1 << 289, seq=0x3F, ack=0, nak=0, credits=[0, 0, 0, 0xF])
    word = frame.encode()
    assert (word >> 350) & 1 == 1
    assert (word >> 55) & 0x3F == 0x3F
    assert (word >> 44) & 0xF == 0xF
    assert (word >> 32) & 0xFFF == 0
    frame = Frame(ack=0x3F, nak=1)
    word = frame.encode()
    assert (word >> 48) & 0x7F == 0x7F


def test_frame_round_trip():
    rng = random.Random(3)
    for _ in range(100):
        frame = Frame(flit=rng.getrandbits(290), seq=rng.randrange(64), ack=rng.randrange(64),
                      nak=rng.randrange(2), credits=[rng.randrange(16) for _ in range(4)])
        back = Frame.decode(frame.encode())
        assert back.crc_good()
        assert (back.flit, back.seq, back.ack, back.nak, back.credits) == (
            frame.flit, frame.seq, frame.ack, frame.nak, frame.credits)


def test_flit_fields():
    flit = Flit(vc=3, head=1, tail=0, header=0x1ABCDEF, data=(1 << 255) | 5)
    word = flit.pack()
    assert word >> 289 == 1
    assert (word >> 287) & 3 == 3
    assert Flit.unpack(word) == flit


def test_receiver_classes():
    with_flit = Frame(flit=1 << 289)
    assert classify(Frame(flit=1 << 289, seq=5), 5) == "deliver"
    assert classify(Frame(seq=5), 5) == "none"
    assert classify(Frame(flit=1 << 289, seq=6), 5) == "gap"
    assert classify(Frame(seq=36), 5) == "gap"
    assert classify(Frame(flit=1 << 289, seq=37), 5) == "duplicate"
    assert classify(Frame(flit=1 << 289, seq=63), 0) == "duplicate"
    assert classify(Frame(flit=1 << 289, seq=0), 63) == "gap"
    assert with_flit.has_flit()


def test_sideband_fields():
    word = sb_pack(2, 0x155, 0x1234567)
    assert sb_fields(word) == (2, 0x155, 0x1234567)
    assert word >> 35 == 2


# -----------------------------------------------------------------------------
# Lanes and maps
# -----------------------------------------------------------------------------
def test_group_shift():
    assert group_positions([]) == list(range(32))
    assert group_positions([0]) == list(range(1, 33))
    assert group_positions([33]) == list(range(32))
    assert group_positions([5, 6]) == list(range(5)) + list(range(7, 34))
    assert group_positions([5, 20]) == list(range(5)) + list(range(6, 20)) + list(range(21, 34))
    assert group_positions([32, 33]) == list(range(32))


def test_shift_round_trip_and_failed_lanes_unused():
    rng = random.Random(5)
    for _ in range(50):
        repair_map = [sorted(rng.sample(range(GROUP_PHYS), rng.randint(0, 2))) for _ in range(NUM_GROUPS)]
        lanes = rng.getrandbits(425)
        physical = shift(lanes, repair_map)
        assert unshift(physical, repair_map) == lanes
        garbage = 0
        for group, failed in enumerate(repair_map):
            for position in failed:
                garbage |= 1 << (group * GROUP_PHYS + position)
        assert unshift(physical ^ garbage, repair_map) == lanes
        assert physical & garbage == 0


def test_map_encoding():
    repair_map = [[] for _ in range(NUM_GROUPS)]
    repair_map[0] = [3]
    repair_map[13] = [1, 33]
    word = encode_map(repair_map)
    assert word & 0x3FFF == (1 << 12) | (3 << 6)
    assert word >> (13 * 14) == (2 << 12) | (1 << 6) | 33
    assert decode_map(word) == repair_map
    registers = map_registers(repair_map)
    assert registers[0] == (1 << 12) | (3 << 6)
    assert registers[6] == ((2 << 12) | (1 << 6) | 33) << 16
    assert map_from_registers(registers) == repair_map


def test_expected_map():
    faults = [(40, STUCK0), (34 + 10, OPEN), (70, BRIDGE_AND)]
    failed = failed_lanes(faults)
    assert failed == {40, 44, 70, 71}
    repair_map = expected_map(failed)
    assert repair_map[1] == [6, 10]
    assert repair_map[2] == [2, 3]
    assert expected_map(failed | {68 + 20}) is None
    assert expected_map({3}, disabled={5})[0] == [3, 5]
    assert failed_lanes([(PHYS_LANES + 1, STUCK0)]) == set()
    words = disable_words([0, 33, 475])
    assert words[0] == 1 and words[1] == 2 and words[14] == 1 << 27


def test_lane_vector():
    lanes = logical_lanes(Frame().encode(), sb_pack(3, 7, 9))
    frame, first, second = split_lanes(lanes)
    assert frame_good(frame)
    assert first == second == sb_pack(3, 7, 9)
    assert (lanes >> SB_SECOND_LSB) & ((1 << SB_W) - 1) == sb_pack(3, 7, 9) ^ ((1 << SB_W) - 1)
    assert lanes >> 425 == 0
    _, first, second = split_lanes(0)
    assert first != second
    for repair_map in (empty_map(), expected_map({5, 34 * 3 + 33, 34 * 10 + 2})):
        assert received_frame(shift(lanes, repair_map), repair_map) == frame


def test_reset_state_word():
    assert reset_state_word(4) == 0x8BFF40
    assert reset_state_word(4) >> 21 == 4
    assert len(frame_physical_lanes(expected_map({5}))) == FRAME_W
    assert frame_physical_lanes(expected_map({5}))[5] == 6


# -----------------------------------------------------------------------------
# Sending rule and scoreboard
# -----------------------------------------------------------------------------
def test_send_rule():
    rule = SendRule()
    for _ in range(8):
        rule.send(0)
    assert not rule.can_send(0)
    assert rule.can_send(2) and rule.free(2) == 2
    rule.send(2)
    rule.send(2)
    assert not rule.can_send(2)
    assert rule.can_send(1)
    rule.credit(0)
    assert rule.can_send(0)
    rule.send(0)
    assert not rule.can_send(0)
    rule.send(3)
    rule.send(3)
    rule.send(3)
    assert rule.free(1) == 10 - 3 - 0
    with pytest.raises(ScoreboardError):
        fresh = SendRule()
        fresh.credit(1)


def test_scoreboard_catches_faults():
    flits = [Flit(vc=0, head=1, tail=0, header=7, data=i).pack() for i in range(3)]

    good = Direction("ab")
    for cycle, word in enumerate(flits):
        good.flit_sent(cycle, word)
        good.flit_delivered(cycle + 2, word)
    good.credit_returned(10, 0)
    good.credit_arrived(12, 0)
    good.set_exact(0)
    good.final_check()
    assert good.errors == []

    lost = Direction("ab")
    for cycle, word in enumerate(flits):
        lost.flit_sent(cycle, word)
    lost.flit_delivered(2, flits[0])
    lost.flit_delivered(4, flits[2])
    assert lost.errors

    corrupted = Direction("ab")
    corrupted.flit_sent(0, flits[0])
    corrupted.flit_delivered(2, flits[0] ^ 1)
    assert corrupted.errors

    duplicated = Direction("ab")
    duplicated.flit_sent(0, flits[0])
    duplicated.flit_delivered(2, flits[0])
    duplicated.flit_delivered(3, flits[0])
    assert duplicated.errors

    slow = Direction("ab")
    slow.set_exact(0)
    slow.flit_sent(0, flits[0])
    slow.flit_delivered(3, flits[0])
    assert slow.errors

    extra_credit = Direction("ab")
    extra_credit.flit_sent(0, flits[0])
    extra_credit.flit_delivered(2, flits[0])
    extra_credit.credit_returned(3, 0)
    extra_credit.credit_arrived(5, 0)
    extra_credit.credit_arrived(6, 0)
    assert extra_credit.errors

    missing_credit = Direction("ab")
    missing_credit.flit_sent(0, flits[0])
    missing_credit.flit_delivered(2, flits[0])
    missing_credit.credit_returned(3, 0)
    missing_credit.final_check()
    assert missing_credit.errors


# -----------------------------------------------------------------------------
# Management messages
# -----------------------------------------------------------------------------
def test_crc16_catalogue_check_value():
    data = int.from_bytes(b"123456789", "big")
    assert crc16(data, 72) == 0x29B1


def test_message_round_trip():
    repair_map = empty_map()
    repair_map[13] = [0, 5]
    bits, length = encode_message(MSG_ACTIVE, 9, repair_map)
    assert length == LONG_MSG_W == 255
    assert decode_message(bits, length) == (MSG_ACTIVE, 9, repair_map)
    bits, length = encode_message(MSG_TRAIN, 3)
    assert length == SHORT_MSG_W == 47
    assert decode_message(bits, length) == (MSG_TRAIN, 3, None)
    bad, _ = encode_message(MSG_TRAIN, 3, crc_error=1)
    assert decode_message(bad, length) is None
    for bit in range(length):
        assert decode_message(bits ^ (1 << bit), length) is None


def test_message_layout():
    """A short copy written out by hand: sync 1^17 0, kind, form field and
    attempt with their framing zero, the CRC-16 over those twelve bits, a
    final zero."""
    bits, length = encode_message(MSG_TRAIN, 3)
    body = [0, 0, 1] + [0, 0, 0, 0] + [0, 0, 1, 1] + [0]
    crc = crc16(int("".join(map(str, body)), 2), 12)
    expected = [1] * 17 + [0] + body + [(crc >> (15 - k)) & 1 for k in range(16)] + [0]
    assert [(bits >> (length - 1 - k)) & 1 for k in range(length)] == expected

    # Long form: form field 1111, a zero after every 16 body bits and after
    # the last 15
    repair_map = [[] for _ in range(NUM_GROUPS)]
    bits, length = encode_message(MSG_MAP, 15, [[0, 1]] * NUM_GROUPS)
    copy = [(bits >> (length - 1 - k)) & 1 for k in range(length)]
    zeros = [17] + [18 + 16 * k + k + 16 for k in range(12)] + [18 + 12 * 17 + 15, 254]
    assert all(copy[position] == 0 for position in zeros)
    assert copy[18:25] == [0, 1, 0, 1, 1, 1, 1]
    assert decode_message(bits, length)[:2] == (MSG_MAP, 15)
    assert decode_message(*encode_message(MSG_READY, 0, repair_map)) == (MSG_READY, 0, repair_map)


# Map of section 14 of the first message format, whose bits held a false
# TRAIN of attempt 0
EXAMPLE_GROUPS = {6: [0, 15], 5: [26, 32], 4: [3, 5], 3: [18, 19]}


def stream_maps(rng):
    example = empty_map()
    for group, failed in EXAMPLE_GROUPS.items():
        example[group] = list(failed)
    random_map = [sorted(rng.sample(range(GROUP_PHYS), rng.randint(0, 2))) for _ in range(NUM_GROUPS)]
    return [[[32, 33]] * NUM_GROUPS, empty_map(), random_map, example]


def test_copies_only_where_messages_start():
    """Streams of whole copies and copies cut at any bit by the next
    message: a window of either length is taken only where a whole copy
    starts."""
    rng = random.Random(5)
    kinds = (MSG_TRAIN, MSG_MAP, MSG_READY, MSG_ACTIVE, MSG_DOWN, MSG_PATTERN)
    for trial in range(150):
        stream, whole = [], set()
        for _ in range(rng.randint(2, 10)):
            kind = rng.choice(kinds)
            bits, length = encode_message(kind, rng.randrange(16), rng.choice(stream_maps(rng)))
            copy = [(bits >> (length - 1 - k)) & 1 for k in range(length)]
            cut = length if rng.random() < 0.4 else rng.randint(1, length)
            if cut == length:
                whole.add((len(stream), length))
            stream += copy[:cut]
        for length in (SHORT_MSG_W, LONG_MSG_W):
            for start in range(len(stream) - length + 1):
                word = int("".join(map(str, stream[start:start + length])), 2)
                taken = decode_message(word, length) is not None
                assert taken == ((start, length) in whole), (trial, start, length)

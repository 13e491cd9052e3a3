# =============================================================================
# hbl_lanes.py : logical and physical lanes, repair maps and lane faults
# =============================================================================

from hbl_frame import FRAME_W, SB_W

GROUP_LANES   = 32
GROUP_PHYS    = 34
NUM_GROUPS    = 14
LOGICAL_LANES = NUM_GROUPS * GROUP_LANES
PHYS_LANES    = NUM_GROUPS * GROUP_PHYS
MGMT_LANES    = 4
GROUP_MAP_W   = 14
MAP_W         = NUM_GROUPS * GROUP_MAP_W

SB_FIRST_LSB  = FRAME_W
SB_SECOND_LSB = FRAME_W + SB_W
USED_LANES    = FRAME_W + 2 * SB_W

assert LOGICAL_LANES == 448 and PHYS_LANES == 476 and USED_LANES == 425


# -----------------------------------------------------------------------------
# Logical lane vector
# -----------------------------------------------------------------------------
SB_MASK = (1 << SB_W) - 1


def logical_lanes(frame_word, sb_word):
    """Lane vector of one cycle: frame, sideband copy, inverted copy, unused
    low."""
    return frame_word | (sb_word << SB_FIRST_LSB) | ((sb_word ^ SB_MASK) << SB_SECOND_LSB)


def split_lanes(lanes):
    """Frame and both sideband copies, the second inverted back."""
    frame = lanes & ((1 << FRAME_W) - 1)
    first = (lanes >> SB_FIRST_LSB) & SB_MASK
    second = ((lanes >> SB_SECOND_LSB) & SB_MASK) ^ SB_MASK
    return frame, first, second


# -----------------------------------------------------------------------------
# Repair maps
# -----------------------------------------------------------------------------
# A map is a list of NUM_GROUPS sorted lists of failed positions (0 to 33),
# at most two each.
def empty_map():
    return [[] for _ in range(NUM_GROUPS)]


def encode_group(failed):
    count = len(failed)
    first = failed[0] if count > 0 else 0
    second = failed[1] if count > 1 else 0
    return (count << 12) | (first << 6) | second


def decode_group(word):
    count = (word >> 12) & 3
    first = (word >> 6) & 0x3F
    second = word & 0x3F
    return [first, second][:count]


def encode_map(repair_map):
    word = 0
    for group in reversed(range(NUM_GROUPS)):
        word = (word << GROUP_MAP_W) | encode_group(repair_map[group])
    return word


def decode_map(word):
    return [decode_group((word >> (GROUP_MAP_W * g)) & 0x3FFF) for g in range(NUM_GROUPS)]


def map_registers(repair_map):
    """RX_MAP0..6 or TX_MAP0..6: group 2k in bits 13:0, 2k+1 in bits 29:16."""
    words = []
    for k in range(NUM_GROUPS // 2):
        low = encode_group(repair_map[2 * k])
        high = encode_group(repair_map[2 * k + 1])
        words.append(low | (high << 16))
    return words


def map_from_registers(words):
    repair_map = []
    for word in words:
        repair_map.append(decode_group(word & 0x3FFF))
        repair_map.append(decode_group((word >> 16) & 0x3FFF))
    return repair_map


def map_lanes_repaired(repair_map):
    return sum(len(failed) for failed in repair_map)


# -----------------------------------------------------------------------------
# Shift and unshift
# -----------------------------------------------------------------------------
def group_positions(failed):
    """Physical position of every logical lane of a group under its map."""
    positions = []
    for lane in range(GROUP_LANES):
        position = lane
        for fail in sorted(failed):
            if fail <= position:
                position += 1
        positions.append(position)
    return positions


def lane_positions(repair_map):
    """Physical lane of every logical lane."""
    table = []
    for group in range(NUM_GROUPS):
        base = group * GROUP_PHYS
        table += [base + p for p in group_positions(repair_map[group])]
    return table


def shift(lanes, repair_map):
    """Transmit side: logical lane vector to physical lanes, spares low."""
    physical = 0
    for logical, position in enumerate(lane_positions(repair_map)):
        if (lanes >> logical) & 1:
            physical |= 1 << position
    return physical


def unshift(physical, repair_map):
    lanes = 0
    for logical, position in enumerate(lane_positions(repair_map)):
        if (physical >> position) & 1:
            lanes |= 1 << logical
    return lanes


def received_frame(physical, repair_map):
    """Frame word of the physical lanes under a map. Groups without a failed
    lane are taken whole, since this runs every cycle."""
    word = 0
    for group in range(NUM_GROUPS):
        if GROUP_LANES * group >= FRAME_W:
            break
        bits = (physical >> (GROUP_PHYS * group)) & ((1 << GROUP_PHYS) - 1)
        failed = repair_map[group]
        if failed:
            logical = 0
            for lane, position in enumerate(group_positions(failed)):
                logical |= ((bits >> position) & 1) << lane
        else:
            logical = bits & ((1 << GROUP_LANES) - 1)
        word |= logical << (GROUP_LANES * group)
    return word & ((1 << FRAME_W) - 1)


def frame_physical_lanes(repair_map):
    """Physical lanes that carry frame bits (logical lanes 0 to 350)."""
    return lane_positions(repair_map)[:FRAME_W]


def sideband_physical_lanes(repair_map, copy):
    lsb = SB_FIRST_LSB if copy == 0 else SB_SECOND_LSB
    return lane_positions(repair_map)[lsb:lsb + SB_W]


# -----------------------------------------------------------------------------
# Lane faults and the expected map
# -----------------------------------------------------------------------------
STUCK0, STUCK1, OPEN, BRIDGE_AND, BRIDGE_OR = 1, 2, 3, 4, 5
FAULT_NAMES = {STUCK0: "stuck0", STUCK1: "stuck1", OPEN: "open",
               BRIDGE_AND: "bridge_and", BRIDGE_OR: "bridge_or"}

# Lanes 476 to 479 of the bond model are the four management lanes
MGMT_BASE = PHYS_LANES


def bridge_partner(lane):
    """Neighbour of a bridged lane: the next lane of its bank, or the one
    below for the last lane of a bank."""
    if lane < PHYS_LANES:
        return lane + 1 if lane + 1 < PHYS_LANES else lane - 1
    return lane + 1 if lane + 1 < PHYS_LANES + MGMT_LANES else lane - 1


def failed_lanes(faults):
    """Physical data lanes that a training finds failed, from bond faults
    given as (lane, kind). A bridge fails both lanes."""
    failed = set()
    for lane, kind in faults:
        lanes = [lane, bridge_partner(lane)] if kind in (BRIDGE_AND, BRIDGE_OR) else [lane]
        failed.update(x for x in lanes if x < PHYS_LANES)
    return failed


def expected_map(failed, disabled=()):
    """Map of one direction from its failed and disabled physical lanes, or
    None when a group has more than two."""
    repair_map = empty_map()
    for lane in set(failed) | set(disabled):
        repair_map[lane // GROUP_PHYS].append(lane % GROUP_PHYS)
    for group in range(NUM_GROUPS):
        repair_map[group].sort()
        if len(repair_map[group]) > 2:
            return None
    return repair_map


def disable_words(lanes):
    """LANE_DISABLE0..14 values for a set of physical lanes."""
    words = [0] * 15
    for lane in lanes:
        words[lane // 32] |= 1 << (lane % 32)
    return words


# -----------------------------------------------------------------------------
# Management messages
# -----------------------------------------------------------------------------
MGMT_SYNC      = 0x3FFFE
MGMT_SYNC_W    = 18
MGMT_BLOCK_W   = 16
MGMT_CRC_W     = 16
MGMT_CRC_POLY  = 0x1021
MGMT_CRC_INIT  = 0xFFFF
MSG_TRAIN, MSG_MAP, MSG_READY, MSG_ACTIVE, MSG_DOWN, MSG_PATTERN = 1, 2, 3, 4, 5, 6
LONG_KINDS     = (MSG_MAP, MSG_READY, MSG_ACTIVE)
SHORT_KINDS    = (MSG_TRAIN, MSG_DOWN, MSG_PATTERN)
FORM_SHORT     = 0b0000
FORM_LONG      = 0b1111
MSG_HEAD_W     = 11
SHORT_BODY_W   = MSG_HEAD_W
LONG_BODY_W    = MSG_HEAD_W + MAP_W


def framed_width(width):
    """Body bits on the lanes: every block of 16, and the shorter last one,
    is followed by a framing zero."""
    return width + -(-width // MGMT_BLOCK_W)


SHORT_MSG_W    = MGMT_SYNC_W + framed_width(SHORT_BODY_W) + MGMT_CRC_W + 1
LONG_MSG_W     = MGMT_SYNC_W + framed_width(LONG_BODY_W) + MGMT_CRC_W + 1


def crc16(bits, width):
    """Shift register from all ones, most significant bit first, no
    reflection or inversion."""
    register = MGMT_CRC_INIT
    for index in reversed(range(width)):
        feedback = ((register >> 15) ^ (bits >> index)) & 1
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= MGMT_CRC_POLY
    return register


def to_bits(value, width):
    return [(value >> index) & 1 for index in reversed(range(width))]


def from_bits(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


def frame_body(body_bits):
    framed = []
    for start in range(0, len(body_bits), MGMT_BLOCK_W):
        framed += body_bits[start:start + MGMT_BLOCK_W] + [0]
    return framed


def zero_positions(length):
    """Positions of the framing zeros in a copy of that length, counted from
    its first bit: the sync word's last bit, one after every body block and
    the final bit."""
    body_w = SHORT_BODY_W if length == SHORT_MSG_W else LONG_BODY_W
    positions = [MGMT_SYNC_W - 1]
    position = MGMT_SYNC_W
    for start in range(0, body_w, MGMT_BLOCK_W):
        position += min(MGMT_BLOCK_W, body_w - start)
        positions.append(position)
        position += 1
    return positions + [length - 1]


def message_bits(kind, attempt, repair_map=None, crc_error=0):
    """Bits of one copy in sending order."""
    form = FORM_LONG if kind in LONG_KINDS else FORM_SHORT
    body = (kind << 8) | (form << 4) | (attempt & 0xF)
    width = MSG_HEAD_W
    if kind in LONG_KINDS:
        body = (body << MAP_W) | encode_map(repair_map or empty_map())
        width += MAP_W
    framed = frame_body(to_bits(body, width))
    crc = crc16(from_bits(framed), len(framed)) ^ crc_error
    return to_bits(MGMT_SYNC, MGMT_SYNC_W) + framed + to_bits(crc, MGMT_CRC_W) + [0]


def encode_message(kind, attempt, repair_map=None, crc_error=0):
    """Message bits, first sent in the most significant bit, and the length."""
    bits = message_bits(kind, attempt, repair_map, crc_error)
    return from_bits(bits), len(bits)


def decode_message(bits, length):
    """(kind, attempt, map) of a copy that checks good, or None: the sync
    word, every framing zero, a legal kind and the form field of the form,
    and the CRC-16."""
    if length not in (SHORT_MSG_W, LONG_MSG_W):
        return None
    copy = to_bits(bits, length)
    if from_bits(copy[:MGMT_SYNC_W]) != MGMT_SYNC:
        return None
    if any(copy[position] for position in zero_positions(length)):
        return None
    framed = copy[MGMT_SYNC_W:length - MGMT_CRC_W - 1]
    if crc16(from_bits(framed), len(framed)) != from_bits(copy[length - MGMT_CRC_W - 1:length - 1]):
        return None
    body = [bit for index, bit in enumerate(framed[:-1]) if index % (MGMT_BLOCK_W + 1) != MGMT_BLOCK_W]
    kind = from_bits(body[:3])
    form = from_bits(body[3:7])
    attempt = from_bits(body[7:MSG_HEAD_W])
    if length == LONG_MSG_W:
        if kind not in LONG_KINDS or form != FORM_LONG:
            return None
    elif kind not in SHORT_KINDS or form != FORM_SHORT:
        return None
    repair_map = decode_map(from_bits(body[MSG_HEAD_W:])) if length == LONG_MSG_W else None
    return kind, attempt, repair_map

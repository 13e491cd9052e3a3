# =============================================================================
# sw_hbl_mgmt_test.py : management channel framing at the unit's ports
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from unit_common import Mismatches, make_rng, read_int, start_clock_and_reset

# -----------------------------------------------------------------------------
# Message format of the datasheet, section 8.1
# -----------------------------------------------------------------------------
SYNC_BITS   = [1] * 17 + [0]
BLOCK_LEN   = 16
CRC_POLY    = 0x1021
CRC_INIT    = 0xFFFF
CRC_LEN     = 16
KIND_LEN    = 3
FORM_LEN    = 4
FORM_SHORT  = 0b0000
FORM_LONG   = 0b1111
ATTEMPT_LEN = 4
MAP_LEN     = 196
MSG_LEN     = KIND_LEN + ATTEMPT_LEN + MAP_LEN
SHORT_LEN   = 47
LONG_LEN    = 255
RX_LATENCY  = 3
LANES       = 4

TRAIN, MAP, READY, ACTIVE, DOWN, PATTERN = 1, 2, 3, 4, 5, 6
SHORT_KINDS = (TRAIN, DOWN, PATTERN)
LONG_KINDS  = (MAP, READY, ACTIVE)


def to_bits(value, width):
    return [(value >> index) & 1 for index in reversed(range(width))]


def crc16(bits):
    value = CRC_INIT
    for bit in bits:
        feedback = ((value >> 15) & 1) ^ bit
        value = (value << 1) & 0xFFFF
        if feedback:
            value ^= CRC_POLY
    return value


def encode(message):
    """Bits of one copy in sending order."""
    kind, attempt, map_word = message
    form = FORM_LONG if kind in LONG_KINDS else FORM_SHORT
    payload = to_bits(kind, KIND_LEN) + to_bits(form, FORM_LEN) + to_bits(attempt, ATTEMPT_LEN)
    if kind in LONG_KINDS:
        payload += to_bits(map_word, MAP_LEN)
    framed = []
    for start in range(0, len(payload), BLOCK_LEN):
        framed += payload[start:start + BLOCK_LEN] + [0]
    return SYNC_BITS + framed + to_bits(crc16(framed), CRC_LEN) + [0]


def port_word(message):
    kind, attempt, map_word = message
    return (kind << (ATTEMPT_LEN + MAP_LEN)) | (attempt << MAP_LEN) | map_word


def pack_map(groups):
    """Map word from {group: failed positions}, group g in bits 14g + 13 to 14g."""
    word = 0
    for group, failed in groups.items():
        first = failed[0] if failed else 0
        second = failed[1] if len(failed) > 1 else 0
        word |= ((len(failed) << 12) | (first << 6) | second) << (14 * group)
    return word


ALL_ONES = (1 << MAP_LEN) - 1
EXAMPLE  = pack_map({6: [0, 15], 5: [26, 32], 4: [3, 5], 3: [18, 19]})


def map_words(rng):
    return [ALL_ONES, 0, rng.getrandbits(MAP_LEN), EXAMPLE]


def random_message(rng, kinds=SHORT_KINDS + LONG_KINDS):
    kind = rng.choice(kinds)
    map_word = rng.choice(map_words(rng)) if kind in LONG_KINDS else 0
    return kind, rng.randrange(16), map_word


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------
class Stream:
    """Bits that a transmitter sends, with the whole copies in them."""

    def __init__(self):
        self.bits = [0] * 4
        self.whole = {}

    def add(self, message, cut=None):
        copy = encode(message)
        if cut is None or cut >= len(copy):
            self.bits += copy
            self.whole[len(self.bits) - 1] = message
        else:
            self.bits += copy[:cut]


async def receive(dut, stream, title):
    """Drives the stream on all four lanes, one bit per cycle, then idle
    lanes. Every whole copy must be reported exactly RX_LATENCY cycles after
    its last bit, with its kind, attempt and (long form) map, and nothing
    else may be reported."""
    check = Mismatches(dut._log, title)
    dut.send_i.value = 0
    dut.msg_i.value = 0
    dut.bond_mgmt_i.value = 0
    await start_clock_and_reset(dut)
    tail = 16
    reported = 0
    for cycle in range(len(stream.bits) + tail):
        await Timer(1, unit="ns")
        bit = stream.bits[cycle] if cycle < len(stream.bits) else 0
        dut.bond_mgmt_i.value = (1 << LANES) - 1 if bit else 0
        await FallingEdge(dut.clk_i)
        expected = stream.whole.get(cycle - RX_LATENCY)
        valid = read_int(dut.msg_valid_o)
        if expected is None:
            if valid:
                word = read_int(dut.msg_o)
                kind, attempt = word >> (ATTEMPT_LEN + MAP_LEN), (word >> MAP_LEN) & 0xF
            check.check(valid == 0, "kind %d attempt %d reported in cycle %d, no copy ended in cycle %d" % (
                kind, attempt, cycle, cycle - RX_LATENCY) if valid else "")
        else:
            kind, attempt, map_word = expected
            check.check(valid == 1, "copy %s ending in cycle %d not reported in cycle %d" % (
                (kind, attempt), cycle - RX_LATENCY, cycle))
            if valid:
                reported += 1
                word = read_int(dut.msg_o)
                seen = (word >> (ATTEMPT_LEN + MAP_LEN), (word >> MAP_LEN) & 0xF, word & ALL_ONES)
                if kind in SHORT_KINDS:
                    ok = seen[:2] == (kind, attempt)
                else:
                    ok = seen == expected
                check.check(ok, "cycle %d: message kind %d attempt %d map %x, sent kind %d attempt %d map %x" % (
                    cycle, seen[0], seen[1], seen[2], kind, attempt, map_word))
        await RisingEdge(dut.clk_i)
    dut._log.info("%s: %d bits, %d whole copies, %d reported", title, len(stream.bits),
                  len(stream.whole), reported)
    check.finish()


@cocotb.test()
async def test_mgmt_rx_back_to_back(dut):
    """Whole copies back to back, each message repeated a few times, every
    kind with maps of all ones, all zeros, random and the example map."""
    rng = make_rng("mgmt_rx_back_to_back")
    stream = Stream()
    for kind in SHORT_KINDS + LONG_KINDS:
        words = map_words(rng) if kind in LONG_KINDS else [0]
        for map_word in words:
            message = (kind, rng.randrange(16), map_word)
            for _ in range(rng.randint(1, 3)):
                stream.add(message)
    await receive(dut, stream, "back to back")


async def cut_everywhere(dut, title, cut_kinds, rng):
    """A copy of each form cut after every bit from 1 to its length less
    one, each followed by a whole copy of the other message."""
    stream = Stream()
    for next_kinds in (SHORT_KINDS, LONG_KINDS):
        first = random_message(rng, cut_kinds)
        for cut in range(1, len(encode(first))):
            first = random_message(rng, cut_kinds)
            stream.add(first, cut)
            stream.add(random_message(rng, next_kinds))
    await receive(dut, stream, title)


@cocotb.test()
async def test_mgmt_rx_cut_short(dut):
    await cut_everywhere(dut, "short copies cut", SHORT_KINDS, make_rng("mgmt_rx_cut_short"))


@cocotb.test()
async def test_mgmt_rx_cut_long(dut):
    await cut_everywhere(dut, "long copies cut", LONG_KINDS, make_rng("mgmt_rx_cut_long"))


@cocotb.test()
async def test_mgmt_rx_random(dut):
    """Random messages, whole or cut at a random bit, in random order."""
    rng = make_rng("mgmt_rx_random")
    stream = Stream()
    for _ in range(300):
        message = random_message(rng)
        cut = None if rng.random() < 0.5 else rng.randint(1, len(encode(message)) - 1)
        stream.add(message, cut)
    await receive(dut, stream, "random stream")


# -----------------------------------------------------------------------------
# Transmitter
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_mgmt_tx(dut):
    """Copies of the latest message back to back on all four lanes, bit for
    bit, with the copy in flight abandoned on every send. The cycles from
    send_i to the first bit are taken from the first send and must be the
    same for every later one."""
    rng = make_rng("mgmt_tx")
    check = Mismatches(dut._log, "transmitter")
    dut.send_i.value = 0
    dut.msg_i.value = 0
    dut.bond_mgmt_i.value = 0
    await start_clock_and_reset(dut)

    # Gaps between sends: shorter than a short copy, between the forms,
    # at a copy boundary and over several long copies
    sends = []
    cycle = 5
    for index in range(60):
        message = random_message(rng)
        sends.append((cycle, message))
        length = len(encode(message))
        gap = rng.choice([rng.randint(2, SHORT_LEN), rng.randint(2, LONG_LEN), length, 3 * length + 7])
        cycle += gap
    end = cycle + 2 * LONG_LEN
    send_at = dict(sends)

    latency = None
    lanes_seen = []
    for cycle in range(end):
        await Timer(1, unit="ns")
        if cycle in send_at:
            dut.msg_i.value = port_word(send_at[cycle])
            dut.send_i.value = 1
        else:
            dut.send_i.value = 0
        await FallingEdge(dut.clk_i)
        lanes = read_int(dut.bond_mgmt_o)
        lanes_seen.append(lanes)
        if latency is None:
            if cycle > sends[0][0] and lanes:
                latency = cycle - sends[0][0]
                dut._log.info("first bit on the lanes %d cycles after send_i", latency)
            elif cycle >= sends[0][0] + 8:
                raise AssertionError("nothing on the lanes within 8 cycles of the first send")
            else:
                check.check(lanes == 0, "lanes 0x%x in cycle %d before the first send" % (lanes, cycle))
        await RisingEdge(dut.clk_i)

    # Expected lanes from the latency of the first send on
    starts = [(cycle + latency, message) for cycle, message in sends]
    for index, (start, message) in enumerate(starts):
        stop = starts[index + 1][0] if index + 1 < len(starts) else end
        copy = encode(message)
        for cycle in range(start, min(stop, end)):
            bit = copy[(cycle - start) % len(copy)]
            wanted = (1 << LANES) - 1 if bit else 0
            check.check(lanes_seen[cycle] == wanted, "cycle %d, bit %d of a copy of %s: lanes 0x%x, expected 0x%x" % (
                cycle, (cycle - start) % len(copy), message[:2], lanes_seen[cycle], wanted))
    check.finish()

# =============================================================================
# sw_hbl_train_test.py : link training of a pair of halves
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from unit_common import CLOCK_NS, make_rng

# -----------------------------------------------------------------------------
# Figures of the datasheet, section 8
# -----------------------------------------------------------------------------
SYNC = 0x3FFFE
SYNC_W = 18
BLOCK = 16
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
# Kind, form and attempt lead the body, the map follows in the long form
FORM_SHORT = 0b0000
FORM_LONG = 0b1111
SHORT_BODY = 11
LONG_BODY = 207
SHORT_LEN = 47
LONG_LEN = 255
PATTERN_LEAD = 8
FIRST_BIT_CYCLE = 2
MGMT_RX_LATENCY = 3
TRAIN_CYCLES_RESET = 1601
TRAIN_CYCLES_REQUESTER = 1861
# The peer of a one-sided request sees no frame from cycle 2, and its run
# trigger reaches its link controller in cycle 35, before the requester's
# TRAIN is taken in cycle 51
PEER_TRIGGER_CYCLE = 35
TRAIN_CYCLES_PEER = 1567
PEER_CRC_ERRORS = 34
# A down half with its rejoin flag set takes the requester's TRAIN in cycle
# 51 and joins, and is active in the cycle in which the peer of a one-sided
# request is active
TRAIN_CYCLES_JOIN_AT = 51
TRAIN_CYCLES_JOINED = PEER_TRIGGER_CYCLE + TRAIN_CYCLES_PEER - TRAIN_CYCLES_JOIN_AT
FIRST_BITS_RESET = (1084, 1343, 1602)
RETRAIN_DELAY = 3
ERR_RUN = 32

KIND_TRAIN, KIND_MAP, KIND_READY, KIND_ACTIVE, KIND_DOWN, KIND_PATTERN = 1, 2, 3, 4, 5, 6
LONG_KINDS = (KIND_MAP, KIND_READY, KIND_ACTIVE)
SHORT_KINDS = (KIND_TRAIN, KIND_PATTERN, KIND_DOWN)

STATE_RESET, STATE_PATTERN, STATE_MAP, STATE_READY, STATE_ACTIVE, STATE_DOWN = range(6)
TX_IDLE, TX_PATTERN, TX_FRAMES = 0, 1, 2

# Defaults of the registers
TRAIN_LEN = 1024
TRAIN_RETRIES = 3
STEP_TIMEOUT = 4096
ERR_WINDOW = 1024
ERR_THRESHOLD = 64

LANES = 4
GROUPS = 14
GROUP_PHYS = 34
MAP_W = 14 * GROUPS
A, B = 0, 1


# -----------------------------------------------------------------------------
# Maps and messages
# -----------------------------------------------------------------------------
def pack_map(groups):
    """Map word from per-group lists of failed positions."""
    word = 0
    for index, failed in enumerate(groups):
        failed = sorted(failed)
        first = failed[0] if len(failed) > 0 else 0
        second = failed[1] if len(failed) > 1 else 0
        word |= ((len(failed) << 12) | (first << 6) | second) << (14 * index)
    return word


def random_map(rng, density=0.3):
    """A repairable map with at least one failed lane."""
    groups = []
    for _ in range(GROUPS):
        count = rng.choice([1, 2]) if rng.random() < density else 0
        groups.append(rng.sample(range(GROUP_PHYS), count))
    if not any(groups):
        groups[rng.randrange(GROUPS)] = [rng.randrange(GROUP_PHYS)]
    return pack_map(groups)


def other_map(rng, word):
    while True:
        new = random_map(rng)
        if new != word:
            return new


def crc16(bits):
    value = CRC_INIT
    for bit in bits:
        feedback = ((value >> 15) & 1) ^ bit
        value = (value << 1) & 0xFFFF
        if feedback:
            value ^= CRC_POLY
    return value


def bits_value(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


def frame_body(body):
    """Body bits as sent: blocks of 16, each followed by a framing zero."""
    out = []
    for start in range(0, len(body), BLOCK):
        out += body[start : start + BLOCK] + [0]
    return out


def encode(kind, attempt, map_word=None):
    """A message as sent, first bit first."""
    form = FORM_SHORT if map_word is None else FORM_LONG
    body = [(kind >> (2 - k)) & 1 for k in range(3)] + [(form >> (3 - k)) & 1 for k in range(4)]
    body += [(attempt >> (3 - k)) & 1 for k in range(4)]
    if map_word is not None:
        body += [(map_word >> (MAP_W - 1 - k)) & 1 for k in range(MAP_W)]
    framed = frame_body(body)
    crc = crc16(framed)
    return [(SYNC >> (SYNC_W - 1 - k)) & 1 for k in range(SYNC_W)] + framed + [(crc >> (15 - k)) & 1 for k in range(16)] + [0]


def decode_window(window):
    """(kind, attempt, map) of a window that is a whole copy, else None."""
    length = len(window)
    body_len = LONG_BODY if length == LONG_LEN else SHORT_BODY
    if bits_value(window[:SYNC_W]) != SYNC:
        return None
    framed = window[SYNC_W : length - 17]
    body = []
    for index, bit in enumerate(framed):
        # Every 17th bit, and the one after the last body bit, is a framing zero
        if index % (BLOCK + 1) == BLOCK or index == len(framed) - 1:
            if bit:
                return None
        else:
            body.append(bit)
    if len(body) != body_len or window[-1] != 0:
        return None
    if crc16(framed) != bits_value(window[length - 17 : length - 1]):
        return None
    kind = bits_value(body[0:3])
    if kind not in (LONG_KINDS if length == LONG_LEN else SHORT_KINDS):
        return None
    if bits_value(body[3:7]) != (FORM_LONG if length == LONG_LEN else FORM_SHORT):
        return None
    attempt = bits_value(body[7:11])
    map_word = bits_value(body[11:]) if length == LONG_LEN else None
    return kind, attempt, map_word


def decode_lane(bits, first_cycle):
    """Messages found in one lane's bits: (first cycle, last cycle, kind, attempt, map)."""
    found = []
    for start in range(len(bits) - SHORT_LEN + 1):
        for length in (SHORT_LEN, LONG_LEN):
            if start + length > len(bits):
                continue
            message = decode_window(bits[start : start + length])
            if message is not None:
                kind, attempt, map_word = message
                found.append((first_cycle + start, first_cycle + start + length - 1, kind, attempt, map_word))
    return found


# -----------------------------------------------------------------------------
# Pair of halves
# -----------------------------------------------------------------------------
class Pair:
    """Drives the wrapper's inputs and samples every cycle after its edge."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = make_rng(name)
        self.cycle = 0
        self.events = []
        self.states = [[], []]
        self.lane_bits = [[[] for _ in range(LANES)] for _ in range(2)]
        self.record_lanes = False
        self.lane_first = None
        self.problems = []
        self.watchers = []
        self.bench_maps = [0, 0]
        self.bench_ok = [1, 1]
        self.bad = [0, 0]
        self.drive = [0, 0]
        self.drive_bit = [0, 0]
        self.peer_frames = [1, 1]
        self.frames_bad = [0, 0]
        self.settings = {
            "train_len": [TRAIN_LEN, TRAIN_LEN],
            "train_retries": [TRAIN_RETRIES, TRAIN_RETRIES],
            "step_timeout": [STEP_TIMEOUT, STEP_TIMEOUT],
            "err_window": [ERR_WINDOW, ERR_WINDOW],
            "err_threshold": [ERR_THRESHOLD, ERR_THRESHOLD],
        }
        self.widths = {"train_len": 16, "train_retries": 4, "step_timeout": 16, "err_window": 16, "err_threshold": 16}

    # Inputs
    def apply(self):
        dut = self.dut
        for name, values in self.settings.items():
            width = self.widths[name]
            getattr(dut, name + "_i").value = values[0] | (values[1] << width)
        dut.bench_map_i.value = self.bench_maps[0] | (self.bench_maps[1] << MAP_W)
        dut.bench_ok_i.value = self.bench_ok[0] | (self.bench_ok[1] << 1)
        dut.mgmt_bad_i.value = self.bad[0] | (self.bad[1] << LANES)
        dut.mgmt_drive_i.value = self.drive[0] | (self.drive[1] << 1)
        dut.mgmt_bit_i.value = self.drive_bit[0] | (self.drive_bit[1] << 1)
        dut.peer_frames_i.value = self.peer_frames[0] | (self.peer_frames[1] << 1)
        dut.frames_bad_i.value = self.frames_bad[0] | (self.frames_bad[1] << 1)

    def set(self, name, half, value):
        self.settings[name][half] = value
        self.apply()

    def set_bad(self, half, lanes):
        """Corrupt the management lanes into a half (bit mask)."""
        self.bad[half] = lanes
        self.apply()

    def deafen(self, halves):
        """Hold the management lanes into the halves at zero instead of the peer's."""
        for half in halves:
            self.drive[half] = 1
            self.drive_bit[half] = 0
        self.apply()

    def hear(self, halves):
        for half in halves:
            self.drive[half] = 0
        self.apply()

    async def send(self, halves, bits):
        """Drives a message into the halves in place of the peer, then holds
        their lanes at zero. Returns in the cycle in which they take it."""
        for bit in bits:
            for half in halves:
                self.drive[half] = 1
                self.drive_bit[half] = bit
            self.apply()
            last = self.cycle
            await self.next_cycle()
        for half in halves:
            self.drive_bit[half] = 0
        self.apply()
        await self.cycles(last + MGMT_RX_LATENCY - self.cycle)
        for half in halves:
            assert int(self.dut.g_half[half].u_mgmt.msg_valid_o.value) == 1, "cycle %d: half %d took no message" % (self.cycle, half)
        return self.cycle

    def record(self):
        """Restart the record of the management lanes that the halves send."""
        self.lane_bits = [[[] for _ in range(LANES)] for _ in range(2)]
        self.lane_first = None
        self.record_lanes = True

    def sent(self, half, after=0):
        """Messages decoded from lane 0 of a half, first bit after the cycle given."""
        return [m for m in decode_lane(self.lane_bits[half][0], self.lane_first) if m[0] > after]

    def expect(self, condition, text):
        """A check that lets the case go on, reported by finish."""
        if not condition:
            self.problems.append("cycle %d: %s" % (self.cycle, text))

    def set_map(self, half, word, ok=1):
        self.bench_maps[half] = word
        self.bench_ok[half] = ok
        self.apply()

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("retrain_req_i", "frame_i", "crc_error_i", "sb_mismatch_i"):
            getattr(dut, name).value = 0
        self.apply()
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())
        await self.next_cycle()

    # Sampling
    def field(self, name, half, width):
        return (int(getattr(self.dut, name).value) >> (half * width)) & ((1 << width) - 1)

    def state(self, half):
        return self.field("state_o", half, 3)

    def active(self, half):
        return self.field("active_o", half, 1)

    def attempt(self, half):
        return self.field("attempt_o", half, 4)

    def tx_map(self, half):
        return self.field("tx_map_o", half, MAP_W)

    def rx_map(self, half):
        return self.field("rx_map_o", half, MAP_W)

    async def monitor(self):
        """Cycle n is the one after the n-th edge with reset released."""
        dut = self.dut
        names = ("retrain_o", "train_fail_o", "link_down_o", "map_changed_o", "resume_o", "counted_error")
        last_state = [None, None]
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            for half in (A, B):
                state = self.state(half)
                if state != last_state[half]:
                    self.states[half].append((self.cycle, state))
                    last_state[half] = state
                for name in names[:-1]:
                    if self.field(name, half, 1):
                        self.events.append((self.cycle, half, name))
                # Errors that CNT_CRC_ERR of the half would count
                if self.field("counting_o", half, 1) and self.field("crc_error_o", half, 1):
                    self.events.append((self.cycle, half, "counted_error"))
            if self.record_lanes:
                if self.lane_first is None:
                    self.lane_first = self.cycle
                lanes = int(dut.mgmt_o.value)
                for half in (A, B):
                    for lane in range(LANES):
                        self.lane_bits[half][lane].append((lanes >> (half * LANES + lane)) & 1)
            self.check_invariants()
            # Watchers drive inputs, which is not allowed in the read-only phase
            await Timer(1, unit="ns")
            for watcher in list(self.watchers):
                watcher(self)

    def check_invariants(self):
        # Two active halves of one attempt use matching maps
        if self.active(A) and self.active(B) and self.attempt(A) == self.attempt(B):
            for half in (A, B):
                peer = 1 - half
                if self.tx_map(half) != self.rx_map(peer):
                    self.problems.append("cycle %d: half %d transmits with a map its peer does not use" % (self.cycle, half))
        for half in (A, B):
            mode = self.field("tx_mode_o", half, 2)
            if (mode == TX_FRAMES) != bool(self.active(half)):
                self.problems.append("cycle %d: half %d frames outside active" % (self.cycle, half))

    async def next_cycle(self):
        """Waits for the next edge and returns in the cycle after it, inputs writable."""
        await RisingEdge(self.dut.clk_i)
        await Timer(1, unit="ns")

    async def cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def wait_for(self, condition, limit, text):
        """Watchdog in cycles: fails when the condition is not met in time."""
        for _ in range(limit):
            if condition():
                return self.cycle
            await self.next_cycle()
        if condition():
            return self.cycle
        raise AssertionError("cycle %d: %s not reached within %d cycles" % (self.cycle, text, limit))

    async def pulse(self, name, halves):
        """Holds an input high for exactly the current cycle; returns that cycle."""
        handle = getattr(self.dut, name)
        handle.value = sum(1 << half for half in halves)
        cycle = self.cycle
        await self.next_cycle()
        handle.value = 0
        return cycle

    def first_active(self, half, after=0):
        for cycle, state in self.states[half]:
            if cycle > after and state == STATE_ACTIVE:
                return cycle
        return None

    def count(self, name, half, after=0):
        return sum(1 for cycle, who, what in self.events if who == half and what == name and cycle > after)

    def both_active(self):
        return bool(self.active(A) and self.active(B) and self.attempt(A) == self.attempt(B))

    def both_down(self):
        return self.state(A) == STATE_DOWN and self.state(B) == STATE_DOWN

    def check_maps(self):
        for half in (A, B):
            peer = 1 - half
            assert self.rx_map(half) == self.bench_maps[half], "half %d receive map differs from its lane test" % half
            assert self.tx_map(half) == self.bench_maps[peer], "half %d transmit map differs from its peer's" % half

    def finish(self):
        for problem in self.problems:
            self.log.error(problem)
        assert not self.problems, "%d problems, first: %s" % (len(self.problems), self.problems[:3])


async def trained_pair(dut, name, maps=None):
    pair = Pair(dut, name)
    if maps is None:
        maps = [random_map(pair.rng), random_map(pair.rng)]
    pair.bench_maps = list(maps)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    await pair.cycles(4)
    return pair


# -----------------------------------------------------------------------------
# Clean training
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_clean(dut):
    """Training out of reset takes exactly the datasheet's count and loads matching maps."""
    pair = Pair(dut, "clean")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    for half in (A, B):
        assert pair.first_active(half) == TRAIN_CYCLES_RESET, "half %d active in cycle %s" % (half, pair.first_active(half))
        assert pair.field("train_cycles_o", half, 16) == TRAIN_CYCLES_RESET
        assert pair.field("windows_o", half, 16) == 1
        assert pair.field("window_errors_o", half, 16) == 0, "pattern window misaligned"
        resumes = [cycle for cycle, who, what in pair.events if who == half and what == "resume_o"]
        assert resumes == [TRAIN_CYCLES_RESET], "resume pulses %s" % resumes
    pair.check_maps()

    # Stays active with no further event
    mark = pair.cycle
    await pair.cycles(3000)
    assert pair.both_active()
    for half in (A, B):
        for name in ("retrain_o", "train_fail_o", "link_down_o", "map_changed_o", "resume_o"):
            assert pair.count(name, half, after=mark) == 0, "%s on half %d while active" % (name, half)
        assert pair.count("map_changed_o", half) == 1
    pair.finish()


@cocotb.test()
async def test_train_message_format(dut):
    """Decodes the management lanes independently and checks format and timing."""
    pair = Pair(dut, "format")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    pair.record_lanes = True
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    await pair.cycles(2 * LONG_LEN)

    for half in (A, B):
        bits = pair.lane_bits[half]
        for lane in range(1, LANES):
            assert bits[lane] == bits[0], "lanes of half %d differ" % half
        messages = decode_lane(bits[0], 1)
        kinds = [kind for _, _, kind, _, _ in messages]
        assert messages, "no message decoded"
        first, last, kind, attempt, _ = messages[0]
        assert (first, last, kind, attempt) == (FIRST_BIT_CYCLE, FIRST_BIT_CYCLE + SHORT_LEN - 1, KIND_TRAIN, 0), messages[0]

        # Copies of one message follow back to back, and a new message starts
        # at once, abandoning the copy in flight
        for (_, end, kind, _, _), (start, _, next_kind, _, _) in zip(messages, messages[1:]):
            if kind == next_kind or (kind, next_kind) == (KIND_TRAIN, KIND_PATTERN):
                assert start == end + 1, "gap or overlap between copies at cycle %d" % start
        order = [k for i, k in enumerate(kinds) if i == 0 or kinds[i - 1] != k]
        assert order == [KIND_TRAIN, KIND_PATTERN, KIND_MAP, KIND_READY, KIND_ACTIVE], order
        firsts = {}
        for start, _, kind, _, _ in messages:
            firsts.setdefault(kind, start)
        assert firsts[KIND_PATTERN] == FIRST_BIT_CYCLE + SHORT_LEN
        assert (firsts[KIND_MAP], firsts[KIND_READY], firsts[KIND_ACTIVE]) == FIRST_BITS_RESET, firsts
        for _, _, kind, attempt, map_word in messages:
            assert attempt == 0
            if kind in LONG_KINDS:
                assert map_word == pair.bench_maps[half], "map in message differs from the receive map"
    pair.finish()


@cocotb.test()
async def test_train_pattern_alignment(dut):
    """The pattern starts PATTERN_LEAD cycles after TRAIN, and the peer's window starts one later."""
    pair = Pair(dut, "alignment")
    starts = {A: [], B: []}
    windows = {A: [], B: []}

    def watch(p):
        for half in (A, B):
            if p.field("pattern_tx_start_o", half, 1):
                starts[half].append(p.cycle)
            if p.field("pattern_rx_start_o", half, 1):
                windows[half].append(p.cycle)

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    announcement_end = FIRST_BIT_CYCLE + SHORT_LEN - 1
    for half in (A, B):
        assert starts[half] == [announcement_end + PATTERN_LEAD], starts
        assert windows[1 - half] == [announcement_end + PATTERN_LEAD + 1], windows
    pair.finish()


# -----------------------------------------------------------------------------
# Bad management lanes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_three_lanes_bad(dut):
    """Any three of four lanes bad in each direction leave the count unchanged."""
    pair = Pair(dut, "three_bad")
    cases = [(0b1110, 0b0111), (0b1101, 0b1011), (0b1011, 0b1110), (0b0111, 0b1101)]
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    for bad_a, bad_b in cases:
        pair.set_bad(A, bad_a)
        pair.set_bad(B, bad_b)
        pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
        pair.apply()
        await pair.cycles(pair.rng.randrange(1, 300))
        request = await pair.pulse("retrain_req_i", [A, B])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
        for half in (A, B):
            assert pair.first_active(half, request) == request + TRAIN_CYCLES_RESET, (bad_a, bad_b, half)
        pair.check_maps()
    assert pair.count("train_fail_o", A) == 0 and pair.count("train_fail_o", B) == 0
    pair.finish()


@cocotb.test()
async def test_train_single_lane_every_step(dut):
    """One corrupted lane that moves at every step never changes the count."""
    pair = Pair(dut, "single_lane")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    moves = {"count": 0}

    def watch(p):
        for half in (A, B):
            if p.states[half] and p.states[half][-1][0] == p.cycle:
                moves["count"] += 1
                p.bad[1 - half] = 1 << (moves["count"] % LANES)
                p.bad[half] = 1 << ((moves["count"] + 1) % LANES)
                p.apply()

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    assert pair.first_active(A) == TRAIN_CYCLES_RESET and pair.first_active(B) == TRAIN_CYCLES_RESET
    pair.check_maps()

    # One-sided retrain with a lane of each direction bad
    await pair.cycles(100)
    request = await pair.pulse("retrain_req_i", [B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    assert pair.first_active(B, request) == request + TRAIN_CYCLES_REQUESTER
    assert pair.first_active(A, request) == request + PEER_TRIGGER_CYCLE + TRAIN_CYCLES_PEER
    assert moves["count"] >= 8
    assert pair.count("train_fail_o", A) == 0 and pair.count("train_fail_o", B) == 0
    pair.finish()


@cocotb.test()
async def test_train_moving_bad_lane(dut):
    """One bad lane at a time that moves every 37 cycles leaves no lane with a
    whole long copy, and the vote over the lanes keeps the count."""
    pair = Pair(dut, "moving_lane")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    slot = 37
    voted = [0, 0]

    def watch(p):
        lane = (p.cycle // slot) % LANES
        wanted = [1 << lane, 1 << ((lane + 2) % LANES)]
        if p.bad != wanted:
            p.bad = wanted
            p.apply()
        for half in (A, B):
            mgmt = p.dut.g_half[half].u_mgmt
            if int(mgmt.msg_valid_o.value) and int(mgmt.lane_good_o.value) == 0:
                voted[half] += 1

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    for half in (A, B):
        assert pair.first_active(half) == TRAIN_CYCLES_RESET, "half %d active in cycle %s" % (half, pair.first_active(half))
    pair.check_maps()

    # Requests on both halves with the fault still moving
    await pair.cycles(200)
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    pair.apply()
    request = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    for half in (A, B):
        assert pair.first_active(half, request) == request + TRAIN_CYCLES_RESET
        assert pair.count("train_fail_o", half) == 0
    pair.check_maps()
    pair.log.info("messages taken from the vote alone: %s", voted)
    assert min(voted) > 0, "the case was not reached: every message had a good lane"
    pair.finish()


# -----------------------------------------------------------------------------
# Lost ready messages (the training loop of the protocol model)
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_lost_ready_loop(dut):
    """Ready messages lost in turn toward each half: both go down within the retry bound."""
    pair = Pair(dut, "lost_ready")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    for half in (A, B):
        pair.set("step_timeout", half, 1400)
    rounds = {"victim": B, "count": 0, "armed": False}

    # The victim must reach its ready step on the other's map message and
    # then miss the other's ready, while the other becomes active on the
    # victim's ready. The victim changes sides every round.
    def watch(p):
        victim = rounds["victim"]
        other = 1 - victim
        bad_other = 0b1111 if p.state(victim) == STATE_MAP else 0
        bad_victim = 0b1111 if p.state(victim) == STATE_READY else 0
        if p.bad[other] != bad_other or p.bad[victim] != bad_victim:
            p.bad[other] = bad_other
            p.bad[victim] = bad_victim
            p.apply()
        if p.state(victim) == STATE_READY:
            rounds["armed"] = True
        elif rounds["armed"] and p.state(victim) != STATE_READY:
            rounds["armed"] = False
            rounds["count"] += 1
            rounds["victim"] = other

    pair.watchers.append(watch)
    await pair.start()
    bound = 2 * (TRAIN_RETRIES + 1) * (1400 + TRAIN_CYCLES_REQUESTER)
    await pair.wait_for(pair.both_down, bound, "both halves down")
    fails = [pair.count("train_fail_o", half) for half in (A, B)]
    pair.log.info("rounds %d, failed steps %s", rounds["count"], fails)
    assert rounds["count"] >= 2, "the loop was not entered"
    assert max(fails) == TRAIN_RETRIES + 1 and sum(fails) <= 2 * (TRAIN_RETRIES + 1), fails
    for half in (A, B):
        assert pair.count("link_down_o", half) == 1
    assert pair.attempt(A) == pair.attempt(B)
    # Both stay down until software asks
    await pair.cycles(3000)
    assert pair.both_down()

    # A retrain on both halves brings the link up
    pair.watchers.clear()
    pair.set_bad(A, 0)
    pair.set_bad(B, 0)
    request = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_active, 2 * TRAIN_CYCLES_RESET, "both halves active")
    assert pair.first_active(A, request) == request + TRAIN_CYCLES_RESET
    pair.check_maps()
    pair.finish()


@cocotb.test()
async def test_train_lost_ready_once(dut):
    """Lanes toward one half bad around its ready step once: the link comes up in the next attempt."""
    pair = Pair(dut, "lost_once")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    for half in (A, B):
        pair.set("step_timeout", half, 1400)
    seen = {"done": False}

    def watch(p):
        if not seen["done"] and p.state(B) == STATE_READY:
            p.set_bad(B, 0b1111)
            seen["done"] = True
        elif p.bad[B] and p.state(B) != STATE_READY:
            p.set_bad(B, 0)

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(lambda: pair.both_active() and pair.attempt(A) == 1, 4 * TRAIN_CYCLES_REQUESTER + 1400, "active in attempt 1")
    assert pair.count("train_fail_o", B) == 1 and pair.count("train_fail_o", A) == 0
    assert pair.first_active(A) < pair.first_active(B), "half A was not active first"
    pair.check_maps()
    pair.finish()


# -----------------------------------------------------------------------------
# Retrains
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_both_start_at_once(dut):
    """Software requests on both halves in one cycle train like a reset."""
    pair = await trained_pair(dut, "both_at_once")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    pair.apply()
    request = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    for half in (A, B):
        assert pair.first_active(half, request) == request + TRAIN_CYCLES_RESET
        assert pair.field("train_cycles_o", half, 16) == TRAIN_CYCLES_RESET
        assert pair.count("retrain_o", half, request - 1) == 1
        assert pair.attempt(half) == 1
    pair.check_maps()
    pair.finish()


@cocotb.test()
async def test_train_software_retrain(dut):
    """A request on one half: the peer joins, and the counts are the datasheet's."""
    maps = None
    pair = await trained_pair(dut, "software", maps)
    for requester in (A, B):
        joiner = 1 - requester
        old = list(pair.bench_maps)
        changed = requester == B
        if changed:
            pair.bench_maps[requester] = other_map(pair.rng, old[requester])
            pair.apply()
        request = await pair.pulse("retrain_req_i", [requester])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
        await pair.cycles(2)
        assert pair.first_active(requester, request) == request + TRAIN_CYCLES_REQUESTER
        assert pair.first_active(joiner, request) == request + PEER_TRIGGER_CYCLE + TRAIN_CYCLES_PEER
        assert pair.field("train_cycles_o", requester, 16) == TRAIN_CYCLES_REQUESTER
        assert pair.field("train_cycles_o", joiner, 16) == TRAIN_CYCLES_PEER
        for half in (A, B):
            assert pair.count("retrain_o", half, request - 1) == 1
            assert pair.count("map_changed_o", half, request - 1) == (1 if changed else 0), (half, changed, old)
        pair.check_maps()
    pair.finish()


@cocotb.test()
async def test_train_error_trigger(dut):
    """ERR_THRESHOLD errors in a window, or 32 in a row, start a retrain."""
    pair = await trained_pair(dut, "errors")

    # Threshold within one window, CRC errors and mismatches mixed, one in
    # the same cycle counted once
    pair.set("err_threshold", A, 6)
    pair.set("err_window", A, 200)
    for index in range(5):
        await pair.cycles(17)
        if index == 2:
            dut.crc_error_i.value = 1
            dut.sb_mismatch_i.value = 1
        elif index % 2:
            dut.sb_mismatch_i.value = 1
        else:
            dut.crc_error_i.value = 1
        await pair.next_cycle()
        dut.crc_error_i.value = 0
        dut.sb_mismatch_i.value = 0
    await pair.cycles(20)
    assert pair.both_active() and pair.count("retrain_o", A) == 0, "retrain before the threshold"
    dut.crc_error_i.value = 1
    error_cycle = pair.cycle
    await pair.next_cycle()
    dut.crc_error_i.value = 0
    await pair.cycles(4)
    leave = [cycle for cycle, state in pair.states[A] if cycle > error_cycle]
    assert leave and leave[0] == error_cycle + RETRAIN_DELAY, "retrain started in cycle %s" % leave[:1]
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")

    # Errors spread over windows never add up
    mark = pair.cycle
    pair.set("err_window", A, 50)
    for _ in range(12):
        await pair.cycles(30)
        dut.crc_error_i.value = 1
        await pair.next_cycle()
        dut.crc_error_i.value = 0
    await pair.cycles(10)
    assert pair.count("retrain_o", A, mark) == 0, "errors of different windows were added"

    # 31 in a row then a clean frame: nothing; 32 in a row: retrain
    pair.set("err_threshold", A, 0)
    pair.set("err_window", A, 1024)
    dut.crc_error_i.value = 1
    await pair.cycles(ERR_RUN - 1)
    dut.crc_error_i.value = 0
    await pair.cycles(5)
    assert pair.count("retrain_o", A, mark) == 0, "retrain after 31 errors in a row"
    dut.crc_error_i.value = 1
    await pair.cycles(ERR_RUN - 1)
    error_cycle = pair.cycle
    await pair.next_cycle()
    dut.crc_error_i.value = 0
    await pair.cycles(4)
    leave = [cycle for cycle, state in pair.states[A] if cycle > error_cycle]
    assert leave and leave[0] == error_cycle + RETRAIN_DELAY, "run retrain in cycle %s" % leave[:1]
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    assert pair.count("retrain_o", A, mark) == 1 and pair.count("retrain_o", B, mark) == 1
    pair.check_maps()
    pair.finish()


# -----------------------------------------------------------------------------
# Failures
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_retries_exhausted(dut):
    """An unrepairable direction fails every attempt: both halves go down and report it."""
    pair = Pair(dut, "exhausted")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    pair.bench_ok = [1, 0]
    await pair.start()
    await pair.wait_for(pair.both_down, (TRAIN_RETRIES + 2) * TRAIN_CYCLES_REQUESTER, "both halves down")
    await pair.cycles(10)
    assert pair.count("train_fail_o", B) == TRAIN_RETRIES + 1
    assert pair.count("train_fail_o", A) == 0
    for half in (A, B):
        assert pair.count("link_down_o", half) == 1
        assert pair.count("resume_o", half) == 0
    down_at = [next(c for c, s in pair.states[h] if s == STATE_DOWN) for h in (A, B)]
    assert down_at[A] > down_at[B], "half A went down before the half that failed"
    assert pair.attempt(A) == pair.attempt(B) == TRAIN_RETRIES

    # A request on one half alone: its peer went down on its own retries,
    # which cleared its rejoin flag, so it stays down and announces the
    # attempt it noted, and the half takes that DOWN as its own at once
    mark = pair.cycle
    pair.bench_ok = [1, 1]
    pair.apply()
    await pair.pulse("retrain_req_i", [A])
    await pair.wait_for(lambda: pair.state(A) == STATE_PATTERN, 5, "half A training")
    await pair.wait_for(lambda: pair.state(A) == STATE_DOWN, 4 * SHORT_LEN, "half A down again")
    assert pair.state(B) == STATE_DOWN and pair.count("train_fail_o", A, mark) == 0
    assert pair.count("link_down_o", A, mark) == 1

    # Half B noted half A's attempt numbers while down, so requests on both
    # train like a reset, however soon they follow the last message
    assert pair.attempt(A) == pair.attempt(B)
    request = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    for half in (A, B):
        assert pair.first_active(half, request) == request + TRAIN_CYCLES_RESET
    pair.check_maps()

    # No retries at all
    mark = pair.cycle
    pair.set("train_retries", A, 0)
    pair.set("train_retries", B, 0)
    pair.bench_ok = [0, 1]
    pair.apply()
    await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_down, 2 * TRAIN_CYCLES_RESET, "both halves down")
    assert pair.count("train_fail_o", A, mark) == 1
    pair.finish()


@cocotb.test()
async def test_train_one_sided_gate(dut):
    """A one-sided request with frames as the peer sends them: one retrain each, then a quiet link."""
    pair = await trained_pair(dut, "one_sided_gate")
    request = await pair.pulse("retrain_req_i", [A])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    await pair.cycles(10)

    # The peer starts on its own run trigger, and both are active once
    assert pair.first_active(A, request) == request + TRAIN_CYCLES_REQUESTER
    assert pair.first_active(B, request) == request + PEER_TRIGGER_CYCLE + TRAIN_CYCLES_PEER
    leave = [cycle for cycle, state in pair.states[B] if cycle > request]
    assert leave[0] == request + PEER_TRIGGER_CYCLE + 1, "peer left active in cycle %d" % leave[0]
    assert pair.field("train_cycles_o", A, 16) == TRAIN_CYCLES_REQUESTER
    assert pair.field("train_cycles_o", B, 16) == TRAIN_CYCLES_PEER
    for half in (A, B):
        assert pair.count("retrain_o", half, request - 1) == 1
        assert pair.count("train_fail_o", half, request - 1) == 0
        assert pair.count("resume_o", half, request - 1) == 1
    # Only the peer's checks before its trigger count. Its 239 bad checks
    # while the requester is still in its ready step do not.
    assert pair.count("counted_error", A, request - 1) == 0
    assert pair.count("counted_error", B, request - 1) == PEER_CRC_ERRORS, pair.count("counted_error", B, request - 1)

    # No further retrain for a long run
    mark = pair.cycle
    await pair.cycles(100000)
    assert pair.both_active()
    for half in (A, B):
        assert pair.field("counting_o", half, 1) == 1
        for name in ("retrain_o", "train_fail_o", "link_down_o", "resume_o", "counted_error"):
            assert pair.count(name, half, mark) == 0, "%s on half %d" % (name, half)
    pair.finish()


@cocotb.test()
async def test_train_no_copy_inside_map(dut):
    """Half B's receive map holds, in the old message format, a short copy of
    TRAIN in attempt 0 inside every long message. Attempts 1 to 9 on requests
    on both halves in one cycle must each train like a reset, the last one
    with TRAIN_RETRIES = 0."""
    groups = [[] for _ in range(GROUPS)]
    groups[6], groups[5], groups[4], groups[3] = [0, 15], [26, 32], [3, 5], [18, 19]
    pair = await trained_pair(dut, "no_copy_inside_map", maps=[random_map(make_rng("inside_map")), pack_map(groups)])
    pair.check_maps()
    for attempt in range(1, 10):
        if attempt == 9:
            pair.set("train_retries", A, 0)
            pair.set("train_retries", B, 0)
        request = await pair.pulse("retrain_req_i", [A, B])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active in attempt %d" % attempt)
        assert pair.attempt(A) == pair.attempt(B) == attempt, (attempt, pair.attempt(A), pair.attempt(B))
        for half in (A, B):
            assert pair.first_active(half, request) == request + TRAIN_CYCLES_RESET, (attempt, half)
            assert pair.count("train_fail_o", half, request) == 0, (attempt, half)
            assert pair.count("link_down_o", half, request) == 0, (attempt, half)
        pair.check_maps()
        await pair.cycles(20)
    pair.finish()


@cocotb.test()
async def test_train_one_sided_threshold(dut):
    """One-sided requests with ERR_THRESHOLD from 1 to 32 on the peer: from 2 up the
    cycles of the default case, and at 1 the peer active first, one READY copy ahead."""
    pair = await trained_pair(dut, "one_sided_threshold")
    for threshold in range(1, 33):
        pair.set("err_threshold", B, threshold)
        await pair.cycles(pair.rng.randrange(20, 200))
        request = await pair.pulse("retrain_req_i", [A])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
        # The peer's training starts with the trigger of its errors in
        # cycles 2, 3 and so on, or with the run of 32
        start_b = min(threshold, ERR_RUN) + RETRAIN_DELAY
        active_b = pair.first_active(B, request) - request
        active_a = pair.first_active(A, request) - request
        if threshold == 1:
            expected = (TRAIN_CYCLES_RESET, TRAIN_CYCLES_RESET + 4)
        else:
            expected = (PEER_TRIGGER_CYCLE + TRAIN_CYCLES_PEER, TRAIN_CYCLES_REQUESTER)
        assert (active_b, active_a) == expected, "threshold %d: active in cycles %d and %d, expected %s" % (
            threshold,
            active_b,
            active_a,
            expected,
        )
        assert pair.field("train_cycles_o", B, 16) == expected[0] - start_b, threshold
        for half in (A, B):
            assert pair.count("train_fail_o", half, request) == 0, threshold
            assert pair.count("retrain_o", half, request) == 1, threshold
        pair.check_maps()
        await pair.cycles(10)
    pair.set("err_threshold", B, ERR_THRESHOLD)
    pair.finish()


@cocotb.test()
async def test_train_ready_lost_briefly(dut):
    """Lanes into A bad for 100 cycles while B's READY crosses out of reset.
    B becomes active on A's READY and sees no frame until A takes its ACTIVE,
    which must not start a retrain."""
    pair = Pair(dut, "ready_lost_briefly")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    window = (TRAIN_CYCLES_RESET - 220, TRAIN_CYCLES_RESET - 120)

    def watch(p):
        wanted = 0b1111 if window[0] <= p.cycle < window[1] else 0
        if p.bad[A] != wanted:
            p.set_bad(A, wanted)

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    await pair.cycles(10)

    # A becomes active one ACTIVE copy after B, in the first attempt
    assert pair.first_active(B) == TRAIN_CYCLES_RESET, pair.first_active(B)
    assert pair.first_active(A) == TRAIN_CYCLES_RESET + LONG_LEN + MGMT_RX_LATENCY + 1, pair.first_active(A)
    assert pair.attempt(A) == 0 and pair.attempt(B) == 0
    for half in (A, B):
        for name in ("retrain_o", "train_fail_o", "link_down_o", "counted_error"):
            assert pair.count(name, half) == 0, "%s on half %d" % (name, half)
    pair.check_maps()

    mark = pair.cycle
    await pair.cycles(20000)
    assert pair.both_active()
    for half in (A, B):
        for name in ("retrain_o", "train_fail_o", "link_down_o", "resume_o", "counted_error"):
            assert pair.count(name, half, mark) == 0, "%s on half %d" % (name, half)
    pair.finish()


@cocotb.test()
async def test_train_peer_frames_dead(dut):
    """Frames toward one half never check good: it fails, goes down and takes its peer down."""
    pair = Pair(dut, "frames_dead")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    step_timeout = 1500
    for half in (A, B):
        pair.set("train_retries", half, 0)
        pair.set("step_timeout", half, step_timeout)
    pair.frames_bad = [0, 1]
    await pair.start()
    await pair.wait_for(lambda: pair.state(B) == STATE_ACTIVE, 2 * TRAIN_CYCLES_RESET, "half B active")
    active_b = pair.first_active(B)
    await pair.wait_for(pair.both_down, step_timeout + 400, "both halves down")
    down = [next(c for c, s in pair.states[h] if s == STATE_DOWN) for h in (A, B)]
    assert down[B] == active_b + step_timeout, (active_b, down)
    # Half A triggers on the silence, and half B answers its TRAIN with DOWN
    assert down[A] <= down[B] + 200, down
    assert pair.count("train_fail_o", B) == 1 and pair.count("train_fail_o", A) == 0
    assert pair.count("retrain_o", A) == 1
    for half in (A, B):
        assert pair.count("link_down_o", half) == 1
    pair.finish()


@cocotb.test()
async def test_train_requests_apart(dut):
    """Both halves down, then requests on the two halves 100 and 1,000 cycles
    apart in either order. The first half goes down again on the other's DOWN
    and joins the attempt of the second request on its TRAIN."""
    pair = Pair(dut, "requests_apart")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    step_timeout = 1500
    for half in (A, B):
        pair.set("train_retries", half, 0)
        pair.set("step_timeout", half, step_timeout)
    await pair.start()
    for first, gap in ((A, 100), (B, 100), (A, 1000), (B, 1000)):
        second = 1 - first
        label = "first request on half %d, %d cycles apart" % (first, gap)

        # Frames toward one half never good: it goes down and takes its peer down
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
        pair.frames_bad[second] = 1
        pair.apply()
        await pair.wait_for(pair.both_down, 2 * step_timeout + 2 * TRAIN_CYCLES_REQUESTER, "both halves down")
        pair.frames_bad = [0, 0]
        pair.apply()
        await pair.cycles(pair.rng.randrange(10, 300))

        mark = pair.cycle
        await pair.pulse("retrain_req_i", [first])
        await pair.cycles(gap - 1)
        request = await pair.pulse("retrain_req_i", [second])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, label)
        # The second requester trains like the requester of a one-sided
        # request, and the first half like its peer joining on the TRAIN
        assert pair.first_active(second, request) == request + TRAIN_CYCLES_REQUESTER, label
        assert pair.first_active(first, request) == request + TRAIN_CYCLES_JOIN_AT + TRAIN_CYCLES_JOINED, label
        assert pair.field("train_cycles_o", first, 16) == TRAIN_CYCLES_JOINED, label
        assert pair.count("link_down_o", first, mark) == 1, label
        assert pair.count("link_down_o", second, mark) == 0, label
        for half in (A, B):
            assert pair.count("retrain_o", half, mark) == 0, label
            assert pair.count("train_fail_o", half, mark) == 0, label
        pair.check_maps()
        await pair.cycles(20)
    pair.finish()


@cocotb.test()
async def test_train_step_floors(dut):
    """STEP_TIMEOUT written 0 with TRAIN_LEN = 256, so that the floors of
    TRAIN_LEN + 120 and 530 are in use: the joined pattern step and the long
    map and ready steps of two requests on down halves end in time."""
    pair = Pair(dut, "step_floors")
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    for half in (A, B):
        pair.set("train_retries", half, 0)
        pair.set("step_timeout", half, 1500)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    pair.frames_bad[B] = 1
    pair.apply()
    await pair.wait_for(pair.both_down, 3000 + 2 * TRAIN_CYCLES_REQUESTER, "both halves down")
    pair.frames_bad = [0, 0]
    shorter = TRAIN_LEN - 256
    for half in (A, B):
        pair.set("train_len", half, 256)
        pair.set("step_timeout", half, 0)
    await pair.cycles(20)

    mark = pair.cycle
    await pair.pulse("retrain_req_i", [A])
    await pair.cycles(999)
    request = await pair.pulse("retrain_req_i", [B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    assert pair.first_active(B, request) == request + TRAIN_CYCLES_REQUESTER - shorter
    assert pair.first_active(A, request) == request + TRAIN_CYCLES_JOIN_AT + TRAIN_CYCLES_JOINED - shorter
    for half in (A, B):
        assert pair.count("train_fail_o", half, mark) == 0, half
    pair.check_maps()
    pair.finish()


async def down_half_apart(pair):
    """Both halves down with attempt numbers eight apart, after requests on
    one down half that the other could not hear."""
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    for half in (A, B):
        pair.set("train_len", half, 64)
        pair.set("step_timeout", half, 600)
    pair.bench_ok = [1, 0]
    await pair.start()
    await pair.wait_for(pair.both_down, (TRAIN_RETRIES + 2) * 1400, "both halves down")
    base = pair.attempt(A)
    assert pair.attempt(B) == base

    # Half A hears nothing while half B uses up two requests alone
    pair.bench_ok = [1, 1]
    pair.set_bad(A, 0b1111)
    for _ in range(2):
        mark = pair.cycle
        await pair.pulse("retrain_req_i", [B])
        await pair.cycles(5)
        await pair.wait_for(lambda: pair.state(B) == STATE_DOWN, (TRAIN_RETRIES + 2) * 700, "half B down again")
        assert pair.count("train_fail_o", B, mark) == TRAIN_RETRIES + 1
    assert pair.attempt(B) == (base + 2 * (TRAIN_RETRIES + 1)) % 16
    assert (pair.attempt(B) - pair.attempt(A)) % 16 == 8, (pair.attempt(A), pair.attempt(B))


@cocotb.test()
async def test_train_attempts_half_apart(dut):
    """Attempt numbers exactly eight apart still agree which attempt is newer."""
    pair = Pair(dut, "half_apart")
    await down_half_apart(pair)

    # Lanes recover and both halves are asked in that very cycle
    pair.set_bad(A, 0)
    starts = ((pair.attempt(A) + 1) % 16, (pair.attempt(B) + 1) % 16)
    request = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    assert pair.attempt(A) == pair.attempt(B) == max(starts), (starts, pair.attempt(A))
    assert pair.count("link_down_o", A, request) == 0 and pair.count("link_down_o", B, request) == 0
    pair.check_maps()
    pair.finish()


@cocotb.test()
async def test_train_requests_on_down_copies(dut):
    """Both halves down eight apart, and requests on both in the cycle in which
    the last bit of half B's DOWN copy is on the lanes, so that half A takes
    that DOWN, newer than its new attempt, three cycles into its training.
    The half restarts after the DOWN's attempt instead of going down."""
    pair = Pair(dut, "down_copies")
    await down_half_apart(pair)

    pair.set_bad(A, 0)
    # The first copy that starts after the lanes recover
    await pair.cycles(SHORT_LEN)
    copy_end = pair.dut.g_half[B].u_mgmt.copy_end_o
    await pair.wait_for(lambda: int(copy_end.value) == 1, 2 * SHORT_LEN, "end of a DOWN copy of half B")
    base = pair.attempt(A)
    attempts = []

    def watch(p):
        if not attempts or attempts[-1] != p.attempt(A):
            attempts.append(p.attempt(A))

    request = await pair.pulse("retrain_req_i", [A, B])
    pair.watchers.append(watch)
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    # Half A's own attempt, then the one after half B's DOWN, which is half
    # B's new attempt
    assert attempts == [(base + 1) % 16, (base + 9) % 16], (base, attempts)
    assert pair.attempt(A) == pair.attempt(B) == (base + 9) % 16
    for half in (A, B):
        assert pair.count("link_down_o", half, request) == 0, half
        assert pair.count("train_fail_o", half, request) == 0, half
    pair.check_maps()
    pair.finish()


@cocotb.test()
async def test_train_down_one_side(dut):
    """A half uses up its retries while its peer cannot hear it: the peer goes down on the announcement."""
    pair = await trained_pair(dut, "one_side")
    pair.set_bad(B, 0b1111)
    pair.bench_ok = [0, 1]
    pair.apply()
    request = await pair.pulse("retrain_req_i", [A])

    # Half B sees no frame and starts its own training on its run trigger,
    # then times out in every pattern step, since it never hears half A
    await pair.wait_for(lambda: pair.state(A) == STATE_DOWN, (TRAIN_RETRIES + 2) * (STEP_TIMEOUT + 200), "half A down")
    assert pair.count("train_fail_o", A, request) == TRAIN_RETRIES + 1
    assert pair.count("retrain_o", B, request) == 1
    assert pair.state(B) in (STATE_PATTERN, STATE_MAP, STATE_READY), "half B state %d" % pair.state(B)

    # Half A announces the newest attempt it has noted, so half B takes it
    # as its own or newer once it can hear again
    pair.set_bad(B, 0)
    await pair.wait_for(lambda: pair.state(B) == STATE_DOWN, 3 * SHORT_LEN, "half B down")
    for half in (A, B):
        assert pair.count("link_down_o", half, request) == 1
    # Half A gave up on its own retries, which cleared its rejoin flag, so it
    # never joined half B's later attempts
    down_a = next(c for c, state in pair.states[A] if c > request and state == STATE_DOWN)
    assert [state for c, state in pair.states[A] if c > down_a] == [], pair.states[A][-3:]
    pair.finish()


@cocotb.test()
async def test_train_stale_map(dut):
    """A half times out in ready as its peer goes active and then finds another map."""
    pair = Pair(dut, "stale")
    first = [random_map(pair.rng), random_map(pair.rng)]
    second_b = other_map(pair.rng, first[B])
    pair.bench_maps = list(first)
    for half in (A, B):
        pair.set("step_timeout", half, 1400)
    phase = {"bad": False, "done": False}

    def watch(p):
        if not phase["done"] and not phase["bad"] and p.state(B) == STATE_READY:
            p.set_bad(B, 0b1111)
            phase["bad"] = True
        elif phase["bad"] and not phase["done"] and p.state(B) == STATE_PATTERN:
            # Next window of B gives another map; A's stale active stays on the lanes
            p.bench_maps[B] = second_b
            p.set_bad(B, 0)
            phase["done"] = True

    pair.watchers.append(watch)
    await pair.start()
    await pair.wait_for(lambda: phase["done"], 3 * TRAIN_CYCLES_RESET + 1400, "timeout of half B")
    assert pair.state(A) == STATE_ACTIVE, "half A should have been active"
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both halves active")
    assert pair.attempt(A) == pair.attempt(B) == 1
    assert pair.rx_map(B) == second_b and pair.tx_map(A) == second_b
    pair.check_maps()
    pair.finish()


# -----------------------------------------------------------------------------
# Down halves taking newer messages
# -----------------------------------------------------------------------------
# Kinds that a down half can take in place of a lost TRAIN
IN_PLACE_OF_TRAIN = (KIND_PATTERN, KIND_MAP, KIND_READY, KIND_ACTIVE)
KIND_NAMES = {
    KIND_TRAIN: "TRAIN",
    KIND_MAP: "MAP",
    KIND_READY: "READY",
    KIND_ACTIVE: "ACTIVE",
    KIND_DOWN: "DOWN",
    KIND_PATTERN: "PATTERN",
}
SHORT_TRAIN_LEN = 64
SHORT_STEP_TIMEOUT = 600


def message(pair, kind, attempt):
    return encode(kind, attempt % 16, random_map(pair.rng) if kind in LONG_KINDS else None)


async def short_training_pair(dut, name, retries):
    pair = Pair(dut, name)
    pair.bench_maps = [random_map(pair.rng), random_map(pair.rng)]
    for half in (A, B):
        pair.set("train_len", half, SHORT_TRAIN_LEN)
        pair.set("step_timeout", half, SHORT_STEP_TIMEOUT)
        pair.set("train_retries", half, retries)
    await pair.start()
    await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active")
    return pair


async def flagged_down(pair):
    """Both halves down in one attempt with their rejoin flags set: requests on
    both while each is deaf to the other, then a DOWN of the new attempt into
    each. Both stay deaf."""
    assert pair.both_active(), "the pair must start active"
    attempt = (pair.attempt(A) + 1) % 16
    pair.deafen((A, B))
    mark = await pair.pulse("retrain_req_i", [A, B])
    await pair.send((A, B), encode(KIND_DOWN, attempt))
    await pair.cycles(1)
    assert pair.both_down(), "states %d and %d" % (pair.state(A), pair.state(B))
    for half in (A, B):
        assert pair.attempt(half) == attempt
        assert pair.count("link_down_o", half, mark) == 1 and pair.count("train_fail_o", half, mark) == 0
    return attempt


async def restore(pair):
    """Both halves hear each other again, and requests on both bring them up."""
    pair.hear((A, B))
    await pair.wait_for(lambda: pair.both_active() or pair.both_down(), 4 * SHORT_STEP_TIMEOUT, "a settled pair")
    if pair.both_down():
        # Each notes the other's attempt, so the requests start the same one
        await pair.cycles(2 * SHORT_LEN + 8)
        await pair.pulse("retrain_req_i", [A, B])
        await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_RESET, "both halves active after the requests")


def down_stays(pair, half, mark, attempt, take, label):
    """Checks a down half that took a message in cycle take: it stayed down,
    announced the attempt in DOWN and raised no event."""
    pair.expect([s for c, s in pair.states[half] if c > mark] == [], "%s: half left down, %s" % (label, pair.states[half][-2:]))
    pair.expect(pair.attempt(half) == attempt % 16, "%s: attempt %d, expected %d" % (label, pair.attempt(half), attempt % 16))
    for name in ("retrain_o", "train_fail_o", "link_down_o"):
        pair.expect(pair.count(name, half, mark) == 0, "%s: %s pulsed" % (label, name))
    first = pair.sent(half, take)[:1]
    expected = (take + FIRST_BIT_CYCLE, take + FIRST_BIT_CYCLE + SHORT_LEN - 1, KIND_DOWN, attempt % 16)
    pair.expect(first and first[0][:4] == expected, "%s: first message %s, expected %s" % (label, first, expected))


@cocotb.test()
async def test_train_down_rejoin_other_kind(dut):
    """A down half with its rejoin flag takes a newer PATTERN, MAP, READY or
    ACTIVE in place of a lost TRAIN: the step fails at once and the half
    starts the attempt after the message's with one retry counted. Either
    the peer joins that attempt and both become active, or the half stays
    deaf and its next failed step, with TRAIN_RETRIES = 1, takes it down."""
    pair = await short_training_pair(dut, "down_rejoin_other_kind", 1)
    shorter = TRAIN_LEN - SHORT_TRAIN_LEN
    for index, kind in enumerate(IN_PLACE_OF_TRAIN):
        for joined in (True, False):
            label = "%s, %s" % (KIND_NAMES[kind], "peer joins" if joined else "peer deaf")
            base = await flagged_down(pair)
            newer = base + (1 + index if joined else 7 - index)
            started = (newer + 1) % 16
            pair.record()
            mark = pair.cycle
            if joined:
                pair.hear([B])
            take = await pair.send([A], message(pair, kind, newer))
            if joined:
                pair.hear([A])
            await pair.cycles(1)

            # Failed step and the attempt after the message's
            fails = pair.count("train_fail_o", A, mark)
            pair.expect(fails == 1, "%s: %d train_fail pulses" % (label, fails))
            pair.expect(pair.state(A) == STATE_PATTERN, "%s: half A in state %d, expected the pattern step" % (label, pair.state(A)))
            pair.expect(pair.attempt(A) == started, "%s: attempt %d, expected %d" % (label, pair.attempt(A), started))
            pair.expect(pair.states[A][-1] == (take + 1, STATE_PATTERN), "%s: last state change %s" % (label, pair.states[A][-1]))
            await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN)
            first = pair.sent(A, take)[:1]
            expected = (take + FIRST_BIT_CYCLE, take + FIRST_BIT_CYCLE + SHORT_LEN - 1, KIND_TRAIN, started)
            pair.expect(first and first[0][:4] == expected, "%s: first message %s, expected %s" % (label, first, expected))

            if joined:
                # The peer joins on the half's TRAIN, and the half trains like a requester
                await pair.wait_for(lambda: pair.both_active() or pair.both_down(), 3 * TRAIN_CYCLES_REQUESTER, label)
                pair.expect(pair.both_active(), "%s: both halves down" % label)
                if pair.both_active():
                    pair.expect(pair.attempt(A) == started, "%s: active in attempt %d" % (label, pair.attempt(A)))
                    after = pair.first_active(A, take) - take
                    pair.expect(after == TRAIN_CYCLES_REQUESTER - shorter, "%s: active %d cycles after the take" % (label, after))
                    cycles = pair.field("train_cycles_o", A, 16)
                    pair.expect(cycles == TRAIN_CYCLES_REQUESTER - shorter, "%s: TRAIN_CYCLES %d" % (label, cycles))
                    pair.check_maps()
                fails = [pair.count("train_fail_o", half, mark) for half in (A, B)]
                pair.expect(fails == [1, 0], "%s: train_fail pulses %s of the two halves" % (label, fails))
            else:
                # One retry already counted, so the next failed step is the last
                await pair.wait_for(
                    lambda: pair.state(A) != STATE_PATTERN or pair.count("train_fail_o", A, mark) > 1,
                    2 * SHORT_STEP_TIMEOUT,
                    label + ", end of the step",
                )
                await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN)
                pair.expect(pair.state(A) == STATE_DOWN, "%s: half A in state %d after its next failed step" % (label, pair.state(A)))
                pair.expect(pair.attempt(A) == started, "%s: down in attempt %d" % (label, pair.attempt(A)))
                fails = pair.count("train_fail_o", A, mark)
                downs = pair.count("link_down_o", A, mark)
                pair.expect(fails == 2, "%s: %d train_fail pulses" % (label, fails))
                pair.expect(downs == 1, "%s: %d link_down pulses" % (label, downs))
                announced = [m[3] for m in pair.sent(A, take) if m[2] == KIND_DOWN]
                pair.expect(announced[:1] == [started], "%s: DOWN copies of attempts %s" % (label, announced[:3]))
            for half in (A, B):
                pair.expect(pair.count("retrain_o", half, mark) == 0, "%s: retrain_o of half %d" % (label, half))
            pair.record_lanes = False
            await restore(pair)
    pair.finish()


@cocotb.test()
async def test_train_down_rejoin_no_retries(dut):
    """With TRAIN_RETRIES = 0 a down half with its rejoin flag has no retry to
    count, so a newer PATTERN, MAP, READY or ACTIVE is only noted: it stays
    down in the message's attempt, announces it and raises no event. Its flag
    is kept, so a later newer TRAIN is joined."""
    pair = await short_training_pair(dut, "down_rejoin_no_retries", 0)
    for index, kind in enumerate(IN_PLACE_OF_TRAIN):
        label = KIND_NAMES[kind]
        base = await flagged_down(pair)
        newer = base + 2 + index
        pair.record()
        mark = pair.cycle
        take = await pair.send([A], message(pair, kind, newer))
        await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN + 1)
        down_stays(pair, A, mark, newer, take, label)

        # Flag kept: a newer TRAIN is joined
        mark = pair.cycle
        take = await pair.send([A], encode(KIND_TRAIN, (newer + 1) % 16))
        await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN + 1)
        pair.expect(pair.states[A][-1] == (take + 1, STATE_PATTERN),
                    "%s, later TRAIN: last state change %s" % (label, pair.states[A][-1],))
        pair.expect(pair.attempt(A) == (newer + 1) % 16,
                    "%s, later TRAIN: attempt %d" % (label, pair.attempt(A)))
        for name in ("retrain_o", "train_fail_o", "link_down_o"):
            pair.expect(pair.count(name, A, mark) == 0, "%s, later TRAIN: %s pulsed" % (label, name))
        first = pair.sent(A, take)[:1]
        expected = (take + FIRST_BIT_CYCLE, take + FIRST_BIT_CYCLE + SHORT_LEN - 1, KIND_TRAIN, (newer + 1) % 16)
        pair.expect(first and first[0][:4] == expected,
                    "%s, later TRAIN: first message %s, expected %s" % (label, first, expected))
        pair.record_lanes = False
        await restore(pair)
    pair.finish()


@cocotb.test()
async def test_train_down_without_rejoin(dut):
    """A down half that gave up, its rejoin flag clear, takes newer messages of
    every kind: it stays down, notes each attempt and announces it in DOWN,
    with no event."""
    pair = await short_training_pair(dut, "down_without_rejoin", 0)
    pair.deafen((A, B))
    mark = await pair.pulse("retrain_req_i", [A, B])
    await pair.wait_for(pair.both_down, 2 * SHORT_STEP_TIMEOUT, "both halves down")
    for half in (A, B):
        assert pair.count("train_fail_o", half, mark) == 1 and pair.count("link_down_o", half, mark) == 1

    pair.record()
    for kind in IN_PLACE_OF_TRAIN + (KIND_TRAIN,):
        newer = pair.attempt(A) + 2
        mark = pair.cycle
        take = await pair.send([A], message(pair, kind, newer))
        await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN + 1)
        down_stays(pair, A, mark, newer, take, KIND_NAMES[kind])
    pair.finish()


@cocotb.test()
async def test_train_down_rejoin_newer_down(dut):
    """A down half with its rejoin flag takes a newer DOWN: noted and announced,
    no event. The flag is kept, so a newer TRAIN after it is joined."""
    pair = await short_training_pair(dut, "down_rejoin_newer_down", TRAIN_RETRIES)
    base = await flagged_down(pair)
    pair.record()
    mark = pair.cycle
    take = await pair.send([A], encode(KIND_DOWN, (base + 3) % 16))
    await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN + 1)
    down_stays(pair, A, mark, base + 3, take, "DOWN")

    # Joins a newer TRAIN
    mark = pair.cycle
    take = await pair.send([A], encode(KIND_TRAIN, (base + 4) % 16))
    await pair.cycles(FIRST_BIT_CYCLE + SHORT_LEN + 1)
    pair.expect(pair.states[A][-1] == (take + 1, STATE_PATTERN), "TRAIN: last state change %s" % (pair.states[A][-1],))
    pair.expect(pair.attempt(A) == (base + 4) % 16, "TRAIN: attempt %d" % pair.attempt(A))
    for name in ("retrain_o", "train_fail_o", "link_down_o"):
        pair.expect(pair.count(name, A, mark) == 0, "TRAIN: %s pulsed" % name)
    first = pair.sent(A, take)[:1]
    expected = (take + FIRST_BIT_CYCLE, take + FIRST_BIT_CYCLE + SHORT_LEN - 1, KIND_TRAIN, (base + 4) % 16)
    pair.expect(first and first[0][:4] == expected, "TRAIN: first message after the take %s, expected %s" % (first, expected))
    pair.finish()


@cocotb.test()
async def test_train_down_rejoin_request_wins(dut):
    """A request in the cycle in which a down half with its rejoin flag takes a
    newer PATTERN wins: the attempt after the PATTERN's starts with the
    retries cleared, so with TRAIN_RETRIES = 1 the half fails two steps on
    its own before it goes down."""
    pair = await short_training_pair(dut, "down_rejoin_request_wins", 1)
    base = await flagged_down(pair)
    newer = (base + 3) % 16
    mark = pair.cycle
    take = await pair.send([A], encode(KIND_PATTERN, newer))
    request = await pair.pulse("retrain_req_i", [A])
    assert request == take
    pair.expect(pair.states[A][-1] == (take + 1, STATE_PATTERN), "last state change %s" % (pair.states[A][-1],))
    pair.expect(pair.attempt(A) == (newer + 1) % 16, "attempt %d, expected %d" % (pair.attempt(A), (newer + 1) % 16))
    for name in ("retrain_o", "train_fail_o", "link_down_o"):
        pair.expect(pair.count(name, A, mark) == 0, "%s pulsed on the request" % name)

    # Deaf half: a retry, then down
    await pair.wait_for(lambda: pair.state(A) == STATE_DOWN, 3 * SHORT_STEP_TIMEOUT, "half A down")
    await pair.cycles(1)
    pair.expect(pair.attempt(A) == (newer + 2) % 16, "down in attempt %d, expected %d" % (pair.attempt(A), (newer + 2) % 16))
    pair.expect(pair.count("train_fail_o", A, mark) == 2, "%d train_fail pulses" % pair.count("train_fail_o", A, mark))
    pair.expect(pair.count("link_down_o", A, mark) == 1, "%d link_down pulses" % pair.count("link_down_o", A, mark))
    pair.finish()


# -----------------------------------------------------------------------------
# Random disturbance
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_train_random_disturbance(dut):
    """Random lane faults, failed windows and requests; the pair always settles."""
    pair = Pair(dut, "random")
    rng = pair.rng
    pair.bench_maps = [random_map(rng), random_map(rng)]
    for half in (A, B):
        pair.set("step_timeout", half, 1500)
    await pair.start()
    settled = 0
    for round_index in range(10):
        # Disturb for a while
        for _ in range(rng.randrange(4, 12)):
            choice = rng.random()
            if choice < 0.5:
                half = rng.choice((A, B))
                pair.set_bad(half, rng.randrange(16))
            elif choice < 0.7:
                half = rng.choice((A, B))
                pair.set_map(half, random_map(rng), ok=int(rng.random() < 0.8))
            elif choice < 0.85:
                await pair.pulse("retrain_req_i", rng.choice(([A], [B], [A, B])))
            await pair.cycles(rng.randrange(50, 900))

        # Then clean lanes: the pair settles, both active or both down
        pair.set_bad(A, 0)
        pair.set_bad(B, 0)
        pair.set_map(A, pair.bench_maps[A], 1)
        pair.set_map(B, pair.bench_maps[B], 1)
        bound = 2 * (TRAIN_RETRIES + 1) * (1500 + TRAIN_CYCLES_REQUESTER)
        await pair.wait_for(lambda: pair.both_active() or pair.both_down(), bound, "a settled pair")
        await pair.cycles(2 * LONG_LEN)
        assert pair.both_active() or pair.both_down(), "round %d did not stay settled" % round_index
        if pair.both_down():
            request = await pair.pulse("retrain_req_i", [A, B])
            await pair.wait_for(pair.both_active, 3 * TRAIN_CYCLES_REQUESTER, "both active after the request")
        else:
            settled += 1
    pair.log.info("%d rounds settled active without a request", settled)
    pair.finish()

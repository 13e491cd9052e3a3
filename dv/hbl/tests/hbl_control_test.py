# =============================================================================
# hbl_control_test.py : pair tests of reset, error triggers and registers
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from hbl_env import (CNT_CRC_ERR, CNT_LANES_REPAIRED, CNT_REPLAY, CNT_RETRAIN,
                     CNT_SB_MISMATCH, CNT_TRAIN_FAIL, CTRL, ERR_THRESHOLD,
                     ERR_WINDOW, IRQ_COUNTER_SAT, IRQ_ENABLE, IRQ_LINK_DOWN,
                     IRQ_MAP_CHANGED, IRQ_STATUS, LANE_DISABLE0,
                     LANE_ERR_LIMIT, REPLAY_TIMEOUT, RESET_VALUES, RX_MAP0,
                     STATUS, STEP_TIMEOUT, TRAIN_CYCLES, TRAIN_LEN,
                     TRAIN_RETRIES, TX_MAP0, PairEnv, TestFailure, read_int)
from hbl_frame import Flit, pack_credit, sb_pack
from hbl_lanes import (GROUP_PHYS, MSG_DOWN, MSG_TRAIN, PHYS_LANES,
                       SB_FIRST_LSB, STUCK0, STUCK1, decode_message,
                       disable_words, empty_map, encode_message,
                       expected_map, map_lanes_repaired)
from hbl_pair_test import (CRC_LANE, check_maps, expect_register, physical,
                           start_traffic, wait_down, wait_retrained)

COUNTERS = (CNT_CRC_ERR, CNT_REPLAY, CNT_RETRAIN, CNT_TRAIN_FAIL, CNT_SB_MISMATCH,
            CNT_LANES_REPAIRED)

# Training without errors out of reset at the defaults, and the state codes
# and fields of STATUS
TRAIN_CYCLES_RESET = 1602
STATE_RESET        = 0
STATE_PATTERN      = 1
STATE_MAP          = 2
STATE_READY        = 3
STATE_ACTIVE       = 4
STATE_MASK         = 0x7
ATTEMPT_SHIFT      = 8

# Trigger rules: a run of 32 bad checks, and a half leaves active three
# cycles after the check that reaches a trigger
RUN_LIMIT     = 32
TRIGGER_LEAVE = 3
SATURATED     = 0xFFFF


def attempt_of(status):
    return (status >> ATTEMPT_SHIFT) & 0xF


async def active_pair(dut, name):
    env = PairEnv(dut, name)
    await env.start()
    await env.wait_active()
    await env.cycles(10)
    return env


async def both_requests(env):
    writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
    for write in writes:
        await write


async def setup_reads(env, address):
    """Setup phases of a read on both halves in the cycle in progress, which
    must be the first cycle out of reset. Returns PRDATA of both access
    phases, which must complete without a wait state."""
    dut = env.dut
    await Timer(500, unit="ps")
    for side in "ab":
        getattr(dut, side + "_apb_psel").value = 1
        getattr(dut, side + "_apb_penable").value = 0
        getattr(dut, side + "_apb_pwrite").value = 0
        getattr(dut, side + "_apb_paddr").value = address
        getattr(dut, side + "_apb_pstrb").value = 0
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for side in "ab":
        getattr(dut, side + "_apb_penable").value = 1
    await FallingEdge(dut.clk_i)
    values = {}
    for side in "ab":
        if read_int(getattr(dut, side + "_apb_pready"), side + "_apb_pready") != 1:
            env.error("%s: PREADY low in the access phase of a read set up in the first cycle" % side)
        values[side] = read_int(getattr(dut, side + "_apb_prdata"), side + "_apb_prdata")
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for side in "ab":
        getattr(dut, side + "_apb_psel").value = 0
        getattr(dut, side + "_apb_penable").value = 0
    return values


# -----------------------------------------------------------------------------
# Reset: ports in reset and in the first cycle after it
# -----------------------------------------------------------------------------
class ResetStimulus:
    """Drives every node-side input of both halves in each cycle of a fabric
    reset: a flit, a credit, a sideband word and one APB write, none of
    which may be taken. The APB write has its setup and access phases in
    reset and is dropped before the release."""

    APB_WRITES = {"a": (IRQ_ENABLE, 0x7), "b": (TRAIN_LEN, 100)}

    def __init__(self, env):
        self.env = env
        self.on = False
        self.index = 0
        self.flits = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            await Timer(1500, unit="ps")
            if not (self.on and self.env.in_reset):
                continue
            rng = self.env.rng
            for side in "ab":
                vc = rng.randrange(4)
                word = Flit(vc=vc, head=1, tail=1, header=rng.getrandbits(29),
                            data=(rng.getrandbits(224) << 32) | 0xEEEE0000 | self.index).pack()
                getattr(dut, side + "_node_flit_i").value = word
                getattr(dut, side + "_node_credit_i").value = pack_credit(1, rng.randrange(4))
                getattr(dut, side + "_node_sb_i").value = sb_pack(rng.getrandbits(2), rng.getrandbits(10),
                                                                  rng.getrandbits(25))
                address, data = self.APB_WRITES[side]
                phase = self.index - 3
                getattr(dut, side + "_apb_psel").value = int(0 <= phase < 3)
                getattr(dut, side + "_apb_penable").value = int(1 <= phase < 3)
                getattr(dut, side + "_apb_pwrite").value = 1
                getattr(dut, side + "_apb_paddr").value = address
                getattr(dut, side + "_apb_pwdata").value = data
                getattr(dut, side + "_apb_pstrb").value = 0xF
            self.flits += 2
            self.index += 1

    def stop(self):
        self.on = False
        self.index = 0
        self.flits = 0
        dut = self.env.dut
        for side in "ab":
            getattr(dut, side + "_apb_psel").value = 0
            getattr(dut, side + "_apb_penable").value = 0
            getattr(dut, side + "_apb_pwrite").value = 0


class ResetForger:
    """Puts one whole management message with a good CRC-16 on management
    lane 0 while the fabric is in reset, its last bit in a reset cycle.
    The received lane is read back after each falling edge, so that the
    test can show that the half's input carried the whole message."""

    def __init__(self, env, link, kind, attempt):
        word, length = encode_message(kind, attempt)
        self.message = (kind, attempt)
        self.length = length
        self.bits = [(word >> index) & 1 for index in reversed(range(length))]
        self.start_delay = 2
        self.last_cycle = None
        self.sent_cycles = set()
        self.received = 0
        self.env = env
        self.link = link
        cocotb.start_soon(self.read_back())

    async def read_back(self):
        dut = self.env.dut
        while self.last_cycle is None or self.env.cycle <= self.last_cycle:
            await FallingEdge(dut.clk_i)
            await Timer(1, unit="ns")
            if self.env.cycle in self.sent_cycles:
                lane = read_int(self.link.signal("rx_mgmt"), self.link.name + "_rx_mgmt") & 1
                self.received = ((self.received << 1) | lane) & ((1 << self.length) - 1)

    def seen_whole(self):
        found = decode_message(self.received, self.length)
        return found is not None and found[:2] == self.message

    def step(self, env, link):
        if not env.in_reset or self.last_cycle is not None:
            return None
        if self.start_delay:
            self.start_delay -= 1
            return None
        sent = read_int(link.signal("tx_mgmt"), link.name + "_tx_mgmt") & 1
        wanted = self.bits.pop(0)
        self.sent_cycles.add(env.cycle)
        if not self.bits:
            self.last_cycle = env.cycle
        return PHYS_LANES if wanted != sent else None


def credit_in_first_cycle(link, vc):
    """The receiving node returns one credit on vc in the first cycle out of
    reset. The models take it as a credit of a flit held before the reset,
    so that the sender may take it once."""
    link.scoreboard.buffer[vc] += 1
    link.sender.rule.outstanding[vc] += 1
    link.receiver.pending.append((0, -1, vc))


@cocotb.test()
async def test_reset_ports(dut):
    """Fabric resets on an active link under traffic and in the ready step
    of a training. In every reset cycle both halves get a flit, a credit, a
    sideband word and an APB write, and a whole management message (DOWN
    toward A, TRAIN of attempt 5 toward B) ends in reset. None of them may
    be taken. In the first cycle out of reset each half gets a flit and a
    credit, which are delivered once after the training."""
    env = PairEnv(dut, "reset_ports")
    await env.start()
    await env.wait_active()
    stimulus = ResetStimulus(env)

    for case in ("active under traffic", "ready step"):
        if case == "active under traffic":
            start_traffic(env, 100000, load=0.8)
            await env.cycles(300)
        else:
            await env.restart(bond=False)
            start_traffic(env, 100000, load=0.8)
            await env.cycles(1400 - (env.cycle - env.reset_release_cycle))
            for side in "ab":
                status = await env.read(side, STATUS)
                if status & STATE_MASK != STATE_READY:
                    env.error("case not reached: %s STATUS 0x%x before the reset in the ready step" % (
                        side, status))
        forgers = {"ba": ResetForger(env, env.links["ba"], MSG_DOWN, 0),
                   "ab": ResetForger(env, env.links["ab"], MSG_TRAIN, 5)}

        await env.assert_reset()
        stimulus.on = True
        for name, forger in forgers.items():
            env.links[name].corrupt_blind = forger.step
        await env.wait_until(lambda: all(f.last_cycle is not None for f in forgers.values()),
                             200, "forged messages sent in reset")
        driven = stimulus.flits
        await env.cycles(1)
        for name, forger in forgers.items():
            if not forger.seen_whole():
                env.error("case not reached: %s management lane 0 in reset did not carry the forged message" % name)
        stimulus.stop()
        for link in env.links.values():
            link.corrupt_blind = None

        # First cycle out: a flit on each node port and a credit from each
        # receiving node
        env.links["ab"].sender.force(1)
        env.links["ba"].sender.force(2)
        credit_in_first_cycle(env.links["ab"], 3)
        credit_in_first_cycle(env.links["ba"], 0)
        await env.release_reset()
        release = env.reset_release_cycle
        env.log.info("%s: %d flits driven in reset, messages ended in cycles %s, release in %d",
                     case, driven, [f.last_cycle for f in forgers.values()], release)

        await env.wait_active()
        for side in "ab":
            observed = env.activity_edges(side)[-1] - release
            if observed != TRAIN_CYCLES_RESET:
                env.error("%s (%s): active %d cycles after the first cycle out of reset, datasheet %d" % (
                    side, case, observed, TRAIN_CYCLES_RESET))
            status = await env.read(side, STATUS)
            if status & STATE_MASK != STATE_ACTIVE or attempt_of(status) != 0:
                env.error("%s (%s): STATUS 0x%x after reset, expected active in attempt 0" % (side, case, status))
            for address, what in ((CNT_TRAIN_FAIL, "CNT_TRAIN_FAIL"), (CNT_RETRAIN, "CNT_RETRAIN"),
                                  (IRQ_STATUS, "IRQ_STATUS")):
                await expect_register(env, side, address, 0, "%s (%s)" % (what, case))
        await expect_register(env, "a", IRQ_ENABLE, 0, "IRQ_ENABLE after a write in reset (%s)" % case)
        await expect_register(env, "b", TRAIN_LEN, 1024, "TRAIN_LEN after a write in reset (%s)" % case)
        env.raise_errors()
        for link in env.links.values():
            link.sender.remaining = 0
        await env.drain(20000)
        for name, vc in (("ab", 3), ("ba", 0)):
            link = env.links[name]
            if link.scoreboard.credits_arrived[vc] < 1:
                env.error("%s (%s): credit of the first cycle out of reset never arrived" % (name, case))
        env.raise_errors()


# -----------------------------------------------------------------------------
# Reset: register values after a reset at any point
# -----------------------------------------------------------------------------
WRITTEN = {TRAIN_LEN: 900, TRAIN_RETRIES: 7, LANE_ERR_LIMIT: 20, REPLAY_TIMEOUT: 50,
           ERR_WINDOW: 2000, ERR_THRESHOLD: 100, STEP_TIMEOUT: 5000, IRQ_ENABLE: 0x7}
DISABLED = [7, GROUP_PHYS * 4 + 2, GROUP_PHYS * 11 + 30]


async def write_non_reset_values(env):
    for side in "ab":
        for address, value in WRITTEN.items():
            await env.write(side, address, value)
        for word, value in enumerate(disable_words(DISABLED)):
            if value:
                await env.write(side, LANE_DISABLE0 + 4 * word, value)
        for address in COUNTERS:
            await env.write(side, address, 0x1234)


async def expect_reset_registers(env, what):
    """Every register at its reset value, read in the pattern step."""
    for side in "ab":
        for address, value in RESET_VALUES.items():
            if value is not None:
                await expect_register(env, side, address, value, "0x%03x %s" % (address, what))
        for address in COUNTERS + (IRQ_STATUS, TRAIN_CYCLES):
            await expect_register(env, side, address, 0, "0x%03x %s" % (address, what))
        for word in range(15):
            await expect_register(env, side, LANE_DISABLE0 + 4 * word, 0, "LANE_DISABLE%d %s" % (word, what))
        for base in (RX_MAP0, TX_MAP0):
            for word in range(7):
                await expect_register(env, side, base + 4 * word, 0, "map 0x%03x %s" % (base + 4 * word, what))
        status = await env.read(side, STATUS)
        if status & STATE_MASK != STATE_PATTERN or attempt_of(status) != 0 or status & 0x18:
            env.error("%s STATUS 0x%x in the pattern step %s, expected PATTERN in attempt 0" % (side, status, what))


def irq_low_in_reset(env, phase):
    if phase != "sample" or not env.irq_watch:
        return
    for side in "ab":
        if read_int(getattr(env.dut, side + "_irq_o"), side + "_irq_o") != 0:
            env.error("%s: irq_o high with IRQ_STATUS and IRQ_ENABLE at their reset value" % side)
        if env.in_reset and read_int(getattr(env.dut, side + "_link_active_o"), "link_active_o") != 0:
            env.error("%s: link_active_o high in reset" % side)


@cocotb.test()
async def test_reset_registers(dut):
    """Every RW register, counter, LANE_DISABLE word and IRQ bit set away
    from its reset value, then a fabric reset on an active link, in the map
    step, in the ready step and just after activation. STATUS reads RESET in
    the first cycle, every register its reset value in the pattern step,
    irq_o stays low, and the training takes 1,602 cycles and marks only the
    lane that has a fault, since the lane disable mask is cleared."""
    env = PairEnv(dut, "reset_registers")
    stuck = GROUP_PHYS * 9 + 14
    expected_ab = expected_map({stuck})

    def inject(env):
        env.links["ab"].add_fault(0, stuck, STUCK1, 0)

    await env.start(before_release=inject)
    env.links["ab"].tx_map = expected_ab
    env.irq_watch = False
    env.cycle_hooks.append(irq_low_in_reset)
    await env.wait_active()

    cases = (("active", None, STATE_ACTIVE), ("map step", 1100, STATE_MAP), ("ready step", 1400, STATE_READY),
             ("activation", 0, STATE_ACTIVE))
    for case, offset, state in cases:
        if offset is not None:
            await env.restart(bond=False)
        start_traffic(env, 100000, load=0.6)
        await write_non_reset_values(env)
        if case == "active":
            irq = [read_int(getattr(dut, side + "_irq_o"), "irq_o") for side in "ab"]
            if irq != [1, 1]:
                env.error("irq_o %s before the reset with MAP_CHANGED set and enabled" % irq)
            await env.cycles(100)
        elif offset:
            wait = offset - (env.cycle - env.reset_release_cycle)
            if wait < 1:
                raise TestFailure("%s: writes ended %d cycles after the release" % (case, -wait + offset))
            await env.cycles(wait)
        else:
            # The mask written in the pattern step applies at the end of this
            # window, so this training marks the disabled lanes as well
            env.links["ab"].tx_map = expected_map({stuck}, DISABLED)
            env.links["ba"].tx_map = expected_map(set(), DISABLED)
            await env.wait_active()
        for side in "ab":
            status = await env.read(side, STATUS)
            if status & STATE_MASK != state:
                env.error("case not reached: %s STATUS 0x%x before the reset (%s)" % (side, status, case))

        await env.assert_reset()
        env.links["ab"].tx_map = expected_ab
        env.links["ba"].tx_map = empty_map()
        await RisingEdge(dut.clk_i)
        env.irq_watch = True
        await env.cycles(5)
        env.links["ab"].sender.force(0)
        env.links["ba"].sender.force(3)
        await env.release_reset()
        release = env.reset_release_cycle
        first = await setup_reads(env, STATUS)
        for side in "ab":
            if first[side] != STATE_RESET:
                env.error("%s (%s): STATUS 0x%x in the first cycle out of reset, expected RESET" % (
                    side, case, first[side]))
        start_traffic(env, 100000, load=0.6)
        await expect_reset_registers(env, "after a reset (%s)" % case)
        if env.cycle - release > 1000:
            env.error("%s: register reads ran into the end of the pattern step" % case)
        await env.wait_active()
        env.irq_watch = False
        for side in "ab":
            observed = env.activity_edges(side)[-1] - release
            if observed != TRAIN_CYCLES_RESET:
                env.error("%s (%s): active %d cycles after the first cycle out of reset, datasheet %d" % (
                    side, case, observed, TRAIN_CYCLES_RESET))
            await expect_register(env, side, TRAIN_CYCLES, TRAIN_CYCLES_RESET, "TRAIN_CYCLES (%s)" % case)
            await expect_register(env, side, IRQ_STATUS, IRQ_MAP_CHANGED, "IRQ_STATUS (%s)" % case)
            if read_int(getattr(dut, side + "_irq_o"), "irq_o") != 0:
                env.error("%s (%s): irq_o high with IRQ_ENABLE at zero" % (side, case))
        await check_maps(env, expected_ab, empty_map())
        await expect_register(env, "b", CNT_LANES_REPAIRED, map_lanes_repaired(expected_ab),
                              "CNT_LANES_REPAIRED (%s)" % case)
        await expect_register(env, "a", CNT_LANES_REPAIRED, 0, "CNT_LANES_REPAIRED (%s)" % case)
        env.raise_errors()

    for link in env.links.values():
        link.sender.remaining = 0
    await env.drain(20000)


# -----------------------------------------------------------------------------
# Error triggers
# -----------------------------------------------------------------------------
class TriggerModel:
    """The error window and the run of section 9 for the half that receives
    on one link, from the checks that the pair model counts. A bad CRC at
    the check of a crossing and a sideband mismatch of the same crossing
    are one error. Returns the check cycles that reach a trigger."""

    def __init__(self, env, link):
        self.env = env
        self.link = link
        self.window = 1024
        self.threshold = 64
        self.crc_seen = link.counters.crc_errors
        self.sb_seen = link.counters.sb_mismatches
        self.mismatch_last = False
        self.counting = False
        self.frames = 0
        self.window_errors = 0
        self.run = 0
        self.errors = []
        self.triggers = []
        env.cycle_hooks.append(self.hook)

    def configure(self, window, threshold):
        self.window = max(window, 1)
        self.threshold = threshold

    def hook(self, env, phase):
        if phase != "sample":
            return
        counters = self.link.counters
        crc = counters.crc_errors != self.crc_seen
        mismatch = counters.sb_mismatches != self.sb_seen
        self.crc_seen = counters.crc_errors
        self.sb_seen = counters.sb_mismatches
        counting = counters.counting
        if not counting:
            self.frames = self.window_errors = self.run = 0
            self.counting = False
            self.mismatch_last = mismatch
            return
        error = crc or (self.counting and self.mismatch_last)
        self.counting = True
        self.mismatch_last = mismatch
        self.frames += 1
        if error:
            self.errors.append(env.cycle)
            self.window_errors += 1
            self.run += 1
        else:
            self.run = 0
        if error and ((self.threshold and self.window_errors == self.threshold) or self.run == RUN_LIMIT):
            self.triggers.append(env.cycle)
        if self.frames == self.window:
            self.frames = self.window_errors = 0


class CheckCorrupter:
    """Corrupts the frames whose check at the receiving half falls in the
    given cycles; the check of a crossing comes one cycle later."""

    def __init__(self, link):
        self.checks = set()
        link.corrupt_blind = self.step

    def step(self, env, link):
        return CRC_LANE if env.cycle + 1 in self.checks else None


async def expect_trigger(env, side, model, check, since, what, slack=60):
    """The half leaves active exactly three cycles after the check that
    reaches the trigger, and not before."""
    leave = check + TRIGGER_LEAVE
    await env.wait_until(lambda: env.cycle > leave + slack, leave + slack - env.cycle + 10, what)
    falls = [cycle for cycle in env.activity_edges(side, rising=False) if cycle >= since]
    if model.triggers[-1:] != [check]:
        env.error("%s: the model's trigger checks are %s, the test expects %d" % (what, model.triggers[-3:], check))
    if not falls or falls[0] != leave:
        env.error("%s: %s left active in cycles %s, expected %d (check %d)" % (what, side, falls, leave, check))


async def expect_no_trigger(env, side, since, what):
    falls = [cycle for cycle in env.activity_edges(side, rising=False) if cycle >= since]
    if falls:
        env.error("%s: %s left active in cycles %s, no trigger expected" % (what, side, falls))
    env.raise_errors()


async def restart_activation(env, model):
    """Requests on both halves in one cycle, so that the window and the run
    start afresh with the values written."""
    await both_requests(env)
    await wait_retrained(env)
    await env.cycles(10)
    counters = model.link.counters
    if not counters.first_good_cycles:
        raise TestFailure("no good frame after the retrain")
    return counters.first_good_cycles[-1] + 1


@cocotb.test()
async def test_error_window(dut):
    """Half A's error window. A bad CRC and a sideband mismatch of one
    crossing count once: 12 such crossings stay below a threshold of 16,
    three more bad frames too, and the 16th error starts a retrain three
    cycles after its check. Then with 64-frame windows and a threshold of 4,
    three errors ending with the frame that completes a window and three at
    the start of the next start nothing, and four in one window do."""
    env = await active_pair(dut, "error_window")
    ba = env.links["ba"]
    model = TriggerModel(env, ba)
    start_traffic(env, 100000, load=0.3)

    # Threshold, one count per crossing, trigger cycle
    await env.write("a", ERR_WINDOW, 0xFFFF)
    await env.write("a", ERR_THRESHOLD, 16)
    model.configure(0xFFFF, 16)
    first = await restart_activation(env, model)
    sb_lane = physical(SB_FIRST_LSB)
    start = read_int(ba.signal("cycle"), "ba_cycle") + 2
    ba.add_fault(0, sb_lane, STUCK0, start)
    ba.next_map = expected_map({sb_lane})
    env.sb_drive["b"] = sb_pack(1, 0x100, 0x0ABCDE0)
    await env.cycles(20)

    corrupter = CheckCorrupter(ba)
    both = [env.cycle + 10 + 6 * index for index in range(12)]

    def state_bit(env, phase):
        if phase == "drive":
            env.sb_drive["b"] = sb_pack(1, 0x100, 0x0ABCDE0 | int(env.cycle in both))

    env.cycle_hooks.append(state_bit)
    corrupter.checks = {cycle + 1 for cycle in both}
    await env.cycles(120)
    env.cycle_hooks.remove(state_bit)
    errors = model.errors[:]
    if len(errors) != 12 or env.links["ba"].counters.sb_mismatches < 12:
        env.error("case not reached: %d errors counted by the model (%d mismatches)" % (
            len(errors), ba.counters.sb_mismatches))
    await expect_no_trigger(env, "a", first, "12 crossings with a bad frame and a mismatch")
    await env.check_error_counts("after 12 crossings with both errors", sideband=True)

    base = env.cycle + 10
    corrupter.checks = {base + 7 * index for index in range(3)}
    await env.cycles(40)
    await expect_no_trigger(env, "a", first, "15 errors with a threshold of 16")
    last = env.cycle + 10
    corrupter.checks = {last}
    await expect_trigger(env, "a", model, last, first, "the 16th error")
    corrupter.checks = set()
    await env.wait_active()
    env.raise_errors()

    # Tumbling windows of 64 frames, threshold 4
    await env.write("a", ERR_WINDOW, 64)
    await env.write("a", ERR_THRESHOLD, 4)
    model.configure(64, 4)
    first = await restart_activation(env, model)
    boundary = first + 64 * 4
    if env.cycle + 20 > boundary - 3:
        raise TestFailure("activation too late for window boundary %d (cycle %d)" % (boundary, env.cycle))
    corrupter.checks = {boundary - 3, boundary - 2, boundary - 1, boundary, boundary + 2, boundary + 4}
    await env.wait_until(lambda: env.cycle > boundary + 20, 600, "window boundary passed")
    await expect_no_trigger(env, "a", first, "three errors at the end of a window and three at the start of the next")
    window = first + 64 * 7
    checks = [window + 10, window + 20, window + 30, window + 40]
    corrupter.checks = set(checks)
    await expect_trigger(env, "a", model, checks[-1], first, "four errors in one window")
    corrupter.checks = set()
    await env.wait_active()

    for link in env.links.values():
        link.sender.remaining = 0
    await env.drain(20000)
    await env.check_error_counts("at the end", sideband=True)
    env.raise_errors()


@cocotb.test()
async def test_error_run(dut):
    """Half A's run of 32. With ERR_THRESHOLD at zero the window is off:
    31 bad frames, one good and 31 more start nothing, and 32 in a row start
    a retrain three cycles after the last check. The window and the run are
    cleared outside active. With ERR_WINDOW at zero (one frame), a threshold
    of 2 is never reached and a threshold of 1 retrains on one bad frame."""
    env = await active_pair(dut, "error_run")
    ba = env.links["ba"]
    model = TriggerModel(env, ba)
    corrupter = CheckCorrupter(ba)
    start_traffic(env, 100000, load=0.3)

    # Window off, runs of 31
    await env.write("a", ERR_THRESHOLD, 0)
    model.configure(1024, 0)
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = set(range(base, base + 31)) | set(range(base + 32, base + 63))
    await env.cycles(100)
    await expect_no_trigger(env, "a", first, "two runs of 31 split by one good frame")
    base = env.cycle + 10
    corrupter.checks = set(range(base, base + RUN_LIMIT))
    await expect_trigger(env, "a", model, base + RUN_LIMIT - 1, first, "a run of 32")
    corrupter.checks = set()
    await env.wait_active()

    # Cleared outside active: 31 bad frames, then a retrain on both halves,
    # then one more bad frame
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = set(range(base, base + 31))
    await env.cycles(60)
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = {base}
    await env.cycles(40)
    await expect_no_trigger(env, "a", first, "one bad frame after 31 in the previous activation")

    await env.write("a", ERR_THRESHOLD, 3)
    model.configure(1024, 3)
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = {base, base + 5}
    await env.cycles(30)
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = {base}
    await env.cycles(40)
    await expect_no_trigger(env, "a", first, "one error after two in the previous activation, threshold 3")

    # ERR_WINDOW zero acts as one
    await env.write("a", ERR_WINDOW, 0)
    await env.write("a", ERR_THRESHOLD, 2)
    model.configure(0, 2)
    first = await restart_activation(env, model)
    base = env.cycle + 10
    corrupter.checks = set(range(base, base + 20))
    await env.cycles(60)
    await expect_no_trigger(env, "a", first, "20 bad frames with ERR_WINDOW 0 and a threshold of 2")
    await env.write("a", ERR_THRESHOLD, 1)
    model.configure(0, 1)
    await env.cycles(10)
    base = env.cycle + 10
    corrupter.checks = {base}
    await expect_trigger(env, "a", model, base, first, "one bad frame with ERR_WINDOW 0 and a threshold of 1")
    corrupter.checks = set()
    await env.wait_active()

    for link in env.links.values():
        link.sender.remaining = 0
    await env.drain(20000)
    await env.check_error_counts("at the end")
    env.raise_errors()



# -----------------------------------------------------------------------------
# APB conventions, interrupt and counter saturation
# -----------------------------------------------------------------------------
class AccessWatch:
    """Cycles of the access phases of writes to one register at one half."""

    def __init__(self, env, side, address):
        self.side = side
        self.address = address
        self.cycles = []
        env.cycle_hooks.append(self.hook)

    def hook(self, env, phase):
        dut = env.dut
        side = self.side
        if phase == "sample" and read_int(getattr(dut, side + "_apb_psel"), "psel") and \
                read_int(getattr(dut, side + "_apb_penable"), "penable") and \
                read_int(getattr(dut, side + "_apb_pwrite"), "pwrite") and \
                read_int(getattr(dut, side + "_apb_paddr"), "paddr") == self.address:
            self.cycles.append(env.cycle)


class IrqWatch:
    """Level of irq_o of both halves in every cycle."""

    def __init__(self, env):
        self.levels = {"a": {}, "b": {}}
        env.cycle_hooks.append(self.hook)

    def hook(self, env, phase):
        if phase == "sample":
            for side in "ab":
                self.levels[side][env.cycle] = read_int(getattr(env.dut, side + "_irq_o"), side + "_irq_o")

    def first(self, side, level, since):
        cycles = sorted(cycle for cycle, value in self.levels[side].items() if cycle >= since and value == level)
        return cycles[0] if cycles else None


async def apb_by_hand(env, side, write, address, data=0, strobe=0xF, prot=0, setup=True):
    """One transfer driven by hand from the cycle after the next rising
    edge. Without setup the access phase comes with no setup phase before
    it. Returns PRDATA and PSLVERR of the access phase."""
    dut = env.dut
    prefix = side + "_apb_"
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    getattr(dut, prefix + "psel").value = 1
    getattr(dut, prefix + "penable").value = 0 if setup else 1
    getattr(dut, prefix + "pwrite").value = write
    getattr(dut, prefix + "paddr").value = address
    getattr(dut, prefix + "pwdata").value = data
    getattr(dut, prefix + "pstrb").value = strobe
    getattr(dut, prefix + "pprot").value = prot
    if setup:
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        getattr(dut, prefix + "penable").value = 1
    await FallingEdge(dut.clk_i)
    if read_int(getattr(dut, prefix + "pready"), prefix + "pready") != 1:
        env.error("%s: PREADY low in an access phase out of reset" % side)
    result = (read_int(getattr(dut, prefix + "prdata"), prefix + "prdata"),
              read_int(getattr(dut, prefix + "pslverr"), prefix + "pslverr"))
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for field in ("psel", "penable", "pwrite", "pprot"):
        getattr(dut, prefix + field).value = 0
    return result


async def expect_irq(env, side, status, level, what):
    await expect_register(env, side, IRQ_STATUS, status, "IRQ_STATUS %s" % what)
    seen = read_int(getattr(env.dut, side + "_irq_o"), side + "_irq_o")
    if seen != level:
        env.error("%s: irq_o %d %s, expected %d" % (side, seen, what, level))


async def write_around_check(env, corrupter, model, address, data, offset):
    """A write by hand whose access phase falls about offset cycles after
    the check of a corrupted frame at half A. Returns the measured distance
    from the access phase to the check."""
    watch = AccessWatch(env, "a", address)
    errors = len(model.errors)
    await env.cycles(1)
    access = env.cycle + 8
    corrupter.checks = {access + offset}
    await env.cycles(access - 2 - env.cycle)
    await apb_by_hand(env, "a", 1, address, data=data)
    await env.cycles(max(offset, 0) + 4)
    env.cycle_hooks.remove(watch.hook)
    corrupter.checks = set()
    found = model.errors[errors:]
    if len(watch.cycles) != 1 or len(found) != 1:
        raise TestFailure("case not reached: access phases %s, bad checks %s" % (watch.cycles, found))
    return found[0] - watch.cycles[0]


async def count_meets_write(env):
    """A count and a write of CNT_CRC_ERR in one cycle take the written
    value, and a COUNTER_SAT event in the cycle of its clearing write sets
    the bit. The cycle in which a bad check is counted is not in the
    datasheet, so the first sweep finds it: the written value must be read
    back while the count falls in or before the write's cycle, and one
    more once it falls after. The second sweep must then clear the bit only
    where the event falls before the clearing write's cycle."""
    ba = env.links["ba"]
    model = TriggerModel(env, ba)
    corrupter = CheckCorrupter(ba)
    counts = []
    for offset in range(-4, 4):
        await env.write("a", CNT_CRC_ERR, 5)
        distance = await write_around_check(env, corrupter, model, CNT_CRC_ERR, 0x100, offset)
        counts.append((distance, await env.read("a", CNT_CRC_ERR)))
    counts.sort()
    env.log.info("CNT_CRC_ERR after a write of 0x100 at distances from the bad check: %s",
                 ", ".join("%d: 0x%x" % pair for pair in counts))
    values = [value for _, value in counts]
    if not set(values) <= {0x100, 0x101} or values != sorted(values) or len(set(values)) != 2:
        env.error("a count and a write of CNT_CRC_ERR around one cycle read %s, expected 0x100 "
                  "up to a distance and 0x101 after it" % counts)
        env.raise_errors()
    last_written = max(distance for distance, value in counts if value == 0x100)

    sats = []
    for offset in range(-4, 4):
        await env.write("a", CNT_CRC_ERR, SATURATED - 1)
        corrupter.checks = {env.cycle + 3}
        await env.cycles(8)
        if not (await env.read("a", IRQ_STATUS)) & IRQ_COUNTER_SAT:
            raise TestFailure("case not reached: COUNTER_SAT not set from 0xFFFE")
        await env.write("a", CNT_CRC_ERR, SATURATED - 1)
        distance = await write_around_check(env, corrupter, model, IRQ_STATUS, IRQ_COUNTER_SAT, offset)
        sats.append((distance, bool((await env.read("a", IRQ_STATUS)) & IRQ_COUNTER_SAT)))
        await env.write("a", IRQ_STATUS, IRQ_COUNTER_SAT)
    sats.sort()
    env.log.info("COUNTER_SAT after a clearing write at distances from the saturating check: %s",
                 ", ".join("%d: %d" % pair for pair in sats))
    for distance, value in sats:
        if value != (distance >= last_written):
            env.error("COUNTER_SAT %d with the saturating check %d cycles after the clearing access phase; "
                      "the count of a check lands in that phase's cycle at distance %d" % (
                          value, distance, last_written))
    ba.corrupt_blind = None
    env.cycle_hooks.remove(model.hook)
    env.raise_errors()


@cocotb.test()
async def test_irq_counters(dut):
    """APB: PPROT and address bits 1:0 ignored, an access phase with no
    setup phase ignored. Interrupt: MAP_CHANGED masked by IRQ_ENABLE, irq_o
    one cycle after the enabling and the clearing write, write-one-to-clear
    of one bit only, MAP_CHANGED and irq_o in the second active cycle of a
    retrain with a changed map, LINK_DOWN cleared while down. Saturation of
    CNT_RETRAIN, CNT_LANES_REPAIRED, CNT_SB_MISMATCH, CNT_REPLAY and
    CNT_TRAIN_FAIL, each setting COUNTER_SAT."""
    env = PairEnv(dut, "irq_counters")
    stuck = GROUP_PHYS * 3 + 20

    def inject(env):
        env.links["ab"].add_fault(0, stuck, STUCK0, 0)

    await env.start(before_release=inject)
    env.links["ab"].tx_map = expected_map({stuck})
    await env.wait_active()
    await env.cycles(10)
    irq = IrqWatch(env)
    ab, ba = env.links["ab"], env.links["ba"]

    # APB conventions
    value, error = await apb_by_hand(env, "a", 0, TRAIN_LEN | 3, prot=7)
    if (value, error) != (1024, 0):
        env.error("read of TRAIN_LEN with address bits 1:0 set and PPROT 7: PRDATA %d, PSLVERR %d" % (value, error))
    _, error = await apb_by_hand(env, "a", 1, LANE_ERR_LIMIT | 2, data=9, prot=5)
    if error:
        env.error("write with address bits 1:0 set and PPROT 5 raised PSLVERR")
    await expect_register(env, "a", LANE_ERR_LIMIT, 9, "LANE_ERR_LIMIT written with address bits 1:0 set")
    await env.write("a", LANE_ERR_LIMIT, 8)
    value, error = await apb_by_hand(env, "b", 0, TRAIN_LEN, setup=False)
    if (value, error) != (0, 0):
        env.error("read access phase with no setup phase: PRDATA 0x%x, PSLVERR %d, expected zero" % (value, error))
    _, error = await apb_by_hand(env, "b", 1, REPLAY_TIMEOUT, data=77, setup=False)
    if error:
        env.error("write access phase with no setup phase raised PSLVERR")
    await expect_register(env, "b", REPLAY_TIMEOUT, 32, "REPLAY_TIMEOUT after a write with no setup phase")
    for strobe in (0x0, 0x7, 0xE):
        _, error = await apb_by_hand(env, "b", 1, ERR_WINDOW, data=5, strobe=strobe)
        if not error:
            env.error("write with PSTRB 0x%x raised no PSLVERR" % strobe)
    await expect_register(env, "b", ERR_WINDOW, 1024, "ERR_WINDOW after writes with strobes low")
    env.raise_errors()
    await count_meets_write(env)

    # MAP_CHANGED masked, then enabled and cleared, irq_o one cycle after
    # each access phase
    for side in "ab":
        await expect_irq(env, side, IRQ_MAP_CHANGED, 0, "after a training with a repair, nothing enabled")
        await env.write(side, IRQ_ENABLE, IRQ_LINK_DOWN | IRQ_COUNTER_SAT)
        await env.cycles(2)
        await expect_irq(env, side, IRQ_MAP_CHANGED, 0, "with the other bits enabled")
        watch = AccessWatch(env, side, IRQ_ENABLE)
        await env.write(side, IRQ_ENABLE, IRQ_MAP_CHANGED)
        env.cycle_hooks.remove(watch.hook)
        await env.cycles(2)
        rise = irq.first(side, 1, watch.cycles[0] - 2)
        if rise != watch.cycles[0] + 1:
            env.error("%s: irq_o rose in cycle %s after enabling in access phase %d, expected the next cycle" % (
                side, rise, watch.cycles[0]))
        for written in (0, IRQ_LINK_DOWN | IRQ_COUNTER_SAT):
            await env.write(side, IRQ_STATUS, written)
            await env.cycles(2)
            await expect_irq(env, side, IRQ_MAP_CHANGED, 1, "after writing 0x%x to IRQ_STATUS" % written)
        watch = AccessWatch(env, side, IRQ_STATUS)
        await env.write(side, IRQ_STATUS, IRQ_MAP_CHANGED)
        env.cycle_hooks.remove(watch.hook)
        await env.cycles(2)
        fall = irq.first(side, 0, watch.cycles[0] - 2)
        if fall != watch.cycles[0] + 1:
            env.error("%s: irq_o fell in cycle %s after the clearing access phase %d, expected the next cycle" % (
                side, fall, watch.cycles[0]))
        await expect_irq(env, side, 0, 0, "after clearing MAP_CHANGED")
    env.raise_errors()

    # CNT_SB_MISMATCH from 0xFFFE: three crossings whose copies differ on a
    # lane stuck at zero
    start_traffic(env, 100000, load=0.4)
    for side in "ab":
        await env.write(side, IRQ_ENABLE, IRQ_MAP_CHANGED | IRQ_COUNTER_SAT | IRQ_LINK_DOWN)
    await env.write("a", CNT_SB_MISMATCH, SATURATED - 1)
    sb_lane = physical(SB_FIRST_LSB)
    ba.add_fault(1, sb_lane, STUCK0, read_int(ba.signal("cycle"), "ba_cycle") + 2)
    env.sb_drive["b"] = sb_pack(1, 0x0F0, 0x0123450)
    await env.cycles(20)
    crossings = {env.cycle + 5, env.cycle + 11, env.cycle + 17}

    def state_bit(env, phase):
        if phase == "drive":
            env.sb_drive["b"] = sb_pack(1, 0x0F0, 0x0123450 | int(env.cycle in crossings))

    env.cycle_hooks.append(state_bit)
    await env.cycles(40)
    env.cycle_hooks.remove(state_bit)
    if ba.counters.sb_mismatches < 3:
        env.error("case not reached: the model counted %d mismatches at A" % ba.counters.sb_mismatches)
    await expect_register(env, "a", CNT_SB_MISMATCH, SATURATED, "CNT_SB_MISMATCH after three mismatches from 0xFFFE")
    await expect_irq(env, "a", IRQ_COUNTER_SAT, 1, "after CNT_SB_MISMATCH saturated")
    await env.write("a", IRQ_STATUS, IRQ_COUNTER_SAT)

    # CNT_REPLAY from 0xFFFE: two flit frames toward B lost, one nak each
    await env.write("a", CNT_REPLAY, SATURATED - 1)
    drops = {"left": 2, "gap": 0}

    def drop_two(env, link, frame):
        drops["gap"] = max(drops["gap"] - 1, 0)
        if frame.has_flit() and drops["left"] and not drops["gap"]:
            drops["left"] -= 1
            drops["gap"] = 100
            return CRC_LANE
        return None

    ab.corrupt_plan = drop_two
    await env.wait_until(lambda: drops["left"] == 0, 2000, "two flit frames lost")
    await env.cycles(150)
    ab.corrupt_plan = None
    await expect_register(env, "a", CNT_REPLAY, SATURATED, "CNT_REPLAY after two replays from 0xFFFE")
    await expect_irq(env, "a", IRQ_COUNTER_SAT, 1, "after CNT_REPLAY saturated")
    await env.write("a", IRQ_STATUS, IRQ_COUNTER_SAT)
    await env.cycles(2)
    await expect_irq(env, "a", 0, 0, "after clearing COUNTER_SAT")

    # A retrain on both halves with a changed map in each direction:
    # CNT_RETRAIN 0xFFFE to 0xFFFF at A, a written 0xFFFF at B that does not
    # wrap, CNT_LANES_REPAIRED 0xFFFE plus two at B, MAP_CHANGED and irq_o
    # from the second active cycle
    disabled = GROUP_PHYS * 12 + 5
    for word, value in enumerate(disable_words([disabled])):
        if value:
            await env.write("b", LANE_DISABLE0 + 4 * word, value)
    await env.write("a", CNT_RETRAIN, SATURATED - 1)
    await env.write("b", CNT_RETRAIN, SATURATED)
    await env.write("b", CNT_LANES_REPAIRED, SATURATED - 1)
    await env.cycles(2)
    await expect_irq(env, "b", 0, 0, "after writes of 0xFFFF and 0xFFFE")
    for side in "ab":
        await env.write(side, IRQ_ENABLE, IRQ_MAP_CHANGED)
    expected_ab = expected_map({stuck}, [disabled])
    expected_ba = expected_map({sb_lane})
    ab.next_map = expected_ab
    ba.next_map = expected_ba
    requested = env.cycle
    await both_requests(env)
    await wait_retrained(env)
    await env.cycles(5)
    await check_maps(env, expected_ab, expected_ba)
    for side in "ab":
        active = [cycle for cycle in env.activity_edges(side) if cycle > requested][0]
        rise = irq.first(side, 1, requested)
        if rise != active + 1:
            env.error("%s: irq_o rose in cycle %s, expected the second active cycle %d" % (side, rise, active + 1))
        await expect_register(env, side, CNT_RETRAIN, SATURATED, "CNT_RETRAIN")
    await expect_irq(env, "a", IRQ_MAP_CHANGED | IRQ_COUNTER_SAT, 1, "after the retrain")
    await expect_irq(env, "b", IRQ_MAP_CHANGED | IRQ_COUNTER_SAT, 1, "after the retrain")
    await expect_register(env, "b", CNT_LANES_REPAIRED, SATURATED, "CNT_LANES_REPAIRED from 0xFFFE plus two")
    await expect_register(env, "a", CNT_LANES_REPAIRED, map_lanes_repaired(expected_ba), "CNT_LANES_REPAIRED")
    for side in "ab":
        await env.write(side, IRQ_STATUS, IRQ_MAP_CHANGED | IRQ_COUNTER_SAT)
        await env.write(side, IRQ_ENABLE, IRQ_MAP_CHANGED | IRQ_COUNTER_SAT | IRQ_LINK_DOWN)
    for link in env.links.values():
        link.sender.remaining = 0
    await env.drain(20000)

    # CNT_TRAIN_FAIL from 0xFFFD: a third failed lane in a group toward B
    # takes the link down after four failed trainings, and LINK_DOWN is
    # cleared while down
    await env.write("b", CNT_TRAIN_FAIL, SATURATED - 2)
    for slot, position in enumerate((21, 22)):
        ab.add_fault(2 + slot, GROUP_PHYS * 3 + position, STUCK1, 0)
    await env.cycles(5)
    await both_requests(env)
    await wait_down(env, 40000)
    await expect_register(env, "b", CNT_TRAIN_FAIL, SATURATED, "CNT_TRAIN_FAIL after four failures from 0xFFFD")
    await expect_irq(env, "b", IRQ_LINK_DOWN | IRQ_COUNTER_SAT, 1, "on a down link")
    for side in "ab":
        await env.write(side, IRQ_STATUS, IRQ_LINK_DOWN | IRQ_COUNTER_SAT)
        await env.cycles(20)
        await expect_irq(env, side, 0, 0, "after clearing LINK_DOWN on a down link")
    env.raise_errors()
